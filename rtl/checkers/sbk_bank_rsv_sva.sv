module sbk_bank_rsv_sva
  import sbk_pkg::*;
#(
    parameter int unsigned NUM_PARTITIONS = 16,
    parameter int unsigned RSV_SOURCES    = 7
) (
    input logic clk,
    input logic rst_n,

    // wait records and the firsts
    input logic [RSV_SOURCES-1:0]                  rec_valid,
    input logic [RSV_SOURCES-1:0]                  rec_susp,
    input logic [RSV_SOURCES-1:0][            1:0] rec_class,
    input logic [RSV_SOURCES-1:0][     PART_W-1:0] rec_part,
    input logic [RSV_SOURCES-1:0][RSV_SOURCES-1:0] older,
    input logic [RSV_SOURCES-1:0]                  first_mshr,
    input logic [RSV_SOURCES-1:0]                  first_eb,
    input logic [  MAX_PARTS-1:0][RSV_SOURCES-1:0] first_quota,
    input logic [NUM_SOURCES-1:0]                  behind,

    // outcome at D (the reason's entry is not read)
    /* verilator lint_off UNUSEDSIGNAL */
    input sbk_dres_t              dres,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [PART_W-1:0] d_part,
    input logic                   mshr_alloc,
    input logic                   eb_alloc,
    input logic                   eb_want,
    input logic                   eb_done
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [1:0] RC_MSHR = 2'd0;
  localparam logic [1:0] RC_QUOTA = 2'd1;
  localparam logic [1:0] RC_EB = 2'd2;

  logic [RSV_SOURCES-1:0] active;
  logic [RSV_SOURCES-1:0] d_hot;
  logic                   order_strict;
  logic                   order_transitive;
  logic                   waits;
  logic [RSV_SOURCES-1:0] src_row;
  logic [RSV_SOURCES-1:0] older_row;
  logic [            1:0] src_class;

  assign waits = dres.reason inside {RSN_MSHR_FULL, RSN_QUOTA, RSN_EB_FULL};

  // row and class of the last outcome's source
  logic [RSV_SOURCES-1:0] past_hot_q;

  always_ff @(posedge clk) past_hot_q <= d_hot;

  // row of this outcome's source
  always_comb begin
    older_row = '0;
    for (int s = 0; s < RSV_SOURCES; s++) begin
      if (d_hot[s]) older_row = older[s];
    end
  end

  always_comb begin
    src_row   = '0;
    src_class = '0;
    for (int s = 0; s < RSV_SOURCES; s++) begin
      if (past_hot_q[s]) begin
        src_row   = older[s];
        src_class = rec_class[s];
      end
    end
  end

  always_comb begin
    order_strict     = 1'b1;
    order_transitive = 1'b1;
    for (int s = 0; s < RSV_SOURCES; s++) begin
      active[s] = rec_valid[s] && !rec_susp[s];
      d_hot[s]  = dres.src == SRC_W'(s);
      for (int t = 0; t < RSV_SOURCES; t++) begin
        if (t != s && rec_valid[s] && rec_valid[t] && older[s][t] == older[t][s]) begin
          order_strict = 1'b0;
        end
        for (int u = 0; u < RSV_SOURCES; u++) begin
          if (rec_valid[s] && rec_valid[t] && rec_valid[u] && s != u && older[s][t]
              && older[t][u] && !older[s][u]) begin
            order_transitive = 1'b0;
          end
        end
      end
    end
  end

  // the order
  rsv_order_strict :
  assert property (order_strict && order_transitive)
  else $error("sbk_bank_rsv: the wait records are not in a strict order of age");

  rsv_one_first_mshr :
  assert property ($onehot0(first_mshr))
  else $error("sbk_bank_rsv: two firsts of the MSHR order");

  rsv_one_first_eb :
  assert property ($onehot0(first_eb))
  else $error("sbk_bank_rsv: two firsts of the buffer order");

  for (genvar p = 0; p < MAX_PARTS; p++) begin : g_part
    rsv_one_first_quota :
    assert property ($onehot0(first_quota[p]))
    else $error("sbk_bank_rsv: two firsts of the quota order of partition %0d", p);
  end

  rsv_first_is_active :
  assert property (((first_mshr | first_eb) & ~active) == '0)
  else $error("sbk_bank_rsv: a first without an active record");

  rsv_behind_has_record :
  assert property (behind[NUM_SOURCES-1:RSV_SOURCES] == '0 && (behind[RSV_SOURCES-1:0] & ~$past(
      active
  )) == '0)
  else $error("sbk_bank_rsv: a source without an active record waits behind another");

  for (genvar p = 0; p < MAX_PARTS; p++) begin : g_quota_part
    for (genvar s = 0; s < RSV_SOURCES; s++) begin : g_src
      rsv_quota_first_part :
      assert property (first_quota[p][s] |-> rec_part[s] == PART_W'(p) && p < NUM_PARTITIONS)
      else $error("sbk_bank_rsv: first of partition %0d's quota order holds another partition", p);
    end
  end

  // units at D go to the first
  rsv_mshr_to_first :
  assert property (mshr_alloc |-> (first_mshr & ~d_hot) == '0
      && (first_quota[d_part] & ~d_hot) == '0)
  else $error("sbk_bank_rsv: source %0d took an MSHR while another source is first", dres.src);

  rsv_eb_to_first :
  assert property (eb_alloc |-> (first_eb & ~d_hot) == '0)
  else $error("sbk_bank_rsv: an entry of the buffer was taken while another source is first");

  // records follow the outcomes
  rsv_accept_clears :
  assert property (dres.valid && dres.accept && 32'(dres.src) < RSV_SOURCES |=>
      !(|(rec_valid & $past(
      d_hot
  ))))
  else $error("sbk_bank_rsv: an accepted source kept its wait record");

  rsv_refusal_records :
  assert property (dres.valid && !dres.accept && waits && 32'(dres.src) < RSV_SOURCES |=>
      |(active & $past(
      d_hot
  )))
  else $error("sbk_bank_rsv: a source refused on a resource has no active record");

  rsv_join_youngest :
  assert property (dres.valid && !dres.accept && waits && 32'(dres.src) < RSV_SOURCES
      && !(|(rec_valid & d_hot)) |=> (src_row & rec_valid) == '0)
  else $error("sbk_bank_rsv: a joining source is older than a waiting one");

  rsv_age_kept :
  assert property (dres.valid && !dres.accept && 32'(dres.src) < RSV_SOURCES
      && |(rec_valid & d_hot) |=> src_row == $past(
      older_row
  ))
  else $error("sbk_bank_rsv: a waiting source changed its age");

  rsv_class_of_reason :
  assert property (dres.valid && !dres.accept && waits && 32'(dres.src) < RSV_SOURCES |=>
      src_class == ($past(
      dres.reason
  ) == RSN_QUOTA ? RC_QUOTA : $past(
      dres.reason
  ) == RSN_EB_FULL ? RC_EB : RC_MSHR))
  else $error("sbk_bank_rsv: a wait record has the class of another reason");

  // ownership requests
  rsv_want :
  assert property (eb_want == |first_eb)
  else $error("sbk_bank_rsv: the bank asks for the buffer without a first");

  rsv_done_of_first :
  assert property (eb_done |-> dres.valid && |(first_eb & d_hot))
  else $error("sbk_bank_rsv: a buffer first is done without an outcome of it");

  // cover points
  cover property (mshr_alloc && $countones(active) >= 2);
  cover property (|(behind[RSV_SOURCES-1:0] & ~(first_mshr | first_eb)));
  cover property (eb_alloc && $countones(active & ~first_eb) >= 1 && first_eb != '0);
  cover property (dres.valid && !dres.accept && dres.reason == RSN_MSHR_FULL
      && |(rec_valid & d_hot & ~rec_susp) && rec_class[dres.src] == RC_QUOTA);
  cover property (|(rec_susp & rec_valid));

endmodule
