`timescale 1ns / 1ps

module lrp_reset_x_case #(
    parameter string NAME = "reset",
    parameter bit    SINGLE_CYCLE = 1'b0
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);
  import lrp_pkg::*;

  localparam int DEFAULT_RESET_CYCLES = 20;
  localparam int DEFAULT_CHECK_CYCLES = 3000;
  localparam int MAX_REPORTS = 20;
  localparam int CODE_READY_CYCLE = CLEAR_CYCLES + 1;

  // idle inputs
  logic                          rst_n = 1'b0;
  logic [    EV_LANES-1:0]       tdc_valid = '0;
  logic [    EV_LANES-1:0][31:0] tdc_data = '0;
  logic                          mrk_valid = 1'b0;
  logic [       TAG_W-1:0]       mrk_tag = '0;
  logic [      TEMP_W-1:0]       temp_code = TEMP_W'(2048);
  logic [     ANGLE_W-1:0]       scan_angle = '0;
  logic                          psel = 1'b0;
  logic                          penable = 1'b0;
  logic                          pwrite = 1'b0;
  logic [  APB_ADDR_W-1:0]       paddr = '0;
  logic [            31:0]       pwdata = '0;
  logic [             3:0]       pstrb = '0;
  logic [             2:0]       pprot = '0;
  logic                          awready = 1'b0;
  logic                          wready = 1'b0;
  logic                          bvalid = 1'b0;
  logic [    AXI_ID_W-1:0]       bid = '0;
  logic [             1:0]       bresp = '0;
  logic                          arready = 1'b0;
  logic                          rvalid = 1'b0;
  logic [    AXI_ID_W-1:0]       rid = '0;
  logic [  AXI_DATA_W-1:0]       rdata = '0;
  logic [             1:0]       rresp = '0;
  logic                          rlast = 1'b0;
  logic                          code_req_valid = 1'b0;
  logic [       TAG_W-1:0]       code_req_tag = '0;

  // outputs
  logic [    EV_LANES-1:0]       tdc_ready;
  logic                          mrk_ready;
  logic [            31:0]       prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;
  logic                          awvalid;
  logic [    AXI_ID_W-1:0]       awid;
  logic [  AXI_ADDR_W-1:0]       awaddr;
  logic [             7:0]       awlen;
  logic [             2:0]       awsize;
  logic [             1:0]       awburst;
  logic [             3:0]       awcache;
  logic [             2:0]       awprot;
  logic                          wvalid;
  logic [  AXI_DATA_W-1:0]       wdata;
  logic [  AXI_STRB_W-1:0]       wstrb;
  logic                          wlast;
  logic                          bready;
  logic                          arvalid;
  logic [    AXI_ID_W-1:0]       arid;
  logic [  AXI_ADDR_W-1:0]       araddr;
  logic [             7:0]       arlen;
  logic [             2:0]       arsize;
  logic [             1:0]       arburst;
  logic [             3:0]       arcache;
  logic [             2:0]       arprot;
  logic                          rready;
  logic                          code_req_ready;
  logic                          code_rsp_valid;
  logic [       TAG_W-1:0]       code_rsp_tag;
  logic [CODE_DELAY_W-1:0]       code_rsp_delay;

  lrp_top dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tdc_valid     (tdc_valid),
      .i_tdc_data      (tdc_data),
      .o_tdc_ready     (tdc_ready),
      .i_mrk_valid     (mrk_valid),
      .i_mrk_tag       (mrk_tag),
      .o_mrk_ready     (mrk_ready),
      .i_temp_code     (temp_code),
      .i_scan_angle    (scan_angle),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (pprot),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_irq           (irq),
      .i_code_req_valid(code_req_valid),
      .i_code_req_tag  (code_req_tag),
      .o_code_req_ready(code_req_ready),
      .o_code_rsp_valid(code_rsp_valid),
      .o_code_rsp_tag  (code_rsp_tag),
      .o_code_rsp_delay(code_rsp_delay),
      .o_awvalid       (awvalid),
      .i_awready       (awready),
      .o_awid          (awid),
      .o_awaddr        (awaddr),
      .o_awlen         (awlen),
      .o_awsize        (awsize),
      .o_awburst       (awburst),
      .o_awcache       (awcache),
      .o_awprot        (awprot),
      .o_wvalid        (wvalid),
      .i_wready        (wready),
      .o_wdata         (wdata),
      .o_wstrb         (wstrb),
      .o_wlast         (wlast),
      .i_bvalid        (bvalid),
      .o_bready        (bready),
      .i_bid           (bid),
      .i_bresp         (bresp),
      .o_arvalid       (arvalid),
      .i_arready       (arready),
      .o_arid          (arid),
      .o_araddr        (araddr),
      .o_arlen         (arlen),
      .o_arsize        (arsize),
      .o_arburst       (arburst),
      .o_arcache       (arcache),
      .o_arprot        (arprot),
      .i_rvalid        (rvalid),
      .o_rready        (rready),
      .i_rid           (rid),
      .i_rdata         (rdata),
      .i_rresp         (rresp),
      .i_rlast         (rlast)
  );

  // control outputs by name
  localparam int CONTROLS = 12;
  localparam int PSLVERR_INDEX = 3;
  localparam string CONTROL_NAMES[CONTROLS] = '{
      "o_tdc_ready",
      "o_mrk_ready",
      "o_pready",
      "o_pslverr",
      "o_irq",
      "o_awvalid",
      "o_wvalid",
      "o_bready",
      "o_arvalid",
      "o_rready",
      "o_code_req_ready",
      "o_code_rsp_valid"
  };

  function automatic logic [EV_LANES-1:0] control_value(int index);
    case (index)
      0: return tdc_ready;
      1: return EV_LANES'(mrk_ready);
      2: return EV_LANES'(pready);
      3: return EV_LANES'(pslverr);
      4: return EV_LANES'(irq);
      5: return EV_LANES'(awvalid);
      6: return EV_LANES'(wvalid);
      7: return EV_LANES'(bready);
      8: return EV_LANES'(arvalid);
      9: return EV_LANES'(rready);
      10: return EV_LANES'(code_req_ready);
      default: return EV_LANES'(code_rsp_valid);
    endcase
  endfunction

  int first_unknown [CONTROLS];
  int unknown_cycles[CONTROLS];

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR: %s: %s", NAME, message);
  endfunction

  // The design's own assertions read i_rst_n after the clock edge, so at the
  // edge that ends a single reset cycle they check values of that cycle, in
  // which every register is still unknown. They are off until cycle 0 here.
  initial if (SINGLE_CYCLE) $assertoff(0, dut);

  // Inputs change and outputs are read at the falling edge, half a cycle away
  // from the rising edge, so a netlist without delays is read after it settles.
  // Cycle 0 of the simulation ends at the first rising edge, so the falling
  // edge of cycle k is the k-th one. The pin is low in cycles 0 to
  // reset_cycles - 1, and the block is in reset RESET_LATENCY cycles later.
  initial begin
    int reset_cycles;
    int check_cycles;
    int out_of_reset;
    done   = 1'b0;
    errors = 0;
    checks = 0;
    if (SINGLE_CYCLE) reset_cycles = 1;
    else if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = DEFAULT_RESET_CYCLES;
    if (!$value$plusargs("check_cycles=%d", check_cycles)) check_cycles = DEFAULT_CHECK_CYCLES;
    out_of_reset = reset_cycles + RESET_LATENCY;
    foreach (first_unknown[i]) begin
      first_unknown[i]  = -1;
      unknown_cycles[i] = 0;
    end
    $display(
        "%s: pin low for %0d cycles, block in reset in cycles %0d to %0d, outputs checked for %0d cycles after",
        NAME, reset_cycles, RESET_LATENCY, out_of_reset - 1, check_cycles);

    for (int cycle = 1; cycle < out_of_reset + check_cycles; cycle++) begin
      @(negedge clk);

      // In reset the outputs of the port table are low. PSLVERR, which the table
      // leaves open, is a register output, so it is known only after the first
      // reset edge, at the end of the first cycle in reset.
      if (cycle >= RESET_LATENCY && cycle < out_of_reset) begin
        for (int i = 0; i < CONTROLS; i++) begin
          if (i == PSLVERR_INDEX && cycle == RESET_LATENCY) continue;
          checks++;
          if (i == PSLVERR_INDEX ? $isunknown(control_value(i)) : control_value(i) !== '0)
            report($sformatf(
                   "%s is %b in reset, cycle %0d", CONTROL_NAMES[i], control_value(i), cycle));
        end
      end

      // after reset every control output is known in every cycle
      if (cycle >= out_of_reset) begin
        if (cycle == out_of_reset && SINGLE_CYCLE) $asserton(0, dut);
        for (int i = 0; i < CONTROLS; i++) begin
          checks++;
          if ($isunknown(control_value(i))) begin
            if (first_unknown[i] < 0) first_unknown[i] = cycle - out_of_reset;
            unknown_cycles[i]++;
            report($sformatf(
                   "%s is %b in cycle %0d after reset",
                   CONTROL_NAMES[i],
                   control_value(
                       i
                   ),
                   cycle - out_of_reset
                   ));
          end
        end
      end

      // the code port takes requests from cycle 2,049 on, and answers none without one
      if (cycle >= out_of_reset) begin
        checks++;
        if (code_req_ready !== (cycle - out_of_reset >= CODE_READY_CYCLE))
          report($sformatf(
                 "o_code_req_ready is %b in cycle %0d after reset",
                 code_req_ready,
                 cycle - out_of_reset
                 ));
        checks++;
        if (code_rsp_valid !== 1'b0)
          report($sformatf(
                 "o_code_rsp_valid is %b in cycle %0d after reset",
                 code_rsp_valid,
                 cycle - out_of_reset
                 ));
      end

      rst_n = (cycle >= reset_cycles);
    end

    for (int i = 0; i < CONTROLS; i++) begin
      if (unknown_cycles[i] > 0) begin
        $display("%s: %s unknown in %0d of %0d cycles, first in cycle %0d", NAME, CONTROL_NAMES[i],
                 unknown_cycles[i], check_cycles, first_unknown[i]);
      end else begin
        $display("%s: %s known in all %0d cycles", NAME, CONTROL_NAMES[i], check_cycles);
      end
    end
    $display("%s: %0d checks, %0d errors", NAME, checks, errors);
    done = 1'b1;
  end

endmodule
