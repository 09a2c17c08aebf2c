module lrp_cal
  import lrp_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  ctx_t          [  CONTEXTS-1:0] i_ctx,
    input  logic                           i_point_start,
    input  logic          [     CTX_W-1:0] i_point_ctx,
    input  logic                           i_running,
    input  logic                           i_ref_valid,
    input  ref_res_t                       i_ref,
    input  logic                           i_ref_ecc,
    input  logic                           i_meas_valid,
    input  echo_meas_t                     i_meas,
    output logic                           o_rec_valid,
    output cand_rec_t                      o_rec,
    input  logic                           i_tbl_load_start,
    input  logic                           i_tbl_wr_valid,
    input  tbl_wr_t                        i_tbl_wr,
    input  logic                           i_tbl_load_done,
    output logic                           o_tbl_hold,
    input  logic                           i_tbl_rd_req,
    input  logic          [TBL_ADDR_W-1:0] i_tbl_rd_addr,
    input  logic                           i_tbl_rd_shadow,
    output logic                           o_tbl_rd_valid,
    output logic          [          31:0] o_tbl_rd_data,
    input  logic                           i_factory_start,
    input  logic          [          15:0] i_target_t,
    output logic                           o_shadow_ready,
    output logic                           o_factory_busy,
    output logic                           o_cal_done,
    output logic                           o_cal_err,
    output logic          [  CHANNELS-1:0] o_cal_fail,
    output logic                           o_drift,
    input  ecc_cfg_t                       i_ecc_cfg,
    input  ecc_inj_t                       i_ecc_inj,
    output ecc_ev_t                        o_tbl_ecc_ev,
    output ecc_inj_done_t                  o_tbl_inj_done,
    output ecc_ev_t                        o_coef_ecc_ev,
    output ecc_inj_done_t                  o_coef_inj_done,
    output logic                           o_tbl_clear_done
);

  // reference times are those of a point without zoom, below 2^20
  localparam int TREF_W = TIME_W + 1;
  localparam int COEF_W = OFFS_I_W + GDEV_I_W;

  // factory access to the active copy
  logic                         hold;
  logic                         fac_rd;
  logic                         fac_wr;
  logic        [TBL_ADDR_W-1:0] fac_addr;
  logic        [          31:0] fac_wdata;
  logic        [          31:0] fac_rdata;
  logic                         fac_ue;
  logic signed [          31:0] uncal;

  // table copies
  logic                         snap_idle;
  logic                         start_bank;
  logic        [           1:0] bank_new;
  logic                         snap_rd;
  logic                         snap_rd_bank;
  logic        [TBL_ADDR_W-1:0] snap_rd_addr;
  logic        [          31:0] snap_rdata;
  logic                         snap_ue;
  logic                         clear_done;

  lrp_cal_table u_table (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load_start  (i_tbl_load_start),
      .i_wr_valid    (i_tbl_wr_valid),
      .i_wr          (i_tbl_wr),
      .i_load_done   (i_tbl_load_done),
      .i_point_start (i_point_start),
      .i_running     (i_running),
      .i_snap_idle   (snap_idle),
      .o_shadow_ready(o_shadow_ready),
      .o_start_bank  (start_bank),
      .o_bank_new    (bank_new),
      .i_snap_rd     (snap_rd),
      .i_snap_bank   (snap_rd_bank),
      .i_snap_addr   (snap_rd_addr),
      .o_snap_rdata  (snap_rdata),
      .o_snap_ue     (snap_ue),
      .i_hold        (hold),
      .i_fac_rd      (fac_rd),
      .i_fac_wr      (fac_wr),
      .i_fac_addr    (fac_addr),
      .i_fac_wdata   (fac_wdata),
      .o_fac_rdata   (fac_rdata),
      .o_fac_ue      (fac_ue),
      .i_rb_req      (i_tbl_rd_req),
      .i_rb_addr     (i_tbl_rd_addr),
      .i_rb_shadow   (i_tbl_rd_shadow),
      .o_rb_valid    (o_tbl_rd_valid),
      .o_rb_data     (o_tbl_rd_data),
      .i_ecc_cfg     (i_ecc_cfg),
      .i_ecc_inj     (i_ecc_inj),
      .o_ecc_ev      (o_tbl_ecc_ev),
      .o_ecc_inj_done(o_tbl_inj_done),
      .o_clear_done  (clear_done)
  );

  assign o_tbl_clear_done = clear_done;

  // coefficient snapshot
  logic                                 coef_we;
  logic [   CTX_W-1:0]                  coef_ctx;
  logic [    CH_W-1:0]                  coef_addr;
  logic [  COEF_W-1:0]                  coef_data;
  logic                                 walk_we;
  logic [   CTX_W-1:0]                  walk_ctx;
  logic [         3:0]                  walk_addr;
  logic [        31:0]                  walk_data;
  logic [CONTEXTS-1:0]                  snap_ready;
  logic [CONTEXTS-1:0]                  clamped;
  logic [CONTEXTS-1:0]                  new_epoch;
  logic [CONTEXTS-1:0][   OFFS_I_W-1:0] nom64;
  logic [CONTEXTS-1:0][   OFFS_I_W-1:0] nom65;
  logic [CONTEXTS-1:0][RX_CHANNELS-1:0] snap_ecc_chan;
  logic [CONTEXTS-1:0]                  snap_ecc_all;

  lrp_cal_snap u_snap (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx        (i_ctx),
      .i_point_start(i_point_start),
      .i_point_ctx  (i_point_ctx),
      .i_start_bank (start_bank),
      .i_bank_new   (bank_new),
      .i_hold       (hold),
      .i_clear_done (clear_done),
      .o_idle       (snap_idle),
      .i_load_start (i_tbl_load_start),
      .o_load_hold  (o_tbl_hold),
      .o_rd         (snap_rd),
      .o_rd_bank    (snap_rd_bank),
      .o_rd_addr    (snap_rd_addr),
      .i_rdata      (snap_rdata),
      .i_rdata_ue   (snap_ue),
      .o_coef_we    (coef_we),
      .o_coef_ctx   (coef_ctx),
      .o_coef_addr  (coef_addr),
      .o_coef_data  (coef_data),
      .o_walk_we    (walk_we),
      .o_walk_ctx   (walk_ctx),
      .o_walk_addr  (walk_addr),
      .o_walk_data  (walk_data),
      .o_ready      (snap_ready),
      .o_clamped    (clamped),
      .o_new_epoch  (new_epoch),
      .o_ecc_chan   (snap_ecc_chan),
      .o_ecc_all    (snap_ecc_all),
      .o_nom64      (nom64),
      .o_nom65      (nom65)
  );

  // coefficient sets
  logic                           rd;
  logic [              CTX_W-1:0] rd_ctx;
  logic [$clog2(RX_CHANNELS)-1:0] rd_chan;
  logic [                    3:0] rd_even;
  logic [                    3:0] rd_odd;
  logic [             COEF_W-1:0] coef;
  logic [             WALK_W-1:0] walk_even;
  logic [             WALK_W-1:0] walk_odd;
  logic                           coef_ue;

  lrp_cal_coef u_coef (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_coef_we     (coef_we),
      .i_coef_ctx    (coef_ctx),
      .i_coef_addr   (coef_addr),
      .i_coef_data   (coef_data),
      .i_walk_we     (walk_we),
      .i_walk_ctx    (walk_ctx),
      .i_walk_addr   (walk_addr),
      .i_walk_data   (walk_data),
      .i_rd          (rd),
      .i_rd_ctx      (rd_ctx),
      .i_rd_chan     (rd_chan),
      .i_rd_even     (rd_even),
      .i_rd_odd      (rd_odd),
      .o_coef        (coef),
      .o_walk_even   (walk_even),
      .o_walk_odd    (walk_odd),
      .o_coef_ue     (coef_ue),
      .i_ecc_inj     (i_ecc_inj),
      .o_ecc_ev      (o_coef_ecc_ev),
      .o_ecc_inj_done(o_coef_inj_done)
  );

  // reference time and drift filter
  logic [CONTEXTS-1:0]             ref_ready;
  logic [CONTEXTS-1:0][TREF_W-1:0] t_use;
  logic [CONTEXTS-1:0]             lost;
  logic [CONTEXTS-1:0]             ecc_point;
  logic                            ref_ecc_point;
  logic [CONTEXTS-1:0]             fault;
  logic [CONTEXTS-1:0]             drift;
  logic [CONTEXTS-1:0][       7:0] missing;
  logic [CONTEXTS-1:0][       7:0] double_pulse;

  // an all-channel ECC point: a marked reference channel, or an uncorrectable reference row or walk word
  assign ref_ecc_point = i_ref_ecc || snap_ecc_all[i_ref.ctx];

  lrp_cal_track u_track (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx        (i_ctx),
      .i_ref_valid  (i_ref_valid),
      .i_ref        (i_ref),
      .i_ecc_point  (ref_ecc_point),
      .i_nom64      (nom64),
      .i_nom65      (nom65),
      .i_new_epoch  (new_epoch),
      .i_point_start(i_point_start),
      .i_point_ctx  (i_point_ctx),
      .o_ready      (ref_ready),
      .o_t_use      (t_use),
      .o_lost       (lost),
      .o_ecc_point  (ecc_point),
      .o_fault      (fault),
      .o_drift_flag (drift),
      .o_missing    (missing),
      .o_double     (double_pulse),
      .o_drift      (o_drift)
  );

  // range of every echo
  lrp_cal_range u_range (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx       (i_ctx),
      .i_meas_valid(i_meas_valid),
      .i_meas      (i_meas),
      .i_ref_ready (ref_ready),
      .i_t_use     (t_use),
      .i_lost      (lost),
      .i_fault     (fault),
      .i_drift     (drift),
      .i_missing   (missing),
      .i_double    (double_pulse),
      .i_snap_ready(snap_ready),
      .i_clamped   (clamped),
      .i_ecc_chan  (snap_ecc_chan),
      .i_ecc_all   (snap_ecc_all),
      .o_rd        (rd),
      .o_rd_ctx    (rd_ctx),
      .o_rd_chan   (rd_chan),
      .o_rd_even   (rd_even),
      .o_rd_odd    (rd_odd),
      .i_coef      (coef),
      .i_walk_even (walk_even),
      .i_walk_odd  (walk_odd),
      .i_coef_ue   (coef_ue),
      .o_rec_valid (o_rec_valid),
      .o_rec       (o_rec),
      .o_uncal     (uncal)
  );

  // factory runs, taken from the contexts' factory bits
  lrp_cal_factory u_factory (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx          (i_ctx),
      .i_point_start  (i_point_start),
      .i_point_ctx    (i_point_ctx),
      .i_factory_start(i_factory_start),
      .i_target_t     (i_target_t),
      .i_ref_valid    (i_ref_valid),
      .i_ref          (i_ref),
      .i_lost         (lost),
      .i_ecc_point    (ref_ecc_point),
      .i_ecc_ctx      (ecc_point),
      .i_rec_valid    (o_rec_valid),
      .i_rec          (o_rec),
      .i_uncal        (uncal),
      .i_snap_idle    (snap_idle),
      .o_hold         (hold),
      .o_tbl_rd       (fac_rd),
      .o_tbl_wr       (fac_wr),
      .o_tbl_addr     (fac_addr),
      .o_tbl_wdata    (fac_wdata),
      .i_tbl_rdata    (fac_rdata),
      .i_tbl_ue       (fac_ue),
      .o_busy         (o_factory_busy),
      .o_done         (o_cal_done),
      .o_err          (o_cal_err),
      .o_fail         (o_cal_fail)
  );

`ifndef SYNTHESIS
  a_load_after_snapshots :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_tbl_wr_valid |-> !o_tbl_hold);
`endif

endmodule
