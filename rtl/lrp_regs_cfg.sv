module lrp_regs_cfg
  import lrp_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [APB_ADDR_W-1:0] i_addr,
    input  logic [          31:0] i_wdata,
    input  logic                  i_write,
    output logic                  o_hit,
    output logic [          31:0] o_rdata,
    output logic                  o_illegal,
    input  logic                  i_arm,
    input  logic                  i_running,
    input  logic [       CTX_W:0] i_ctx_in_use,
    input  logic                  i_factory_reads,
    output logic                  o_factory_req,
    output logic                  o_factory_cancel,
    output cfg_t                  o_cfg
);

  localparam logic [SHOTS_W-1:0] SHOTS_MIN = SHOTS_W'(8);
  localparam logic [SHOTS_W-1:0] SHOTS_MAX = SHOTS_W'(256);
  localparam logic [SHOTS_W-1:0] NS_FLOOR_MAX = SHOTS_W'(256);
  localparam logic [3:0] TRACK_SHIFT_MAX = 4'd12;
  localparam logic [3:0] T_SHIFT_MAX = 4'd8;
  localparam logic [COARSE_SHOTS_W-1:0] COARSE_SHOTS_MIN = COARSE_SHOTS_W'(ZOOM_MIN_COARSE);
  localparam logic [TBIN_W-1:0] LAST_BIN = TBIN_W'(BINS - 1);
  localparam logic [COINC_NEED_W-1:0] NEED_MAX = COINC_NEED_W'(COINC_NEED_MAX);

  localparam cfg_t CFG_RESET = '{
      shots: SHOTS_W'(32),
      mode: MODE_MULTI_EVENT,
      pileup: PILEUP_NONE,
      dump: 1'b0,
      echoes: 3'd4,
      gate_lo: '0,
      gate_hi: LAST_BIN,
      taps: 64'h0000_0000_0100_0000,
      k: 8'h50,
      pulse_width: PW_W'(2),
      window: 2'd2,
      local_thr: 1'b0,
      ns_floor: SHOTS_W'(1),
      ref_lo: '0,
      ref_hi: '1,
      ref_min: CNT_W'(4),
      track: 1'b0,
      track_shift: 4'd4,
      track_margin: 16'h0100,
      walk_shift: 3'd3,
      t_base: '0,
      t_shift: 4'd8,
      zoom: 1'b0,
      coarse_shots: COARSE_SHOTS_W'(8),
      min_count: CNT_W'(4),
      coinc: COINC_CFG_RESET,
      xyz: 1'b0
  };

  cfg_t cfg_r;
  logic zoom_locked;
  coinc_cfg_t coinc_wdata;

  assign zoom_locked = i_arm || i_running || i_ctx_in_use != '0;
  assign coinc_wdata = coinc_cfg_t'(i_wdata);

  // read data and write checks
  always_comb begin
    o_hit = 1'b1;
    o_rdata = '0;
    o_illegal = 1'b0;
    case (i_addr)
      REG_FRAME_CFG: begin
        o_rdata[8:0] = cfg_r.shots;
        o_rdata[12] = cfg_r.mode;
        o_rdata[13] = cfg_r.pileup;
        o_rdata[14] = cfg_r.dump;
        o_rdata[18:16] = cfg_r.echoes;
        o_illegal = i_wdata[8:0] < SHOTS_MIN || i_wdata[8:0] > SHOTS_MAX
            || i_wdata[18:16] == 3'd0 || i_wdata[18:16] > 3'(MAX_ECHOES)
            || (i_wdata[13] && !i_wdata[12])
            || (cfg_r.zoom && i_wdata[8:0] < {cfg_r.coarse_shots, 1'b0});
      end
      REG_FRAME_GATE: begin
        o_rdata[10:0] = cfg_r.gate_lo;
        o_rdata[26:16] = cfg_r.gate_hi;
        o_illegal = i_wdata[10:0] > i_wdata[26:16];
      end
      REG_DET_TAPS0: begin
        o_rdata = cfg_r.taps[3:0];
      end
      REG_DET_TAPS1: begin
        o_rdata = cfg_r.taps[7:4];
      end
      REG_DET_CFG: begin
        o_rdata[7:0] = cfg_r.k;
        o_rdata[11:8] = cfg_r.pulse_width;
        o_rdata[13:12] = cfg_r.window;
        o_rdata[16] = cfg_r.local_thr;
        o_illegal = i_wdata[11:8] == '0 || i_wdata[13:12] == '0;
      end
      REG_REF_WIN: begin
        o_rdata[9:0] = cfg_r.ref_lo;
        o_rdata[25:16] = cfg_r.ref_hi;
        o_illegal = i_wdata[9:0] > i_wdata[25:16];
      end
      REG_REF_CFG: begin
        o_rdata[9:0] = cfg_r.ref_min;
      end
      REG_PILEUP_CFG: begin
        o_rdata[8:0] = cfg_r.ns_floor;
        o_illegal = i_wdata[8:0] > NS_FLOOR_MAX;
      end
      REG_CAL_CTRL: begin
        o_rdata[0] = i_factory_reads;
        o_rdata[1] = cfg_r.track;
        o_rdata[7:4] = cfg_r.track_shift;
        o_rdata[10:8] = cfg_r.walk_shift;
        o_illegal = i_wdata[7:4] > TRACK_SHIFT_MAX;
      end
      REG_TRACK_CFG: begin
        o_rdata[15:0] = cfg_r.track_margin;
      end
      REG_TEMP_CFG: begin
        o_rdata[11:0] = cfg_r.t_base;
        o_rdata[19:16] = cfg_r.t_shift;
        o_illegal = i_wdata[19:16] > T_SHIFT_MAX;
      end
      REG_ZOOM_CFG: begin
        o_rdata[0] = cfg_r.zoom;
        o_rdata[15:8] = cfg_r.coarse_shots;
        o_rdata[25:16] = cfg_r.min_count;
        o_illegal = i_wdata[15:8] < COARSE_SHOTS_MIN || {i_wdata[15:8], 1'b0} > cfg_r.shots
            || (i_wdata[0] != cfg_r.zoom && zoom_locked);
      end
      REG_COINC_CFG: begin
        o_rdata   = cfg_r.coinc;
        o_illegal = coinc_wdata.need == '0 || coinc_wdata.need > NEED_MAX;
      end
      REG_XYZ_CFG: begin
        o_rdata[0] = cfg_r.xyz;
      end
      default: begin
        o_hit = 1'b0;
      end
    endcase
  end

  // register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
    end else if (i_write) begin
      case (i_addr)
        REG_FRAME_CFG: begin
          cfg_r.shots  <= i_wdata[8:0];
          cfg_r.mode   <= acq_mode_e'(i_wdata[12]);
          cfg_r.pileup <= pileup_e'(i_wdata[13]);
          cfg_r.dump   <= i_wdata[14];
          cfg_r.echoes <= i_wdata[18:16];
        end
        REG_FRAME_GATE: begin
          cfg_r.gate_lo <= i_wdata[10:0];
          cfg_r.gate_hi <= i_wdata[26:16];
        end
        REG_DET_TAPS0: begin
          cfg_r.taps[3:0] <= i_wdata;
        end
        REG_DET_TAPS1: begin
          cfg_r.taps[7:4] <= i_wdata;
        end
        REG_DET_CFG: begin
          cfg_r.k <= i_wdata[7:0];
          cfg_r.pulse_width <= i_wdata[11:8];
          cfg_r.window <= i_wdata[13:12];
          cfg_r.local_thr <= i_wdata[16];
        end
        REG_REF_WIN: begin
          cfg_r.ref_lo <= i_wdata[9:0];
          cfg_r.ref_hi <= i_wdata[25:16];
        end
        REG_REF_CFG: begin
          cfg_r.ref_min <= i_wdata[9:0];
        end
        REG_PILEUP_CFG: begin
          cfg_r.ns_floor <= i_wdata[8:0];
        end
        REG_CAL_CTRL: begin
          cfg_r.track <= i_wdata[1];
          cfg_r.track_shift <= i_wdata[7:4];
          cfg_r.walk_shift <= i_wdata[10:8];
        end
        REG_TRACK_CFG: begin
          cfg_r.track_margin <= i_wdata[15:0];
        end
        REG_TEMP_CFG: begin
          cfg_r.t_base  <= i_wdata[11:0];
          cfg_r.t_shift <= i_wdata[19:16];
        end
        REG_ZOOM_CFG: begin
          cfg_r.zoom <= i_wdata[0];
          cfg_r.coarse_shots <= i_wdata[15:8];
          cfg_r.min_count <= i_wdata[25:16];
        end
        REG_COINC_CFG: begin
          cfg_r.coinc <= coinc_wdata;
        end
        REG_XYZ_CFG: begin
          cfg_r.xyz <= i_wdata[0];
        end
        default: begin
        end
      endcase
    end
  end

  // factory requests, the one bit of CAL_CTRL that is not shadowed
  assign o_factory_req = i_write && i_addr == REG_CAL_CTRL && i_wdata[0] && !i_factory_reads;
  // a write of 0 withdraws a request that no point start has taken yet
  assign o_factory_cancel = i_write && i_addr == REG_CAL_CTRL && !i_wdata[0];

  // A point without zoom sees gates above 1,023 as 1,023, so every unit that latches the
  // configuration gets the values of a short-range point unchanged.
  always_comb begin
    o_cfg = cfg_r;
    o_cfg.gate_lo = (cfg_r.zoom || !cfg_r.gate_lo[TBIN_W-1]) ? cfg_r.gate_lo : LAST_BIN;
    o_cfg.gate_hi = (cfg_r.zoom || !cfg_r.gate_hi[TBIN_W-1]) ? cfg_r.gate_hi : LAST_BIN;
  end

`ifndef SYNTHESIS
  a_config_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      cfg_r.shots >= SHOTS_MIN && cfg_r.shots <= SHOTS_MAX && cfg_r.gate_lo <= cfg_r.gate_hi
      && cfg_r.ref_lo <= cfg_r.ref_hi && cfg_r.echoes != 3'd0 && cfg_r.pulse_width != '0
      && cfg_r.window != '0 && !(cfg_r.pileup == PILEUP_COATES && cfg_r.mode == MODE_MULTI_EVENT)
      && cfg_r.coarse_shots >= COARSE_SHOTS_MIN);

  a_coinc_need_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      cfg_r.coinc.need != '0 && cfg_r.coinc.need <= NEED_MAX);

  // ENABLE moves only with the pool empty, and a zoom point always latches a legal pair
  a_zoom_config_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      cfg_r.zoom |-> {cfg_r.coarse_shots, 1'b0} <= cfg_r.shots);

  // A reset of one or two cycles is still in the previous cycle when the disable condition lets the
  // check run, and it moves ZOOM by itself, so both checks compare only with a cycle out of reset.
  a_zoom_enable_idle :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $past(
      i_rst_n
  ) && cfg_r.zoom != $past(
      cfg_r.zoom
  ) |-> i_ctx_in_use == '0 && !$past(
      i_running
  ) && !$past(
      i_arm
  ));

  a_xyz_by_write :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $past(
      i_rst_n
  ) && cfg_r.xyz != $past(
      cfg_r.xyz
  ) |-> $past(
      i_write && i_addr == REG_XYZ_CFG
  ));

  a_zoom_gates_short :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      !o_cfg.zoom |-> o_cfg.gate_lo < TBIN_W'(BINS) && o_cfg.gate_hi < TBIN_W'(BINS));
`endif

endmodule
