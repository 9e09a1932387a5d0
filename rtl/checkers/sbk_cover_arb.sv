module sbk_cover_arb
  import sbk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS:0][WEIGHT_W-1:0] weight,
    input logic [NUM_PORTS:0][WEIGHT_W-1:0] share,
    input logic [NUM_PORTS:0]               shared_valid,
    input logic [NUM_PORTS:0]               issued,
    input logic [ WEIGHT_W-1:0]             used,
    input logic                             stay
);

  localparam logic [WEIGHT_W-1:0] WEIGHT_MAX = '1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A source is granted at its minimum when its field reads 0, and at its maximum when it takes
  // the last of WEIGHT_MAX grants in a row.
  logic [NUM_PORTS:0] at_min;
  logic [NUM_PORTS:0] at_max;
  logic               unequal;

  always_comb begin
    unequal = 1'b0;
    for (int source = 0; source <= NUM_PORTS; source++) begin
      at_min[source] = issued[source] && weight[source] == '0;
      at_max[source] = issued[source] && share[source] == WEIGHT_MAX && stay
          && used == WEIGHT_MAX - 1'b1;
      for (int other = 0; other <= NUM_PORTS; other++) begin
        if (shared_valid[source] && shared_valid[other] && share[source] != share[other]) begin
          unequal = 1'b1;
        end
      end
    end
  end

  cp_wrr_weights :
  cover property (|issued && unequal);

  cp_wrr_port0_min :
  cover property (at_min[0]);
  cp_wrr_port0_max :
  cover property (at_max[0]);
  cp_wrr_port1_min :
  cover property (at_min[1]);
  cp_wrr_port1_max :
  cover property (at_max[1]);
  cp_wrr_port2_min :
  cover property (at_min[2]);
  cp_wrr_port2_max :
  cover property (at_max[2]);
  cp_wrr_port3_min :
  cover property (at_min[3]);
  cp_wrr_port3_max :
  cover property (at_max[3]);
  cp_wrr_port4_min :
  cover property (at_min[4]);
  cp_wrr_port4_max :
  cover property (at_max[4]);
  cp_wrr_engine_min :
  cover property (at_min[NUM_PORTS]);
  cp_wrr_engine_max :
  cover property (at_max[NUM_PORTS]);

endmodule
