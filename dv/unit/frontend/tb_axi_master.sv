module tb_axi_master
  import tb_frontend_pkg::*;
  import tb_random_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    sbk_axi_if.master axi
);

  // registers driving the port; the model updates them at the clock edge
  bit ar_valid;
  tb_burst ar_burst;
  bit aw_valid;
  tb_burst aw_burst;
  bit w_valid;
  int w_beat;
  bit r_ready;
  bit b_ready;

  bit ar_valid_drv, aw_valid_drv, w_valid_drv, r_ready_drv, b_ready_drv;
  logic [3:0] ar_id_drv, aw_id_drv, ar_user_drv, aw_user_drv;
  logic [39:0] ar_addr_drv, aw_addr_drv;
  logic [7:0] ar_len_drv, aw_len_drv;
  logic [2:0] ar_size_drv, aw_size_drv;
  logic [1:0] ar_burst_drv, aw_burst_drv;
  logic ar_lock_drv, aw_lock_drv;
  logic [127:0] w_data_drv;
  logic [15:0] w_strb_drv;
  logic w_last_drv;

  assign axi.arvalid = ar_valid_drv;
  assign axi.arid = ar_id_drv;
  assign axi.araddr = ar_addr_drv;
  assign axi.arlen = ar_len_drv;
  assign axi.arsize = ar_size_drv;
  assign axi.arburst = ar_burst_drv;
  assign axi.arlock = ar_lock_drv;
  assign axi.arcache = 4'h3;
  assign axi.arprot = 3'h0;
  assign axi.arqos = 4'h0;
  assign axi.aruser = ar_user_drv;
  assign axi.awvalid = aw_valid_drv;
  assign axi.awid = aw_id_drv;
  assign axi.awaddr = aw_addr_drv;
  assign axi.awlen = aw_len_drv;
  assign axi.awsize = aw_size_drv;
  assign axi.awburst = aw_burst_drv;
  assign axi.awlock = aw_lock_drv;
  assign axi.awcache = 4'h3;
  assign axi.awprot = 3'h0;
  assign axi.awqos = 4'h0;
  assign axi.awuser = aw_user_drv;
  assign axi.wvalid = w_valid_drv;
  assign axi.wdata = w_data_drv;
  assign axi.wstrb = w_strb_drv;
  assign axi.wlast = w_last_drv;
  assign axi.rready = r_ready_drv;
  assign axi.bready = b_ready_drv;

  task automatic check_r_beat();
    tb_burst b;
    int n;
    int want;
    int rid;
    rid = int'(axi.rid);
    b   = r_active[PORT];
    if (b == null) begin
      if (r_wait[PORT][rid].size() == 0) begin
        fail($sformatf("port %0d: R beat for id %0d with no read outstanding", PORT, rid));
        return;
      end
      b = r_wait[PORT][rid][0];
      r_active[PORT] = b;
    end else if (b.id != rid) begin
      fail($sformatf("port %0d: R beat of id %0d inside a burst of id %0d", PORT, rid, b.id));
      return;
    end
    n = b.beats_seen;
    if (n == 0) begin
      b.first_beat_cycle = cycle;
      last_latency = int'(cycle - b.handshake_cycle);
    end
    want = b.read_resp(n);
    if (int'(axi.rresp) != want) begin
      fail($sformatf(
           "port %0d: beat %0d rresp %0d, expected %0d (%s)", PORT, n, axi.rresp, want, b.describe()
           ));
    end
    if (axi.rlast != (n == b.len)) begin
      fail($sformatf("port %0d: beat %0d rlast %0d (%s)", PORT, n, axi.rlast, b.describe()));
    end
    if (want != TB_SLVERR || b.part_err()) begin
      longint unsigned base;
      base = b.beat_addr(n) & ~longint'(15);
      for (int lane = b.lane_low(n); lane <= b.lane_high(n); lane++) begin
        byte unsigned expect_byte;
        expect_byte = b.part_err() ? 8'h00 : expected_byte(base + longint'(lane));
        if (axi.rdata[lane*8+:8] !== expect_byte) begin
          fail($sformatf(
               "port %0d: beat %0d lane %0d data %h, expected %h (%s)",
               PORT,
               n,
               lane,
               axi.rdata[lane*8+:8],
               expect_byte,
               b.describe()
               ));
          break;
        end
      end
    end
    b.beats_seen++;
    r_beats++;
    if (n == b.len) begin
      void'(r_wait[PORT][rid].pop_front());
      r_active[PORT] = null;
      reads_done++;
    end
  endtask

  task automatic check_b_beat();
    tb_burst b;
    int bid;
    bid = int'(axi.bid);
    if (b_wait[PORT][bid].size() == 0) begin
      fail($sformatf("port %0d: B for id %0d with no write outstanding", PORT, bid));
      return;
    end
    b = b_wait[PORT][bid].pop_front();
    if (int'(axi.bresp) != b.write_resp()) begin
      fail($sformatf(
           "port %0d: bresp %0d, expected %0d (%s)", PORT, axi.bresp, b.write_resp(), b.describe()
           ));
    end
    writes_done++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid = 0;
      aw_valid = 0;
      w_valid  = 0;
      w_beat   = 0;
      r_ready  = 0;
      b_ready  = 0;
    end else begin
      // handshakes of the cycle that ends now
      if (ar_valid && axi.arready) begin
        tb_burst b;
        b = ar_todo[PORT].pop_front();
        b.handshake_cycle = cycle;
        r_wait[PORT][b.id].push_back(b);
        if (b.part_err()) partition_lines.push_back(b.addr >> 6);
        ar_valid = 0;
      end
      if (aw_valid && axi.awready) begin
        tb_burst b;
        b = aw_todo[PORT].pop_front();
        b.handshake_cycle = cycle;
        b_wait[PORT][b.id].push_back(b);
        if (b.part_err()) partition_lines.push_back(b.addr >> 6);
        aw_valid = 0;
      end
      if (w_valid && axi.wready) begin
        w_beat++;
        if (w_beat == w_todo[PORT][0].beats()) begin
          void'(w_todo[PORT].pop_front());
          w_beat = 0;
        end
        w_valid = 0;
      end
      if (axi.rvalid && r_ready) check_r_beat();
      if (axi.bvalid && b_ready) check_b_beat();

      // next transfers
      if (!ar_valid && ar_todo[PORT].size() > 0 && !chance(valid_gap_pct)) begin
        ar_valid = 1;
        ar_burst = ar_todo[PORT][0];
      end
      if (!aw_valid && aw_todo[PORT].size() > 0 && !chance(valid_gap_pct)) begin
        aw_valid = 1;
        aw_burst = aw_todo[PORT][0];
      end
      if (!w_valid && w_todo[PORT].size() > 0 && !chance(valid_gap_pct)) begin
        w_valid = 1;
      end
      r_ready = chance(rready_pct);
      b_ready = chance(bready_pct);
    end

    ar_valid_drv <= ar_valid;
    aw_valid_drv <= aw_valid;
    w_valid_drv  <= w_valid;
    r_ready_drv  <= r_ready;
    b_ready_drv  <= b_ready;
    if (ar_valid) begin
      ar_id_drv <= 4'(ar_burst.id);
      ar_addr_drv <= 40'(ar_burst.addr);
      ar_len_drv <= 8'(ar_burst.len);
      ar_size_drv <= 3'(ar_burst.size);
      ar_burst_drv <= 2'(ar_burst.kind);
      ar_lock_drv <= ar_burst.lock;
      ar_user_drv <= 4'(ar_burst.user);
    end
    if (aw_valid) begin
      aw_id_drv <= 4'(aw_burst.id);
      aw_addr_drv <= 40'(aw_burst.addr);
      aw_len_drv <= 8'(aw_burst.len);
      aw_size_drv <= 3'(aw_burst.size);
      aw_burst_drv <= 2'(aw_burst.kind);
      aw_lock_drv <= aw_burst.lock;
      aw_user_drv <= 4'(aw_burst.user);
    end
    if (w_valid) begin
      w_data_drv <= w_todo[PORT][0].wdata[w_beat];
      w_strb_drv <= w_todo[PORT][0].wstrb[w_beat];
      w_last_drv <= w_beat == w_todo[PORT][0].len;
    end
  end

endmodule
