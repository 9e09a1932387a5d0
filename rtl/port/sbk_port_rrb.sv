module sbk_port_rrb
  import sbk_pkg::*;
  import sbk_port_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // slot for a new line request
    output logic                    alloc_avail,
    output logic       [SLOT_W-1:0] alloc_index,
    input  logic                    alloc,
    input  read_desc_t              alloc_desc,
    input  logic                    alloc_first_ends,
    input  logic       [PAGE_W-1:0] alloc_second_addr,
    input  logic                    alloc_second_ends,
    input  logic                    alloc_second_back,
    input  logic                    alloc_revisit,

    // line from a bank
    input logic                       fill,
    input logic  [        SLOT_W-1:0] fill_index,
    input logic  [        LINE_W-1:0] fill_data,
    input logic  [BEATS_PER_LINE-1:0] fill_beat_err,
    input resp_e                      fill_resp,

    // beat generator
    input  logic              pop,
    input  logic [SLOT_W-1:0] pop_index,
    input  logic [S_ID_W-1:0] pop_id,
    input  logic              free,
    input  logic [SLOT_W-1:0] free_index,
    input  logic              read,
    input  logic [SLOT_W-1:0] read_index,
    output logic [LINE_W-1:0] read_data,

    // slot state
    output logic       [RRB_LINES-1:0]                     filled,
    output logic       [RRB_LINES-1:0]                     head_flag,
    output logic       [RRB_LINES-1:0]                     link_valid,
    output logic       [RRB_LINES-1:0][        SLOT_W-1:0] link,
    output read_desc_t [RRB_LINES-1:0]                     desc,
    output logic       [RRB_LINES-1:0]                     first_ends,
    output logic       [RRB_LINES-1:0][        PAGE_W-1:0] second_addr,
    output logic       [RRB_LINES-1:0]                     second_ends,
    output logic       [RRB_LINES-1:0]                     second_back,
    output logic       [RRB_LINES-1:0]                     revisit,
    output logic       [RRB_LINES-1:0][BEATS_PER_LINE-1:0] beat_err,
    output resp_e      [RRB_LINES-1:0]                     resp,
    output logic       [  NUM_IDS-1:0]                     id_nonempty,
    output logic       [  NUM_IDS-1:0][        SLOT_W-1:0] id_head
);

  logic [RRB_LINES-1:0]             free_mask;
  logic [  NUM_IDS-1:0][SLOT_W-1:0] id_tail;
  logic [   S_ID_W-1:0]             alloc_id;
  logic                             pop_empties;
  logic                             append;
  logic [SLOT_SPAN-1:0]             link_valid_span;
  logic [SLOT_SPAN-1:0][SLOT_W-1:0] link_span;

  // lowest free slot
  always_comb begin
    alloc_index = '0;
    for (int slot = RRB_LINES - 1; slot >= 0; slot--) begin
      if (free_mask[slot]) alloc_index = SLOT_W'(slot);
    end
  end
  assign alloc_avail = |free_mask;

  // links padded to every value of a slot index, so a read past the last slot gives zero
  assign link_valid_span = SLOT_SPAN'(link_valid);
  assign link_span = $bits(link_span)'(link);

  // per-ID lists in allocation order
  assign alloc_id = alloc_desc.id;
  assign pop_empties = pop && !link_valid_span[pop_index];
  assign append = id_nonempty[alloc_id] && !(pop_empties && pop_id == alloc_id);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_mask   <= '1;
      filled      <= '0;
      head_flag   <= '0;
      link_valid  <= '0;
      id_nonempty <= '0;
    end else begin
      if (pop) begin
        head_flag[pop_index]  <= 1'b0;
        link_valid[pop_index] <= 1'b0;
        if (link_valid_span[pop_index]) begin
          head_flag[link_span[pop_index]] <= 1'b1;
        end else begin
          id_nonempty[pop_id] <= 1'b0;
        end
      end
      if (alloc) begin
        free_mask[alloc_index] <= 1'b0;
        filled[alloc_index]    <= alloc_desc.part_err;
        id_nonempty[alloc_id]  <= 1'b1;
        if (append) begin
          link_valid[id_tail[alloc_id]] <= 1'b1;
        end else begin
          head_flag[alloc_index] <= 1'b1;
        end
      end
      if (free) begin
        free_mask[free_index] <= 1'b1;
        filled[free_index]    <= 1'b0;
      end
      if (fill) begin
        filled[fill_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop && link_valid_span[pop_index]) begin
      id_head[pop_id] <= link_span[pop_index];
    end
    if (alloc) begin
      desc[alloc_index] <= alloc_desc;
      first_ends[alloc_index] <= alloc_first_ends;
      second_addr[alloc_index] <= alloc_second_addr;
      second_ends[alloc_index] <= alloc_second_ends;
      second_back[alloc_index] <= alloc_second_back;
      revisit[alloc_index] <= alloc_revisit;
      id_tail[alloc_id] <= alloc_index;
      if (append) begin
        link[id_tail[alloc_id]] <= alloc_index;
      end else begin
        id_head[alloc_id] <= alloc_index;
      end
    end
    if (fill) begin
      beat_err[fill_index] <= fill_beat_err;
      resp[fill_index]     <= fill_resp;
    end
  end

  // line storage
  sbk_sram_2p #(
      .DEPTH(RRB_LINES),
      .WIDTH(LINE_W)
  ) u_lines (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (fill),
      .write_addr(fill_index),
      .write_data(fill_data),
      .read_en   (read),
      .read_addr (read_index),
      .read_data (read_data)
  );

endmodule
