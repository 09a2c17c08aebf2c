`timescale 1ns / 1ps

module tb_top;
  import lrp_pkg::*;
  import lrp_tb_common_pkg::*;
  import lrp_env_pkg::*;

  logic clk = 1'b0;
  always #0.938 clk = ~clk;

  lrp_tb_if vif (.clk(clk));

  initial begin
    vif.rst_pin_n = 1'b0;
    vif.tdc_valid = '0;
    vif.tdc_data = '0;
    vif.mrk_valid = 1'b0;
    vif.mrk_tag = '0;
    vif.temp_code = 12'd2048;
    vif.scan_angle = '0;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
    vif.awready = 1'b0;
    vif.wready = 1'b0;
    vif.bvalid = 1'b0;
    vif.bid = '0;
    vif.bresp = '0;
    vif.arready = 1'b0;
    vif.rvalid = 1'b0;
    vif.rid = '0;
    vif.rdata = '0;
    vif.rresp = '0;
    vif.rlast = 1'b0;
    vif.code_req_valid = 1'b0;
    vif.code_req_tag = '0;
  end

  initial vif.cycle = 0;
  always @(posedge clk) vif.cycle <= vif.cycle + 1;

  // The gate-level build defines LRP_GATE_LEVEL. Hierarchical references,
  // binds and monitors of signals inside dut go under `ifndef LRP_GATE_LEVEL,
  // because the netlist keeps few internal names.
  lrp_top dut (
    .i_clk(clk),
    .i_rst_n(vif.rst_pin_n),
    .i_tdc_valid(vif.tdc_valid),
    .i_tdc_data(vif.tdc_data),
    .o_tdc_ready(vif.tdc_ready),
    .i_mrk_valid(vif.mrk_valid),
    .i_mrk_tag(vif.mrk_tag),
    .o_mrk_ready(vif.mrk_ready),
    .i_temp_code(vif.temp_code),
    .i_scan_angle(vif.scan_angle),
    .i_psel(vif.psel),
    .i_penable(vif.penable),
    .i_pwrite(vif.pwrite),
    .i_paddr(vif.paddr),
    .i_pwdata(vif.pwdata),
    .i_pstrb(vif.pstrb),
    .i_pprot(vif.pprot),
    .o_prdata(vif.prdata),
    .o_pready(vif.pready),
    .o_pslverr(vif.pslverr),
    .o_irq(vif.irq),
    .i_code_req_valid(vif.code_req_valid),
    .i_code_req_tag(vif.code_req_tag),
    .o_code_req_ready(vif.code_req_ready),
    .o_code_rsp_valid(vif.code_rsp_valid),
    .o_code_rsp_tag(vif.code_rsp_tag),
    .o_code_rsp_delay(vif.code_rsp_delay),
    .o_awvalid(vif.awvalid),
    .i_awready(vif.awready),
    .o_awid(vif.awid),
    .o_awaddr(vif.awaddr),
    .o_awlen(vif.awlen),
    .o_awsize(vif.awsize),
    .o_awburst(vif.awburst),
    .o_awcache(vif.awcache),
    .o_awprot(vif.awprot),
    .o_wvalid(vif.wvalid),
    .i_wready(vif.wready),
    .o_wdata(vif.wdata),
    .o_wstrb(vif.wstrb),
    .o_wlast(vif.wlast),
    .i_bvalid(vif.bvalid),
    .o_bready(vif.bready),
    .i_bid(vif.bid),
    .i_bresp(vif.bresp),
    .o_arvalid(vif.arvalid),
    .i_arready(vif.arready),
    .o_arid(vif.arid),
    .o_araddr(vif.araddr),
    .o_arlen(vif.arlen),
    .o_arsize(vif.arsize),
    .o_arburst(vif.arburst),
    .o_arcache(vif.arcache),
    .o_arprot(vif.arprot),
    .i_rvalid(vif.rvalid),
    .o_rready(vif.rready),
    .i_rid(vif.rid),
    .i_rdata(vif.rdata),
    .i_rresp(vif.rresp),
    .i_rlast(vif.rlast)
  );

  // cycles since the block left reset, 0 in cycle 0
  int unsigned since_reset;
  always @(posedge clk) begin
    if (!vif.rst_n) since_reset <= 0;
    else if (since_reset < 32'hffff_ffff) since_reset <= since_reset + 1;
  end

  // the block's state is unknown until the first reset has reached the logic
  logic started;
  assign started = vif.cycle >= RESET_LATENCY;

  // The design's own assertions are held off until the block leaves its first
  // reset. The reset registers start at random values in the *_rinit variants
  // and can let a unit run on random state in cycles 0 and 1, and a disable iff
  // reads the unit's reset after the edge, so at the edge that ends a one-cycle
  // reset from power-up the checked values are still unknown.
  initial begin
    $assertoff(0, dut);
    wait (started && vif.rst_n === 1'b1);
    @(negedge clk);
    $asserton(0, dut);
  end

  // handshake outputs
  logic [EV_LANES+6:0] handshake;
  assign handshake = {vif.tdc_ready, vif.mrk_ready, vif.pready, vif.awvalid, vif.wvalid, vif.bready,
                      vif.arvalid, vif.rready};

  // port rules
  ready_lanes_equal :
  assert property (@(posedge clk) vif.rst_n |-> (vif.tdc_ready == '0 || vif.tdc_ready == '1))
  else fail($sformatf("o_tdc_ready lanes differ: %b", $sampled(vif.tdc_ready)));

  ready_marker_equal :
  assert property (@(posedge clk) vif.rst_n |-> vif.mrk_ready == vif.tdc_ready[0])
  else fail("o_mrk_ready differs from o_tdc_ready");

  // low in cycles 0 to CLEAR_CYCLES, as ready may rise in cycle CLEAR_CYCLES + 1 at the earliest
  ready_low_in_init :
  assert property (@(posedge clk) (started && vif.rst_n && since_reset <= CLEAR_CYCLES) |->
                   (vif.tdc_ready == '0 && !vif.mrk_ready))
  else fail($sformatf("ready high in cycle %0d after reset, before the initial clear ends", $sampled(since_reset)));

  quiet_in_reset :
  assert property (@(posedge clk) (started && !vif.rst_n) |-> handshake == '0)
  else fail($sformatf({"handshake output high in reset: tdc_ready %b mrk_ready %0b pready %0b awvalid %0b ",
                       "wvalid %0b bready %0b arvalid %0b rready %0b"}, $sampled(vif.tdc_ready),
                      $sampled(vif.mrk_ready), $sampled(vif.pready), $sampled(vif.awvalid), $sampled(vif.wvalid),
                      $sampled(vif.bready), $sampled(vif.arvalid), $sampled(vif.rready)));

  // o_bready is high out of reset, in the reset latency as well. Cycle 0 is
  // left to the test reset_bready, because the block raises it a cycle late.
  bready_out_of_reset :
  assert property (@(posedge clk) (started && vif.rst_n && since_reset > 0) |-> vif.bready)
  else fail($sformatf("o_bready low out of reset%s", $sampled(vif.rst_pending) ? ", in the reset latency" : ""));

  // no wait state but for a TBL_DATA read, in the reset latency as well
  apb_no_wait :
  assert property (@(posedge clk) (started && vif.rst_n && vif.psel && vif.penable &&
                                   (vif.pwrite || vif.paddr != REG_TBL_DATA)) |-> vif.pready)
  else fail($sformatf("no PREADY in the access cycle at 0x%03h%s", $sampled(vif.paddr),
               $sampled(vif.rst_pending) ? ", in the reset latency" : ""));

  irq_low_in_reset :
  assert property (@(posedge clk) (started && !vif.rst_n) |-> !vif.irq)
  else fail("o_irq high in reset");

  outputs_known :
  assert property (@(posedge clk) vif.rst_n |->
                   !$isunknown({vif.tdc_ready, vif.mrk_ready, vif.pready, vif.irq, vif.awvalid,
                                vif.wvalid, vif.arvalid, vif.bready, vif.rready}))
  else fail("control output unknown");

  apb_known :
  assert property (@(posedge clk) (vif.rst_n && vif.psel && vif.penable && vif.pready) |->
                   !$isunknown({vif.prdata, vif.pslverr}))
  else fail("apb read data or PSLVERR unknown");

  // held in the reset latency as well, until the logic is in reset
  aw_stable :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   (vif.awvalid && !vif.awready) |=> (vif.awvalid && $stable(vif.awaddr) && $stable(vif.awlen)))
  else fail("AW dropped or changed before AWREADY");

  w_stable :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   (vif.wvalid && !vif.wready) |=> (vif.wvalid && $stable(vif.wdata) && $stable(vif.wlast)))
  else fail("W dropped or changed before WREADY");

  ar_stable :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
                   (vif.arvalid && !vif.arready) |=> (vif.arvalid && $stable(vif.araddr) && $stable(vif.arlen)))
  else fail("AR dropped or changed before ARREADY");

  axi_known :
  assert property (@(posedge clk) vif.rst_n |->
                   ((!vif.awvalid || !$isunknown({vif.awaddr, vif.awlen})) &&
                    (!vif.wvalid || !$isunknown({vif.wdata, vif.wlast, vif.wstrb})) &&
                    (!vif.arvalid || !$isunknown({vif.araddr, vif.arlen}))))
  else fail("axi payload unknown while valid");

  // shot code port
  code_ready_in_init :
  assert property (@(posedge clk) (started && vif.rst_n && since_reset <= CLEAR_CYCLES) |-> !vif.code_req_ready)
  else fail($sformatf("o_code_req_ready high in cycle %0d after reset, in the initial clear", $sampled(since_reset)));

  code_ready_after_init :
  assert property (@(posedge clk) (started && vif.rst_n && since_reset > CLEAR_CYCLES) |-> vif.code_req_ready)
  else fail($sformatf("o_code_req_ready low in cycle %0d after reset%s", $sampled(since_reset),
               $sampled(vif.rst_pending) ? ", in the reset latency" : ""));

  code_quiet_in_reset :
  assert property (@(posedge clk) (started && !vif.rst_n) |-> (!vif.code_req_ready && !vif.code_rsp_valid))
  else fail($sformatf("code port output high in reset: ready %0b answer %0b", $sampled(vif.code_req_ready),
                      $sampled(vif.code_rsp_valid)));

  code_known :
  assert property (@(posedge clk) vif.rst_n |->
                   (!$isunknown({vif.code_req_ready, vif.code_rsp_valid}) &&
                    (!vif.code_rsp_valid || !$isunknown({vif.code_rsp_tag, vif.code_rsp_delay}))))
  else fail("code port output unknown");

  // an answer exactly CODE_LATENCY cycles after each transfer, none otherwise, while out of reset throughout
  logic [CODE_LATENCY-1:0] code_sent_history;
  logic [CODE_LATENCY:0] code_live_history;
  always @(posedge clk) begin
    code_sent_history <= {code_sent_history[CODE_LATENCY-2:0], vif.code_req_valid && vif.code_req_ready};
    code_live_history <= {code_live_history[CODE_LATENCY-1:0], vif.rst_n};
  end

  code_answer_timing :
  assert property (@(posedge clk) (started && vif.rst_n && &code_live_history) |->
                   vif.code_rsp_valid == code_sent_history[CODE_LATENCY-1])
  else fail($sformatf("o_code_rsp_valid %0b, a request %s transferred %0d cycles before", $sampled(vif.code_rsp_valid),
                      $sampled(code_sent_history[CODE_LATENCY-1]) ? "was" : "was not", CODE_LATENCY));

  lrp_upset_hook upset_hook (
      .clk(clk),
      .cycle(vif.cycle)
  );

  // test
  lrp_env env;

  // +progress=N prints the cycle and the points checked every N cycles, to
  // follow long runs such as the gate-level simulation
  initial begin
    longint every;
    if ($value$plusargs("progress=%d", every) && every > 0) begin
      forever begin
        repeat (every) @(posedge clk);
        $display("progress: cycle %0d, %0d points checked", vif.cycle,
                 env == null ? 0 : env.sb.points_checked);
      end
    end
  end
  string test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "first_call";
    env = new(vif, test_name);
    fork
      env.run_loop();
      env.watchdog();
    join_none
    env.run_test(test_name);
  end

endmodule
