module sbk_bank_rsv
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_PARTITIONS = 16
) (
    input logic clk,
    input logic rst_n,

    // outcome at D and the partition of the request it decided (the reason's entry is not read)
    /* verilator lint_off UNUSEDSIGNAL */
    input sbk_dres_t              dres,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [PART_W-1:0] dres_part,

    // source of the request at D
    input logic [SRC_W-1:0] d_src,

    // resources as the bank holds them, and the registered quota wake levels
    input logic                 mshr_free_any,
    input logic [MAX_PARTS-1:0] mshr_part_full,
    input logic                 eb_grant_ready,
    input logic [MAX_PARTS-1:0] quota_free,
    // the bank reserves a buffer entry (with no outcome at D: a preload's first cycle)
    input logic                 eb_alloc,

    // resources as the source at D may take them
    output logic                 d_mshr_free_any,
    output logic [MAX_PARTS-1:0] d_part_full,
    output logic                 d_eb_grant_ready,

    // sources that wait behind an older one of their order, which must not wake, registered
    output logic [NUM_SOURCES-1:0] behind,
    // a source of this bank is first in the buffer order, for the buffer's owner choice, and that
    // first is done: accepted, refused on another reason, or refused after taking an entry
    output logic                   eb_want,
    output logic                   eb_done
);

  // ports, engine input and fill passes
  localparam int unsigned RSV_SOURCES = 32'(SRC_FILL) + 1;

  typedef enum logic [1:0] {
    RC_MSHR  = 2'd0,
    RC_QUOTA = 2'd1,
    RC_EB    = 2'd2
  } rsv_class_e;

  typedef logic [RSV_SOURCES-1:0] src_vec_t;

  // wait records
  src_vec_t                                 rec_valid_q;
  src_vec_t                                 rec_susp_q;
  rsv_class_e [RSV_SOURCES-1:0]             rec_class_q;
  logic       [RSV_SOURCES-1:0][PART_W-1:0] rec_part_q;
  // older[s][t]: s joined before t, read only while both hold a record
  src_vec_t   [RSV_SOURCES-1:0]             older;

  // Only pairs of two sources are stored, because a source is never older than itself. Row s
  // holds source t at bit t below s and at bit t - 1 above it.
  typedef logic [RSV_SOURCES-2:0] other_vec_t;

  other_vec_t [RSV_SOURCES-1:0]             others_q;

  function automatic int unsigned other_index(input int unsigned s, input int unsigned t);
    return (t < s) ? t : t - 1;
  endfunction

  always_comb begin
    for (int s = 0; s < RSV_SOURCES; s++) begin
      for (int t = 0; t < RSV_SOURCES; t++) begin
        older[s][t] = 1'b0;
        if (t != s) older[s][t] = others_q[s][other_index(s, t)];
      end
    end
  end

  // A freed unit goes to the source that has waited longest for it: while an order has an active
  // record, its resource is hidden at D from every source but the oldest (the first). The first
  // of a quota order whose quota is free needs an MSHR too, so it joins the MSHR order by age.
  src_vec_t                                 active;
  src_vec_t                                 first;
  src_vec_t                                 mshr_cand;
  src_vec_t                                 first_mshr;
  src_vec_t                                 first_eb;
  src_vec_t   [  MAX_PARTS-1:0]             first_quota;

  always_comb begin
    for (int s = 0; s < RSV_SOURCES; s++) begin
      active[s] = rec_valid_q[s] && !rec_susp_q[s];
    end
    for (int s = 0; s < RSV_SOURCES; s++) begin
      first[s] = active[s];
      for (int t = 0; t < RSV_SOURCES; t++) begin
        if (t != s && active[t] && older[t][s] && rec_class_q[t] == rec_class_q[s]
            && (rec_class_q[s] != RC_QUOTA || rec_part_q[t] == rec_part_q[s])) begin
          first[s] = 1'b0;
        end
      end
      first_eb[s] = first[s] && rec_class_q[s] == RC_EB;
      // the MSHR order: records waiting for an MSHR, and firsts of a quota order with quota free
      mshr_cand[s] = active[s] && (rec_class_q[s] == RC_MSHR
          || (rec_class_q[s] == RC_QUOTA && first[s] && quota_free[rec_part_q[s]]));
    end
    for (int s = 0; s < RSV_SOURCES; s++) begin
      first_mshr[s] = mshr_cand[s];
      for (int t = 0; t < RSV_SOURCES; t++) begin
        if (t != s && mshr_cand[t] && older[t][s]) first_mshr[s] = 1'b0;
      end
    end
    for (int p = 0; p < MAX_PARTS; p++) begin
      for (int s = 0; s < RSV_SOURCES; s++) begin
        first_quota[p][s] = first[s] && rec_class_q[s] == RC_QUOTA
            && rec_part_q[s] == PART_W'(p) && p < NUM_PARTITIONS;
      end
    end
  end

  // gates at D
  src_vec_t d_hot;

  always_comb begin
    for (int s = 0; s < RSV_SOURCES; s++) begin
      d_hot[s] = d_src == SRC_W'(s);
    end
  end

  assign d_mshr_free_any  = mshr_free_any && !(|(first_mshr & ~d_hot));
  assign d_eb_grant_ready = eb_grant_ready && !(|(first_eb & ~d_hot));
  assign eb_want          = |first_eb;

  always_comb begin
    for (int p = 0; p < MAX_PARTS; p++) begin
      d_part_full[p] = mshr_part_full[p] || |(first_quota[p] & ~d_hot);
    end
  end

  // record updates
  logic       own;
  logic       waits;
  rsv_class_e wait_class;

  assign own   = dres.valid && 32'(dres.src) < RSV_SOURCES;
  assign waits = !dres.accept && dres.reason inside {RSN_MSHR_FULL, RSN_QUOTA, RSN_EB_FULL};

  always_comb begin
    case (dres.reason)
      RSN_QUOTA:   wait_class = RC_QUOTA;
      RSN_EB_FULL: wait_class = RC_EB;
      default:     wait_class = RC_MSHR;
    endcase
  end

  // A preload's first cycle may take a buffer entry before its outcome. Its ownership of the
  // buffer then ends at that outcome, even a refusal after a COMMIT made it choose again.
  logic took_q;

  src_vec_t dres_hot;

  always_comb begin
    for (int s = 0; s < RSV_SOURCES; s++) dres_hot[s] = dres.src == SRC_W'(s);
  end

  assign eb_done = dres.valid && |(first_eb & dres_hot)
      && (dres.accept || dres.reason != RSN_EB_FULL || (dres.src == SRC_ENGINE && took_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      took_q <= 1'b0;
    end else if (dres.valid && dres.src == SRC_ENGINE) begin
      took_q <= 1'b0;
    end else if (eb_alloc && !dres.valid) begin
      took_q <= 1'b1;
    end
  end

  // sources behind an older record, registered
  src_vec_t behind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      behind_q <= '0;
    end else begin
      for (int s = 0; s < RSV_SOURCES; s++) begin
        behind_q[s] <= active[s] && !((rec_class_q[s] == RC_MSHR) ? first_mshr[s] : first[s]);
      end
    end
  end

  // the correction source never waits in an order
  assign behind = NUM_SOURCES'(behind_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_q <= '0;
      rec_susp_q  <= '0;
      rec_class_q <= {RSV_SOURCES{RC_MSHR}};
      rec_part_q  <= '0;
      others_q    <= '0;
    end else if (own) begin
      for (int s = 0; s < RSV_SOURCES; s++) begin
        if (dres.src == SRC_W'(s)) begin
          if (dres.accept) begin
            rec_valid_q[s] <= 1'b0;
            rec_susp_q[s]  <= 1'b0;
          end else if (waits) begin
            // The age is kept when the class changes, so that a source is never sent to the back
            // of the MSHR and quota orders in turn.
            rec_valid_q[s] <= 1'b1;
            rec_susp_q[s]  <= 1'b0;
            rec_class_q[s] <= wait_class;
            rec_part_q[s]  <= dres_part;
            if (!rec_valid_q[s]) begin
              for (int t = 0; t < RSV_SOURCES; t++) begin
                if (t != s) begin
                  others_q[s][other_index(s, t)] <= 1'b0;
                  others_q[t][other_index(t, s)] <= 1'b1;
                end
              end
            end
          end else begin
            // line wait: keeps its age and hides nothing
            rec_susp_q[s] <= rec_valid_q[s];
          end
        end
      end
    end
  end

endmodule
