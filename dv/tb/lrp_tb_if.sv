`timescale 1ns / 1ps

interface lrp_tb_if (
  input logic clk
);
  import lrp_pkg::*;

  logic rst_pin_n;
  longint cycle;

  // reset as the logic sees it
  // The block takes i_rst_n RESET_LATENCY cycles late, so rst_n is the pin
  // delayed by that much. Wherever the testbench asks whether the block is in
  // reset, it reads rst_n and never the pin. It is two-state, so the block
  // counts as in reset from time 0.
  bit [RESET_LATENCY-1:0] rst_history;
  logic [RESET_LATENCY:0] rst_chain;
  bit rst_n;
  bit rst_pending;

  always @(posedge clk) rst_history <= rst_chain[RESET_LATENCY-1:0];

  assign rst_chain = {rst_history, rst_pin_n};
  assign rst_n = rst_history[RESET_LATENCY-1];
  // pin low, logic not yet in reset (cycles a and a + 1)
  assign rst_pending = rst_n && !(&rst_chain[RESET_LATENCY-1:0]);

  // event lanes and markers
  logic [EV_LANES-1:0] tdc_valid;
  logic [EV_LANES-1:0][31:0] tdc_data;
  logic [EV_LANES-1:0] tdc_ready;
  logic mrk_valid;
  logic [TAG_W-1:0] mrk_tag;
  logic mrk_ready;
  logic [TEMP_W-1:0] temp_code;
  logic [ANGLE_W-1:0] scan_angle;

  // shot code port
  logic code_req_valid;
  logic [TAG_W-1:0] code_req_tag;
  logic code_req_ready;
  logic code_rsp_valid;
  logic [TAG_W-1:0] code_rsp_tag;
  logic [CODE_DELAY_W-1:0] code_rsp_delay;
  // shots fired with delay 0 because their answer was not in, read by the coverage build
  int unsigned code_late_fires = 0;

  // apb
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  // axi write
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;

  // axi read
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

endinterface
