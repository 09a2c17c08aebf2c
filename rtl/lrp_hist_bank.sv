module lrp_hist_bank
  import lrp_pkg::*;
#(
    parameter int SLOTS_P = 8,
    parameter int BINS_P = 1024,
    parameter int FIFO_DEPTH = 32,
    parameter int INIT_ADDR_W = 11,
    parameter bit PICK_P = 1'b1
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [   EV_LANES-1:0] i_push_valid,
    input  upd_t [   EV_LANES-1:0] i_push,
    output logic [    LEVEL_W-1:0] o_level,
    input  logic                   i_init,
    input  logic [INIT_ADDR_W-1:0] i_init_addr,
    input  bin_t                   i_init_data,
    input  logic                   i_sweep_read,
    input  logic                   i_sweep_buf,
    input  logic [     SLOT_W-1:0] i_sweep_slot,
    input  logic [      BIN_W-1:0] i_sweep_bin,
    output bin_t                   o_sweep_data,
    // a bank without pick sweep (PICK_P = 0) ignores the pick inputs, which may be left open
    input  logic                   i_pick_read = 1'b0,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   i_pick_buf = 1'b0,
    input  logic [     SLOT_W-1:0] i_pick_slot = '0,
    input  logic [      BIN_W-1:0] i_pick_bin = '0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   i_pick_done = 1'b0,
    output bin_t                   o_pick_data,
    output logic                   o_fence_retire,
    output logic                   o_fence_coarse,
    output logic                   o_fence_buf,
    output logic [     HITS_W-1:0] o_sat,
    output logic                   o_idle
);

  localparam int SUB_DEPTH = SLOTS_P * BINS_P / SUBARRAYS;
  localparam int ADDR_W = $clog2(SUB_DEPTH);
  localparam int BIN_BITS = $clog2(BINS_P);
  localparam int INDEX_W = SLOT_W + BIN_W;
  localparam int PSUM_W = RES_W + 2;
  localparam int FIFO_LEVEL_W = $clog2(FIFO_DEPTH) + 1;
  localparam int FWD_DIST = 4;
  localparam int ROOM_W = 3;
  localparam int ROOM_CASES = 1 << ROOM_W;

  if (BINS_P < 2 * SUBARRAYS || BINS_P > BINS || (BINS_P & (BINS_P - 1)) != 0 || SLOTS_P < 1 ||
      SLOTS_P > SLOTS || (SLOTS_P & (SLOTS_P - 1)) != 0 || FIFO_LEVEL_W > LEVEL_W ||
      (1 << INIT_ADDR_W) < SUB_DEPTH) begin : g_bad_param
    $error("lrp_hist_bank: unsupported geometry");
  end

  typedef logic [1:0] sub_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // bin position inside a buffer: sub-array and word
  function automatic addr_t word_of(input logic [SLOT_W-1:0] slot, input logic [BIN_W-1:0] bin);
    logic [INDEX_W-1:0] index;
    index = (INDEX_W'(slot) << BIN_BITS) | INDEX_W'(bin[BIN_BITS-1:0]);
    return ADDR_W'(index >> 2);
  endfunction

  // entry fifo
  logic fifo_pop;
  logic fifo_empty;
  upd_t fifo_head;
  logic [FIFO_LEVEL_W-1:0] fifo_level;

  lrp_hist_fifo #(
      .WIDTH ($bits(upd_t)),
      .DEPTH (FIFO_DEPTH),
      .PUSHES(EV_LANES)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push_valid),
      .i_data (i_push),
      .i_pop  (fifo_pop),
      .o_data (fifo_head),
      .o_empty(fifo_empty),
      .o_level(fifo_level)
  );

  if (FIFO_LEVEL_W == LEVEL_W) begin : g_level
    assign o_level = fifo_level;
  end else begin : g_level_wide
    assign o_level = LEVEL_W'(fifo_level);
  end

  // issue register
  logic  head_valid_r;
  upd_t  head_r;
  sub_t  head_sub;
  addr_t head_addr;

  assign head_sub  = head_r.bin[1:0];
  assign head_addr = word_of(head_r.slot, head_r.bin);

  // matches of the head with the updates in flight, found when it enters the issue register:
  // bit d-1 marks the update issued d cycles earlier
  logic [FWD_DIST-1:0] head_match_r;
  logic head_read_r;
  logic head_wait_r;

  // stage 1: prefix sums
  logic s1_valid_r;
  logic s1_fence_r;
  logic s1_coarse_r;
  logic s1_buf_r;
  sub_t s1_sub_r;
  addr_t s1_addr_r;
  logic [HITS_W-1:0] s1_hits_r;
  logic [EV_LANES-1:0][RES_W-1:0] s1_res_r;
  logic [FWD_DIST-1:0] s1_fwd_r;

  // stage 2: old value base and saturation candidates
  logic s2_valid_r;
  logic s2_fence_r;
  logic s2_coarse_r;
  logic s2_buf_r;
  sub_t s2_sub_r;
  addr_t s2_addr_r;
  logic [HITS_W-1:0] s2_hits_r;
  logic [EV_LANES:0][PSUM_W-1:0] s2_psum_r;
  logic [FWD_DIST-1:0] s2_fwd_r;

  // stage 3: saturating add
  logic s3_valid_r;
  logic s3_fence_r;
  logic s3_coarse_r;
  logic s3_buf_r;
  sub_t s3_sub_r;
  addr_t s3_addr_r;
  bin_t s3_base_r;
  logic s3_base_full_r;
  logic [HITS_W-1:0] s3_hits_r;
  logic [PSUM_W-1:0] s3_psum_all_r;
  logic [ROOM_CASES-1:0][HITS_W-1:0] s3_fit_r;
  logic [ROOM_CASES-1:0][PSUM_W-1:0] s3_fit_psum_r;
  logic [ROOM_CASES-1:0][HITS_W-1:0] s3_sat_r;

  // stage 4: write back
  logic s4_write_r;
  logic s4_fence_r;
  logic s4_coarse_r;
  logic s4_buf_r;
  sub_t s4_sub_r;
  addr_t s4_addr_r;
  bin_t s4_data_r;
  bin_t s4_loop_r;
  logic s4_loop_full_r;
  logic [HITS_W-1:0] s4_sat_r;

  // values written one and two cycles ago, for forwarding
  bin_t s5_data_r;
  bin_t s6_data_r;

  // issue
  logic issue;
  logic head_read;
  logic hold_r;
  logic coarse_pop;

  assign issue = head_valid_r && !head_wait_r;
  assign head_read = head_valid_r && head_read_r && !head_wait_r;
  assign fifo_pop = !fifo_empty && (!head_valid_r || issue) && !hold_r;
  assign coarse_pop = fifo_pop && fifo_head.fence && fifo_head.coarse;

  // nothing leaves the fifo behind a coarse fence until the pick has ended
  if (PICK_P) begin : g_hold
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_r <= 1'b0;
      end else if (coarse_pop) begin
        hold_r <= 1'b1;
      end else if (i_pick_done) begin
        hold_r <= 1'b0;
      end
    end
  end else begin : g_no_hold
    assign hold_r = 1'b0;
  end

  // matches for the entry that holds the issue register next cycle
  logic next_fence;
  logic next_buf;
  logic [SLOT_W-1:0] next_slot;
  logic [BIN_W-1:0] next_bin;
  sub_t next_sub;
  addr_t next_addr;
  logic [FWD_DIST-1:0] next_match;
  logic next_conflict;
  logic next_read;

  assign next_fence = fifo_pop ? fifo_head.fence : head_r.fence;
  assign next_buf = fifo_pop ? fifo_head.buf_sel : head_r.buf_sel;
  assign next_slot = fifo_pop ? fifo_head.slot : head_r.slot;
  assign next_bin = fifo_pop ? fifo_head.bin : head_r.bin;
  assign next_sub = next_bin[1:0];
  assign next_addr = word_of(next_slot, next_bin);

  assign next_match[0] = issue && !head_r.fence && head_r.buf_sel == next_buf &&
      head_sub == next_sub && head_addr == next_addr;
  assign next_match[1] = s1_valid_r && !s1_fence_r && s1_buf_r == next_buf &&
      s1_sub_r == next_sub && s1_addr_r == next_addr;
  assign next_match[2] = s2_valid_r && !s2_fence_r && s2_buf_r == next_buf &&
      s2_sub_r == next_sub && s2_addr_r == next_addr;
  assign next_match[3] = s3_valid_r && !s3_fence_r && s3_buf_r == next_buf &&
      s3_sub_r == next_sub && s3_addr_r == next_addr;

  // the update now in stage 3 writes next cycle
  assign next_conflict = s3_valid_r && !s3_fence_r && s3_buf_r == next_buf && s3_sub_r == next_sub;
  assign next_read = !next_fence && next_match == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (fifo_pop) begin
      head_valid_r <= 1'b1;
    end else if (issue) begin
      head_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) begin
      head_r <= fifo_head;
    end
    head_match_r <= next_match;
    head_read_r  <= next_read;
    head_wait_r  <= next_read && next_conflict;
  end

  // newest match wins
  logic [FWD_DIST-1:0] fwd_sel;

  always_comb begin
    fwd_sel = '0;
    for (int distance = FWD_DIST - 1; distance >= 0; distance--) begin
      if (head_valid_r && head_match_r[distance]) begin
        fwd_sel = FWD_DIST'(1) << distance;
      end
    end
  end

  // stage 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_fence_r  <= head_r.fence;
    s1_coarse_r <= head_r.coarse;
    s1_buf_r    <= head_r.buf_sel;
    s1_sub_r    <= head_sub;
    s1_addr_r   <= head_addr;
    s1_hits_r   <= head_r.hits;
    s1_res_r    <= head_r.res;
    s1_fwd_r    <= fwd_sel;
  end

  // prefix sums in two adder levels
  logic [EV_LANES:0][PSUM_W-1:0] psum;
  logic [PSUM_W-1:0] pair_low;
  logic [PSUM_W-1:0] pair_high;

  assign pair_low  = PSUM_W'(s1_res_r[0]) + PSUM_W'(s1_res_r[1]);
  assign pair_high = PSUM_W'(s1_res_r[2]) + PSUM_W'(s1_res_r[3]);
  assign psum[0]   = '0;
  assign psum[1]   = PSUM_W'(s1_res_r[0]);
  assign psum[2]   = pair_low;
  assign psum[3]   = pair_low + PSUM_W'(s1_res_r[2]);
  assign psum[4]   = pair_low + pair_high;

  // stage 2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_fence_r  <= s1_fence_r;
    s2_coarse_r <= s1_coarse_r;
    s2_buf_r    <= s1_buf_r;
    s2_sub_r    <= s1_sub_r;
    s2_addr_r   <= s1_addr_r;
    s2_hits_r   <= s1_hits_r;
    s2_psum_r   <= psum;
    s2_fwd_r    <= s1_fwd_r;
  end

  // sub-arrays, [buffer][sub-array]
  bin_t [BUFFERS-1:0][SUBARRAYS-1:0] ram_rdata;

  // old value, zero when the previous update hits the same bin
  bin_t base;

  always_comb begin
    case (s2_fwd_r)
      4'b0001: base = '0;
      4'b0010: base = s4_data_r;
      4'b0100: base = s5_data_r;
      4'b1000: base = s6_data_r;
      default: base = ram_rdata[s2_buf_r][s2_sub_r];
    endcase
  end

  // saturation candidates for a room of 0..7, and the full entry for more room
  logic [ROOM_CASES-1:0][HITS_W-1:0] fit_case;
  logic [ROOM_CASES-1:0][PSUM_W-1:0] fit_psum_case;
  logic [ROOM_CASES-1:0][HITS_W-1:0] sat_case;
  logic [PSUM_W-1:0] psum_all;

  assign psum_all = s2_hits_r > HITS_W'(EV_LANES) ? s2_psum_r[EV_LANES] : s2_psum_r[s2_hits_r];

  always_comb begin
    for (int room = 0; room < ROOM_CASES; room++) begin
      if (HITS_W'(room) < s2_hits_r) begin
        fit_case[room] = HITS_W'(room);
        fit_psum_case[room] = s2_psum_r[room>EV_LANES?EV_LANES : room];
        sat_case[room] = s2_hits_r - HITS_W'(room);
      end else begin
        fit_case[room] = s2_hits_r;
        fit_psum_case[room] = psum_all;
        sat_case[room] = '0;
      end
    end
  end

  // stage 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_fence_r     <= s2_fence_r;
    s3_coarse_r    <= s2_coarse_r;
    s3_buf_r       <= s2_buf_r;
    s3_sub_r       <= s2_sub_r;
    s3_addr_r      <= s2_addr_r;
    s3_base_r      <= base;
    s3_base_full_r <= &base.cnt[CNT_W-1:ROOM_W];
    s3_hits_r      <= s2_hits_r;
    s3_psum_all_r  <= psum_all;
    s3_fit_r       <= fit_case;
    s3_fit_psum_r  <= fit_psum_case;
    s3_sat_r       <= sat_case;
  end

  // saturating add: a room below 8 selects a candidate, more room takes the whole entry
  logic [CNT_W-1:0] old_cnt;
  logic [RSUM_W-1:0] old_rsum;
  logic near_full;
  logic [ROOM_W-1:0] room_left;
  logic [HITS_W-1:0] fit;
  logic [PSUM_W-1:0] fit_psum;
  logic [HITS_W-1:0] saturated;
  bin_t updated;

  // The loop copy of the previous result is zero unless this update forwards it, and the base is
  // zero if it does, so that the old value is an OR without a select on the loop through stage 4.
  assign old_cnt = s3_base_r.cnt | s4_loop_r.cnt;
  assign old_rsum = s3_base_r.rsum | s4_loop_r.rsum;
  assign near_full = s3_base_full_r || s4_loop_full_r;
  assign room_left = ~old_cnt[ROOM_W-1:0];
  assign fit = near_full ? s3_fit_r[room_left] : s3_hits_r;
  assign fit_psum = near_full ? s3_fit_psum_r[room_left] : s3_psum_all_r;
  assign saturated = near_full ? s3_sat_r[room_left] : '0;
  assign updated.cnt = old_cnt + CNT_W'(fit);
  assign updated.rsum = old_rsum + RSUM_W'(fit_psum);

  // stage 4
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_write_r <= 1'b0;
      s4_fence_r <= 1'b0;
      s4_sat_r   <= '0;
    end else begin
      s4_write_r <= s3_valid_r && !s3_fence_r;
      s4_fence_r <= s3_valid_r && s3_fence_r;
      s4_sat_r   <= s3_valid_r && !s3_fence_r ? saturated : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_coarse_r <= s3_coarse_r;
    s4_buf_r <= s3_buf_r;
    s4_sub_r <= s3_sub_r;
    s4_addr_r <= s3_addr_r;
    s4_data_r <= updated;
    s4_loop_r <= s2_fwd_r[0] ? updated : '0;
    s4_loop_full_r <= s2_fwd_r[0] && &updated.cnt[CNT_W-1:ROOM_W];
    s5_data_r <= s4_data_r;
    s6_data_r <= s5_data_r;
  end

  assign o_fence_retire = s4_fence_r;
  assign o_fence_coarse = s4_fence_r && s4_coarse_r;
  assign o_fence_buf = s4_buf_r;
  assign o_sat = s4_sat_r;

  // sweep read, clear two cycles later, data one cycle after that
  sub_t  sweep_sub;
  addr_t sweep_addr;
  logic  sweep_d1_valid_r;
  logic  sweep_d1_buf_r;
  sub_t  sweep_d1_sub_r;
  addr_t sweep_d1_addr_r;
  logic  sweep_d2_valid_r;
  logic  sweep_d2_buf_r;
  sub_t  sweep_d2_sub_r;
  addr_t sweep_d2_addr_r;
  bin_t  sweep_data_r;

  assign sweep_sub  = i_sweep_bin[1:0];
  assign sweep_addr = word_of(i_sweep_slot, i_sweep_bin);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_d1_valid_r <= 1'b0;
      sweep_d2_valid_r <= 1'b0;
      sweep_data_r     <= '0;
    end else begin
      sweep_d1_valid_r <= i_sweep_read;
      sweep_d2_valid_r <= sweep_d1_valid_r;
      sweep_data_r     <= sweep_d2_valid_r ? ram_rdata[sweep_d2_buf_r][sweep_d2_sub_r] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    sweep_d1_buf_r  <= i_sweep_buf;
    sweep_d1_sub_r  <= sweep_sub;
    sweep_d1_addr_r <= sweep_addr;
    sweep_d2_buf_r  <= sweep_d1_buf_r;
    sweep_d2_sub_r  <= sweep_d1_sub_r;
    sweep_d2_addr_r <= sweep_d1_addr_r;
  end

  assign o_sweep_data = sweep_data_r;

  // pick sweep, with the timing of the sweep
  logic [BUFFERS-1:0][SUBARRAYS-1:0] pick_read;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] pick_clear;
  addr_t pick_addr;
  addr_t pick_clear_addr;

  if (PICK_P) begin : g_pick
    sub_t  pick_sub;
    logic  pick_d1_valid_r;
    logic  pick_d1_buf_r;
    sub_t  pick_d1_sub_r;
    addr_t pick_d1_addr_r;
    logic  pick_d2_valid_r;
    logic  pick_d2_buf_r;
    sub_t  pick_d2_sub_r;
    addr_t pick_d2_addr_r;
    bin_t  pick_data_r;

    assign pick_sub  = i_pick_bin[1:0];
    assign pick_addr = word_of(i_pick_slot, i_pick_bin);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pick_d1_valid_r <= 1'b0;
        pick_d2_valid_r <= 1'b0;
        pick_data_r     <= '0;
      end else begin
        pick_d1_valid_r <= i_pick_read;
        pick_d2_valid_r <= pick_d1_valid_r;
        pick_data_r     <= pick_d2_valid_r ? ram_rdata[pick_d2_buf_r][pick_d2_sub_r] : '0;
      end
    end

    always_ff @(posedge i_clk) begin
      pick_d1_buf_r  <= i_pick_buf;
      pick_d1_sub_r  <= pick_sub;
      pick_d1_addr_r <= pick_addr;
      pick_d2_buf_r  <= pick_d1_buf_r;
      pick_d2_sub_r  <= pick_d1_sub_r;
      pick_d2_addr_r <= pick_d1_addr_r;
    end

    always_comb begin
      for (int b = 0; b < BUFFERS; b++) begin
        for (int sub = 0; sub < SUBARRAYS; sub++) begin
          pick_read[b][sub] = i_pick_read && i_pick_buf == 1'(b) && pick_sub == 2'(sub);
          pick_clear[b][sub] = pick_d2_valid_r && pick_d2_buf_r == 1'(b) &&
              pick_d2_sub_r == 2'(sub);
        end
      end
    end

    assign pick_clear_addr = pick_d2_addr_r;
    assign o_pick_data = pick_data_r;
  end else begin : g_no_pick
    assign pick_read = '0;
    assign pick_clear = '0;
    assign pick_addr = '0;
    assign pick_clear_addr = '0;
    assign o_pick_data = '0;
  end

  // initial clear
  logic init_write;

  if (SUB_DEPTH == 1 << INIT_ADDR_W) begin : g_init_full
    assign init_write = i_init;
  end else begin : g_init_part
    assign init_write = i_init && i_init_addr < INIT_ADDR_W'(SUB_DEPTH);
  end

  // ram ports
  logic [BUFFERS-1:0][SUBARRAYS-1:0] upd_read;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] upd_write;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] sweep_read;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] sweep_clear;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buf
    for (genvar s = 0; s < SUBARRAYS; s++) begin : g_sub
      logic  ram_en;
      logic  ram_we;
      addr_t ram_addr;
      bin_t  ram_wdata;

      assign upd_read[b][s] = head_read && head_r.buf_sel == 1'(b) && head_sub == 2'(s);
      assign upd_write[b][s] = s4_write_r && s4_buf_r == 1'(b) && s4_sub_r == 2'(s);
      assign sweep_read[b][s] = i_sweep_read && i_sweep_buf == 1'(b) && sweep_sub == 2'(s);
      assign sweep_clear[b][s] = sweep_d2_valid_r && sweep_d2_buf_r == 1'(b) &&
          sweep_d2_sub_r == 2'(s);

      assign ram_en = i_rst_n && (upd_read[b][s] || upd_write[b][s] || sweep_read[b][s] ||
          sweep_clear[b][s] || init_write || pick_read[b][s] || pick_clear[b][s]);
      assign ram_we = upd_write[b][s] || sweep_clear[b][s] || init_write || pick_clear[b][s];

      always_comb begin
        ram_addr = '0;
        if (upd_read[b][s]) begin
          ram_addr = ram_addr | head_addr;
        end
        if (upd_write[b][s]) begin
          ram_addr = ram_addr | s4_addr_r;
        end
        if (sweep_read[b][s]) begin
          ram_addr = ram_addr | sweep_addr;
        end
        if (sweep_clear[b][s]) begin
          ram_addr = ram_addr | sweep_d2_addr_r;
        end
        if (init_write) begin
          ram_addr = ram_addr | i_init_addr[ADDR_W-1:0];
        end
        if (pick_read[b][s]) begin
          ram_addr = ram_addr | pick_addr;
        end
        if (pick_clear[b][s]) begin
          ram_addr = ram_addr | pick_clear_addr;
        end
      end

      always_comb begin
        ram_wdata = '0;
        if (upd_write[b][s]) begin
          ram_wdata = s4_data_r;
        end else if (init_write) begin
          ram_wdata = i_init_data;
        end
      end

      lrp_ram_sp #(
          .DEPTH(SUB_DEPTH),
          .WIDTH(HIST_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_en   (ram_en),
          .i_we   (ram_we),
          .i_addr (ram_addr),
          .i_wdata(ram_wdata),
          .o_rdata(ram_rdata[b][s])
      );

`ifdef FORMAL
      f_one_access :
      assert property (@(posedge i_clk) !i_rst_n || 3'(upd_read[b][s]) + 3'(upd_write[b][s]) +
          3'(sweep_read[b][s]) + 3'(sweep_clear[b][s]) + 3'(init_write) + 3'(pick_read[b][s]) +
          3'(pick_clear[b][s]) <= 3'd1);

      f_no_read_of_written :
      assert property (@(posedge i_clk) !i_rst_n ||
          !((upd_read[b][s] || sweep_read[b][s] || pick_read[b][s]) &&
          (upd_write[b][s] || sweep_clear[b][s] || pick_clear[b][s])));
`endif

`ifndef SYNTHESIS
      a_one_access :
      assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(
          {
            upd_read[b][s],
            upd_write[b][s],
            sweep_read[b][s],
            sweep_clear[b][s],
            init_write,
            pick_read[b][s],
            pick_clear[b][s]
          }
      ));

      a_no_read_of_written :
      assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
          !((upd_read[b][s] || sweep_read[b][s] || pick_read[b][s]) &&
          (upd_write[b][s] || sweep_clear[b][s] || pick_clear[b][s])));
`endif
    end
  end

  assign o_idle = fifo_empty && !head_valid_r && !s1_valid_r && !s2_valid_r && !s3_valid_r &&
      !s4_write_r && !s4_fence_r;

`ifndef SYNTHESIS
  logic [EV_LANES-1:0] push_hits_bad;
  logic [EV_LANES-1:0] push_bin_bad;

  for (genvar lane = 0; lane < EV_LANES; lane++) begin : g_push_check
    assign push_hits_bad[lane] = i_push_valid[lane] && !i_push[lane].fence &&
        (i_push[lane].hits == '0 || i_push[lane].hits > HITS_W'(EV_LANES));
    assign push_bin_bad[lane] = i_push_valid[lane] && !i_push[lane].fence &&
        ((BIN_W + 1)'(i_push[lane].bin) >= (BIN_W + 1)'(BINS_P) ||
         (SLOTS_P > 1 && (SLOT_W + 1)'(i_push[lane].slot) >= (SLOT_W + 1)'(SLOTS_P)));
  end

  a_push_hits_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) push_hits_bad == '0);

  a_push_bin_in_range :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) push_bin_bad == '0);

  a_one_write_per_cycle :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(upd_write));

  a_one_update_read_per_cycle :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(upd_read));

  a_no_wait_for_fence :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) head_valid_r && head_r.fence |-> issue);

  a_fence_no_write :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(s4_write_r && s4_fence_r));

  // precomputed matches against a direct comparison with the stages
  logic [FWD_DIST-1:0] direct_match;
  logic direct_conflict;

  assign direct_match[0] = s1_valid_r && !s1_fence_r && s1_buf_r == head_r.buf_sel &&
      s1_sub_r == head_sub && s1_addr_r == head_addr;
  assign direct_match[1] = s2_valid_r && !s2_fence_r && s2_buf_r == head_r.buf_sel &&
      s2_sub_r == head_sub && s2_addr_r == head_addr;
  assign direct_match[2] = s3_valid_r && !s3_fence_r && s3_buf_r == head_r.buf_sel &&
      s3_sub_r == head_sub && s3_addr_r == head_addr;
  assign direct_match[3] = s4_write_r && s4_buf_r == head_r.buf_sel && s4_sub_r == head_sub &&
      s4_addr_r == head_addr;
  assign direct_conflict = s4_write_r && s4_buf_r == head_r.buf_sel && s4_sub_r == head_sub;

  a_match_precomputed :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      head_valid_r |-> head_match_r == direct_match);

  a_read_precomputed :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      head_valid_r |-> head_read_r == (!head_r.fence && direct_match == '0));

  a_wait_precomputed :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      head_valid_r |-> head_wait_r == (head_read_r && direct_conflict));

  a_one_old_source :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      s3_valid_r && !s3_fence_r |-> s3_base_r == '0 || s4_loop_r == '0);

  a_full_flags :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      s3_valid_r && !s3_fence_r |-> s3_base_full_r == &s3_base_r.cnt[CNT_W-1:ROOM_W] &&
      s4_loop_full_r == &s4_loop_r.cnt[CNT_W-1:ROOM_W]);

  a_pop_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown({fifo_pop, issue}));

  // pick sweep
  logic [BUFFERS-1:0] pick_access;
  logic [BUFFERS-1:0] update_access;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_access
    assign pick_access[b]   = |(pick_read[b] | pick_clear[b]);
    assign update_access[b] = |(upd_read[b] | upd_write[b]);
  end

  if (PICK_P) begin : g_pick_check
    a_pick_done_while_held :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_pick_done |-> hold_r);
  end else begin : g_no_pick_check
    logic [EV_LANES-1:0] push_coarse;

    for (genvar lane = 0; lane < EV_LANES; lane++) begin : g_lane
      assign push_coarse[lane] = i_push_valid[lane] && i_push[lane].fence && i_push[lane].coarse;
    end

    a_no_coarse_fence :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) push_coarse == '0);

    a_no_pick :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !i_pick_read && !i_pick_done);
  end

  a_pick_done_not_at_coarse_fence :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(coarse_pop && i_pick_done));

  a_pick_meets_no_update :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      (pick_access & update_access) == '0);

  a_pick_on_idle_pipeline :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      pick_access != '0 |-> hold_r && !head_valid_r && !s1_valid_r && !s2_valid_r && !s3_valid_r &&
      !s4_write_r && !s4_fence_r);

  a_sweeps_apart :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      ((pick_read | pick_clear) & (sweep_read | sweep_clear)) == '0);

  a_pick_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_pick_read, i_pick_done, hold_r}
  ));
`endif

endmodule
