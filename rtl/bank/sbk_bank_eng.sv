module sbk_bank_eng
  import sbk_pkg::*;
  import sbk_bank_pkg::*;
#(
    parameter int unsigned BANK_INDEX = 0,
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned NUM_WAYS = 16,
    parameter int unsigned SETS_PER_BANK = 256
) (
    input logic clk,
    input logic rst_n,

    // engine request at D: ready when nothing else holds it, leave when it goes
    input logic                      ready,
    input logic                      leave,
    input logic                      respec,
    // only the class and the request fields the engine operations read
    /* verilator lint_off UNUSEDSIGNAL */
    input stage_req_t                d_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input tag_entry_t [NUM_WAYS-1:0] d_row,
    input tag_entry_t [NUM_WAYS-1:0] base_row,
    input logic       [NUM_WAYS-1:0] row_valid,
    input logic       [NUM_WAYS-1:0] d_hit,
    input logic       [   WAY_W-1:0] d_way,
    input logic       [   WAY_W-1:0] d_alt_way,
    input logic                      d_bypass,
    // the requester's mask as the victim was chosen with it
    input logic       [NUM_WAYS-1:0] mask,
    input logic                      match_any,
    input logic       [  MSHR_W-1:0] match_idx,
    input logic                      quota_full,
    input logic                      mshr_free_any,
    input logic                      eb_ready,
    // the patrol's correction slot, from a register
    input logic                      patrol_free,

    // first cycle of a preload, which holds D
    output logic decide_hold,
    output logic read_alt,

    // decision
    output logic                  accept,
    output reason_e               reason,
    output logic     [MSHR_W-1:0] reason_mshr,
    output logic                  alloc,
    output data_op_e              data_op,
    output logic     [ WAY_W-1:0] data_way,

    // eviction buffer entry
    output logic                       eb_alloc,
    output eb_kind_e                   eb_kind,
    output logic     [LINE_ADDR_W-1:0] eb_line,
    output logic     [     PART_W-1:0] eb_part,

    // tag and LRU writes
    output logic       [NUM_WAYS-1:0] write_ways,
    output logic       [NUM_WAYS-1:0] install_ways,
    output tag_entry_t [NUM_WAYS-1:0] new_row,
    output logic                      touch,
    output logic       [   WAY_W-1:0] touch_way,
    output logic       [NUM_WAYS-1:0] release_ways,
    output logic       [NUM_WAYS-1:0] release_candidates,

    // counter events
    output logic                occ_inc,
    output logic [NUM_WAYS-1:0] occ_dec,
    output logic                writeback,
    output logic [  PART_W-1:0] writeback_part,

    // engine result
    output logic result_valid,
    output logic result_pending,
    output logic result_fail
);

  localparam int unsigned BANK_BITS = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 0;

  localparam int unsigned SET_BITS = $clog2(SETS_PER_BANK);
  localparam logic [BANK_W-1:0] BANK_ID = BANK_W'(BANK_INDEX);
  localparam int unsigned WAY_IDX_W = $clog2(NUM_WAYS);

  /* verilator lint_off UNUSEDSIGNAL */
  sbk_req_t                   req;
  tag_entry_t                 alt_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [    SET_W-1:0] d_set;
  logic                       is_preload;
  logic                       is_release;
  logic                       is_maint;
  logic                       is_scrub;
  logic                       hit_any;
  logic       [WAY_IDX_W-1:0] way_index;
  logic       [WAY_IDX_W-1:0] alt_index;
  logic                       way_in_build;
  tag_entry_t                 way_entry;

  assign req          = d_req.req;
  assign d_set        = line_set(req.line, BANK_BITS, SET_BITS);
  assign is_preload   = d_req.cls == CLS_PRELOAD;
  assign is_release   = d_req.cls == CLS_RELEASE;
  assign is_maint     = d_req.cls == CLS_MAINT;
  assign is_scrub     = d_req.cls == CLS_SCRUB;
  assign hit_any      = |d_hit;
  assign way_index    = d_way[WAY_IDX_W-1:0];
  assign alt_index    = d_alt_way[WAY_IDX_W-1:0];
  assign way_in_build = 32'(d_way) < NUM_WAYS;
  assign way_entry    = d_row[way_index];
  assign alt_entry    = d_row[alt_index];

  // preload: lock in place, relocate into the partition's victim way, or fail
  logic locked_other;
  logic hit_in_mask;
  logic relocate;
  logic alt_dirty;
  logic decided_q;
  logic lock_q;
  logic move_q;
  logic written_q;

  assign locked_other = hit_any && way_entry.lock && way_entry.owner != req.part;
  assign hit_in_mask  = mask[way_index];
  assign relocate     = is_preload && hit_any && !locked_other && !hit_in_mask && !d_bypass;
  assign alt_dirty    = row_valid[alt_index] && alt_entry.dirty;
  // Every preload holds D for a first cycle that decides between lock, relocation and failure,
  // reads the victim way and writes it back when a relocation finds it dirty. The second cycle
  // acts on the registered outcome and reads the line, so neither the hold, the read way nor the
  // touched way waits for the mask.
  assign decide_hold  = ready && is_preload && !decided_q;
  assign read_alt     = is_preload && !decided_q;
  assign touch_way    = (is_preload && move_q) ? d_alt_way : d_way;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decided_q <= 1'b0;
      lock_q    <= 1'b0;
      move_q    <= 1'b0;
      written_q <= 1'b0;
    end else if (decide_hold) begin
      decided_q <= 1'b1;
      lock_q    <= hit_any && !locked_other && hit_in_mask;
      move_q    <= relocate;
      written_q <= relocate && alt_dirty && eb_ready;
    end else if (leave || respec) begin
      // a preload whose mask changed decides again
      decided_q <= 1'b0;
      lock_q    <= 1'b0;
      move_q    <= 1'b0;
      written_q <= 1'b0;
    end
  end

  // maintenance target
  logic target;
  logic target_dirty;
  logic do_clean;
  logic do_inval;

  always_comb begin
    case (req.scope)
      SCOPE_LINE: target = hit_any;
      SCOPE_PART: target = way_in_build && row_valid[way_index] && way_entry.owner == req.part;
      default:    target = way_in_build && row_valid[way_index];
    endcase
  end

  assign target_dirty = way_entry.dirty;
  assign do_clean     = req.op != OP_INVAL && target_dirty;
  assign do_inval     = req.op != OP_CLEAN;

  // locked lines of the partition, for a release
  logic [NUM_WAYS-1:0] released;

  assign release_candidates = released;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      released[way] = row_valid[way] && d_row[way].lock && d_row[way].owner == req.part;
    end
  end

  always_comb begin
    accept         = 1'b0;
    reason         = RSN_NONE;
    reason_mshr    = '0;
    alloc          = 1'b0;
    data_op        = DOP_NONE;
    data_way       = d_way;
    eb_alloc       = 1'b0;
    eb_kind        = EB_CLEAN;
    eb_line        = way_line(way_entry.tag, d_set, BANK_ID, BANK_BITS, SET_BITS);
    eb_part        = way_entry.owner;
    write_ways     = '0;
    install_ways   = '0;
    new_row        = base_row;
    touch          = 1'b0;
    release_ways   = '0;
    occ_inc        = 1'b0;
    occ_dec        = '0;
    writeback      = 1'b0;
    writeback_part = way_entry.owner;
    result_pending = 1'b0;
    result_fail    = 1'b0;

    if (decide_hold) begin
      data_way       = d_alt_way;
      eb_kind        = EB_VICTIM;
      eb_line        = way_line(alt_entry.tag, d_set, BANK_ID, BANK_BITS, SET_BITS);
      eb_part        = alt_entry.owner;
      writeback_part = alt_entry.owner;
      if (relocate && alt_dirty && eb_ready) begin
        data_op   = DOP_CLEAN;
        eb_alloc  = 1'b1;
        writeback = 1'b1;
      end
    end else if (leave) begin
      case (d_req.cls)
        CLS_PRELOAD: begin
          if (!hit_any) begin
            if (match_any) begin
              reason      = RSN_LINE_BUSY;
              reason_mshr = match_idx;
            end else if (quota_full) begin
              reason = RSN_QUOTA;
            end else if (!mshr_free_any) begin
              reason = RSN_MSHR_FULL;
            end else begin
              accept         = 1'b1;
              alloc          = 1'b1;
              result_pending = 1'b1;
            end
          end else if (lock_q) begin
            accept                   = 1'b1;
            write_ways[way_index]    = 1'b1;
            new_row[way_index].lock  = 1'b1;
            new_row[way_index].owner = req.part;
            touch                    = 1'b1;
            occ_inc                  = way_entry.owner != req.part;
            occ_dec[way_index]       = way_entry.owner != req.part;
          end else if (!move_q) begin
            // locked by another partition, or no usable way in the mask
            accept      = 1'b1;
            result_fail = 1'b1;
          end else if (alt_dirty && !written_q) begin
            // the victim register or entry was not there for the write-back
            reason = RSN_EB_FULL;
          end else begin
            // One tag row write moves the line and drops the old way, so two copies never exist.
            accept                   = 1'b1;
            data_op                  = DOP_MOVE;
            data_way                 = d_alt_way;
            write_ways[way_index]    = 1'b1;
            write_ways[alt_index]    = 1'b1;
            install_ways[alt_index]  = 1'b1;
            new_row[way_index]       = '0;
            new_row[alt_index]       = way_entry;
            new_row[alt_index].lock  = 1'b1;
            new_row[alt_index].owner = req.part;
            touch                    = 1'b1;
            occ_inc                  = 1'b1;
            occ_dec[way_index]       = 1'b1;
            occ_dec[alt_index]       = row_valid[alt_index];
          end
        end

        CLS_RELEASE: begin
          accept       = 1'b1;
          write_ways   = released;
          release_ways = released;
          for (int way = 0; way < NUM_WAYS; way++) begin
            if (released[way]) new_row[way].lock = 1'b0;
          end
        end

        // A line that hits has no miss entry, so the writes below do not wait for the lookup.
        CLS_MAINT: begin
          if (target && do_clean && !eb_ready) begin
            reason = RSN_EB_FULL;
          end else if (target) begin
            accept                = 1'b1;
            write_ways[way_index] = do_clean || do_inval;
            if (do_clean) begin
              data_op                  = DOP_CLEAN;
              eb_alloc                 = 1'b1;
              writeback                = 1'b1;
              new_row[way_index].dirty = 1'b0;
            end
            if (do_inval) begin
              new_row[way_index] = '0;
              occ_dec[way_index] = 1'b1;
            end
          end else if (req.scope == SCOPE_LINE && match_any) begin
            reason      = RSN_LINE_BUSY;
            reason_mshr = match_idx;
          end else begin
            accept = 1'b1;
          end
        end

        // A scrub holds the patrol's correction slot from D to E, so that what it finds is
        // always corrected. It is refused while the slot is held or its pass still waits.
        CLS_SCRUB: begin
          if (!patrol_free) begin
            reason = RSN_CORRECT_BUSY;
          end else begin
            accept = 1'b1;
            if (way_in_build && row_valid[way_index]) data_op = DOP_SCRUB;
          end
        end

        default: begin
          accept = 1'b1;
        end
      endcase
    end
  end

  assign result_valid = leave && accept && (is_preload || is_release || is_maint || is_scrub);

endmodule
