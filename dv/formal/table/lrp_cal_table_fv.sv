module lrp_cal_table_fv
  import lrp_pkg::*;
#(
    parameter int FV_WORDS = 8
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_load_start,
    input logic                      i_wr_valid,
    input tbl_wr_t                   i_wr,
    input logic                      i_load_done,
    input logic                      i_point_start,
    input logic                      i_running,
    input logic                      i_snap_idle,
    input logic                      i_snap_rd,
    input logic                      i_snap_bank,
    input logic     [TBL_ADDR_W-1:0] i_snap_addr,
    input logic                      i_hold,
    input logic                      i_fac_rd,
    input logic                      i_fac_wr,
    input logic     [TBL_ADDR_W-1:0] i_fac_addr,
    input logic     [          31:0] i_fac_wdata,
    input logic                      i_rb_req,
    input logic     [TBL_ADDR_W-1:0] i_rb_addr,
    input logic                      i_rb_shadow,
    input ecc_cfg_t                  i_ecc_cfg,
    input ecc_inj_t                  i_ecc_inj
);

  // outputs are not checked here, the properties sit in the table itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 shadow_ready;
  logic                 start_bank;
  logic          [ 1:0] bank_new;
  logic          [31:0] snap_rdata;
  logic                 snap_ue;
  logic          [31:0] fac_rdata;
  logic                 fac_ue;
  logic                 rb_valid;
  logic          [31:0] rb_data;
  ecc_ev_t              ecc_ev;
  ecc_inj_done_t        ecc_inj_done;
  logic                 clear_done;
  /* verilator lint_on UNUSEDSIGNAL */

  lrp_cal_table #(
      .WORDS(FV_WORDS),
      .DEPTH(FV_WORDS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load_start  (i_load_start),
      .i_wr_valid    (i_wr_valid),
      .i_wr          (i_wr),
      .i_load_done   (i_load_done),
      .i_point_start (i_point_start),
      .i_running     (i_running),
      .i_snap_idle   (i_snap_idle),
      .o_shadow_ready(shadow_ready),
      .o_start_bank  (start_bank),
      .o_bank_new    (bank_new),
      .i_snap_rd     (i_snap_rd),
      .i_snap_bank   (i_snap_bank),
      .i_snap_addr   (i_snap_addr),
      .o_snap_rdata  (snap_rdata),
      .o_snap_ue     (snap_ue),
      .i_hold        (i_hold),
      .i_fac_rd      (i_fac_rd),
      .i_fac_wr      (i_fac_wr),
      .i_fac_addr    (i_fac_addr),
      .i_fac_wdata   (i_fac_wdata),
      .o_fac_rdata   (fac_rdata),
      .o_fac_ue      (fac_ue),
      .i_rb_req      (i_rb_req),
      .i_rb_addr     (i_rb_addr),
      .i_rb_shadow   (i_rb_shadow),
      .o_rb_valid    (rb_valid),
      .o_rb_data     (rb_data),
      .i_ecc_cfg     (i_ecc_cfg),
      .i_ecc_inj     (i_ecc_inj),
      .o_ecc_ev      (ecc_ev),
      .o_ecc_inj_done(ecc_inj_done),
      .o_clear_done  (clear_done)
  );

  // reset in the first cycle
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // every access addresses the small table; loads, factory writes, snapshots and read-backs are otherwise free,
  // in any order, so that every interleaving with the scrubber is reached
  always_comb begin
    if (first_r) begin
      assume (!i_rst_n);
    end
    assume (!i_wr_valid || i_wr.addr < TBL_ADDR_W'(FV_WORDS));
    assume (!(i_fac_rd || i_fac_wr) || i_fac_addr < TBL_ADDR_W'(FV_WORDS));
    assume (!i_snap_rd || i_snap_addr < TBL_ADDR_W'(FV_WORDS));
    assume (!i_rb_req || i_rb_addr < TBL_ADDR_W'(FV_WORDS));
  end

  // reachability
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_write_back : cover (u_dut.scrub_wb_issue);
      c_cancel_in_flight :
      cover (u_dut.scrub_result && u_dut.ram_ce[u_dut.scrub_copy_r] && u_dut.scrub_hit_r);
      c_cancel_pending : cover (u_dut.scrub_wb_pend_r && u_dut.scrub_copy_written);
    end
  end

endmodule
