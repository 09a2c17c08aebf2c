module lrp_hist_bank
  import lrp_pkg::*;
#(
    parameter int SLOTS_P = 8,
    parameter int BINS_P = 1024,
    parameter int FIFO_DEPTH = 32,
    parameter int INIT_ADDR_W = 11,
    parameter bit PICK_P = 1'b1,
    localparam int HIST_CODE_W = HIST_W + ecc_check_bits(HIST_W),
    localparam int SUB_INDEX_W = $clog2(BUFFERS * SUBARRAYS),
    localparam int SUB_COUNT_W = SUB_INDEX_W + 1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [   EV_LANES-1:0]              i_push_valid,
    input  upd_t [   EV_LANES-1:0]              i_push,
    output logic [    LEVEL_W-1:0]              o_level,
    input  logic                                i_init,
    input  logic [INIT_ADDR_W-1:0]              i_init_addr,
    input  bin_t                                i_init_data,
    input  logic                                i_sweep_read,
    input  logic                                i_sweep_buf,
    input  logic [     SLOT_W-1:0]              i_sweep_slot,
    input  logic [      BIN_W-1:0]              i_sweep_bin,
    output bin_t                                o_sweep_data,
    output logic                                o_sweep_ue,
    // a bank without pick sweep (PICK_P = 0) ignores the pick inputs, which may be left open
    input  logic                                i_pick_read = 1'b0,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                i_pick_buf = 1'b0,
    input  logic [     SLOT_W-1:0]              i_pick_slot = '0,
    input  logic [      BIN_W-1:0]              i_pick_bin = '0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                i_pick_done = 1'b0,
    output bin_t                                o_pick_data,
    input  logic                                i_scrub_read,
    // a reference bank uses the low address bits only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ ECC_WORD_W-1:0]              i_scrub_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                i_flip_take,
    input  logic [HIST_CODE_W-1:0]              i_flip_mask,
    output logic                                o_write_any,
    output logic [SUB_INDEX_W-1:0]              o_flip_sub,
    output logic [ ECC_WORD_W-1:0]              o_flip_word,
    output logic [SUB_COUNT_W-1:0]              o_ce_count,
    output logic [SUB_COUNT_W-1:0]              o_ue_count,
    output logic [SUB_INDEX_W-1:0]              o_ue_sub,
    output logic [ ECC_WORD_W-1:0]              o_ue_word,
    output logic [    BUFFERS-1:0][SLOTS_P-1:0] o_mark,
    output logic                                o_fence_retire,
    output logic                                o_fence_coarse,
    output logic                                o_fence_buf,
    output logic [     HITS_W-1:0]              o_sat,
    output logic                                o_idle
);

  localparam int SUB_DEPTH = SLOTS_P * BINS_P / SUBARRAYS;
  localparam int ADDR_W = $clog2(SUB_DEPTH);
  localparam int BIN_BITS = $clog2(BINS_P);
  localparam int INDEX_W = SLOT_W + BIN_W;
  localparam int PSUM_W = RES_W + 2;
  localparam int FIFO_LEVEL_W = $clog2(FIFO_DEPTH) + 1;
  localparam int FWD_DIST = 5;
  localparam int ROOM_W = 3;
  localparam int ROOM_CASES = 1 << ROOM_W;
  localparam int MARK_W = SLOTS_P > 1 ? $clog2(SLOTS_P) : 1;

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

  // mark of a slot, the only one in a reference bank
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MARK_W-1:0] mark_of(input logic [SLOT_W-1:0] slot);
    return SLOTS_P > 1 ? slot[MARK_W-1:0] : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // word address on the ECC ports
  function automatic logic [ECC_WORD_W-1:0] word_out(input addr_t addr);
    logic [ECC_WORD_W-1:0] word;
    word = '0;
    word[ADDR_W-1:0] = addr;
    return word;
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
  logic [SLOT_W-1:0] s1_slot_r;
  logic s1_read_r;
  logic [HITS_W-1:0] s1_hits_r;
  logic [EV_LANES-1:0][RES_W-1:0] s1_res_r;
  logic [FWD_DIST-1:0] s1_fwd_r;

  // stage 2: waits for the read
  logic s2_valid_r;
  logic s2_fence_r;
  logic s2_coarse_r;
  logic s2_buf_r;
  sub_t s2_sub_r;
  addr_t s2_addr_r;
  logic [SLOT_W-1:0] s2_slot_r;
  logic s2_read_r;
  logic [HITS_W-1:0] s2_hits_r;
  logic [EV_LANES:0][PSUM_W-1:0] s2_psum_r;
  logic [FWD_DIST-1:0] s2_fwd_r;

  // stage 3: old value and saturation candidates
  logic s3_valid_r;
  logic s3_fence_r;
  logic s3_coarse_r;
  logic s3_buf_r;
  sub_t s3_sub_r;
  addr_t s3_addr_r;
  logic [SLOT_W-1:0] s3_slot_r;
  logic s3_read_r;
  logic [HITS_W-1:0] s3_hits_r;
  logic [EV_LANES:0][PSUM_W-1:0] s3_psum_r;
  logic [FWD_DIST-1:0] s3_fwd_r;

  // stage 4: saturating add
  logic s4_valid_r;
  logic s4_fence_r;
  logic s4_coarse_r;
  logic s4_buf_r;
  sub_t s4_sub_r;
  addr_t s4_addr_r;
  bin_t s4_base_r;
  logic s4_base_full_r;
  logic [HITS_W-1:0] s4_hits_r;
  logic [PSUM_W-1:0] s4_psum_all_r;
  logic [ROOM_CASES-1:0][HITS_W-1:0] s4_fit_r;
  logic [ROOM_CASES-1:0][PSUM_W-1:0] s4_fit_psum_r;
  logic [ROOM_CASES-1:0][HITS_W-1:0] s4_sat_r;

  // stage 5: write back
  logic s5_write_r;
  logic s5_fence_r;
  logic s5_coarse_r;
  logic s5_buf_r;
  sub_t s5_sub_r;
  addr_t s5_addr_r;
  bin_t s5_data_r;
  bin_t s5_loop_r;
  logic s5_loop_full_r;
  logic [HITS_W-1:0] s5_sat_r;

  // values written one to three cycles ago, for forwarding
  bin_t s6_data_r;
  bin_t s7_data_r;
  bin_t s8_data_r;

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
  assign next_match[4] = s4_valid_r && !s4_fence_r && s4_buf_r == next_buf &&
      s4_sub_r == next_sub && s4_addr_r == next_addr;

  // the update now in stage 4 writes next cycle
  assign next_conflict = s4_valid_r && !s4_fence_r && s4_buf_r == next_buf && s4_sub_r == next_sub;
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
    s1_slot_r   <= head_r.slot;
    s1_read_r   <= head_read;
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
    s2_slot_r   <= s1_slot_r;
    s2_read_r   <= s1_read_r;
    s2_hits_r   <= s1_hits_r;
    s2_psum_r   <= psum;
    s2_fwd_r    <= s1_fwd_r;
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
    s3_fence_r  <= s2_fence_r;
    s3_coarse_r <= s2_coarse_r;
    s3_buf_r    <= s2_buf_r;
    s3_sub_r    <= s2_sub_r;
    s3_addr_r   <= s2_addr_r;
    s3_slot_r   <= s2_slot_r;
    s3_read_r   <= s2_read_r;
    s3_hits_r   <= s2_hits_r;
    s3_psum_r   <= s2_psum_r;
    s3_fwd_r    <= s2_fwd_r;
  end

  // sub-arrays, [buffer][sub-array], data and flags from the decode stage
  bin_t [BUFFERS-1:0][SUBARRAYS-1:0] ram_rdata;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] ram_ce;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] ram_ue;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] ram_rvalid;

  // an uncorrectable old value counts as zero and marks the channel
  logic upd_ue;
  bin_t ram_base;

  assign upd_ue   = s3_valid_r && s3_read_r && ram_ue[s3_buf_r][s3_sub_r];
  assign ram_base = upd_ue ? '0 : ram_rdata[s3_buf_r][s3_sub_r];

  // old value, zero when the previous update hits the same bin
  bin_t base;

  always_comb begin
    case (s3_fwd_r)
      5'b00001: base = '0;
      5'b00010: base = s5_data_r;
      5'b00100: base = s6_data_r;
      5'b01000: base = s7_data_r;
      5'b10000: base = s8_data_r;
      default:  base = ram_base;
    endcase
  end

  // saturation candidates for a room of 0..7, and the full entry for more room
  logic [ROOM_CASES-1:0][HITS_W-1:0] fit_case;
  logic [ROOM_CASES-1:0][PSUM_W-1:0] fit_psum_case;
  logic [ROOM_CASES-1:0][HITS_W-1:0] sat_case;
  logic [PSUM_W-1:0] psum_all;

  assign psum_all = s3_hits_r > HITS_W'(EV_LANES) ? s3_psum_r[EV_LANES] : s3_psum_r[s3_hits_r];

  always_comb begin
    for (int room = 0; room < ROOM_CASES; room++) begin
      if (HITS_W'(room) < s3_hits_r) begin
        fit_case[room] = HITS_W'(room);
        fit_psum_case[room] = s3_psum_r[room>EV_LANES?EV_LANES : room];
        sat_case[room] = s3_hits_r - HITS_W'(room);
      end else begin
        fit_case[room] = s3_hits_r;
        fit_psum_case[room] = psum_all;
        sat_case[room] = '0;
      end
    end
  end

  // stage 4
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_fence_r     <= s3_fence_r;
    s4_coarse_r    <= s3_coarse_r;
    s4_buf_r       <= s3_buf_r;
    s4_sub_r       <= s3_sub_r;
    s4_addr_r      <= s3_addr_r;
    s4_base_r      <= base;
    s4_base_full_r <= &base.cnt[CNT_W-1:ROOM_W];
    s4_hits_r      <= s3_hits_r;
    s4_psum_all_r  <= psum_all;
    s4_fit_r       <= fit_case;
    s4_fit_psum_r  <= fit_psum_case;
    s4_sat_r       <= sat_case;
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
  // zero if it does, so that the old value is an OR without a select on the loop through stage 5.
  assign old_cnt = s4_base_r.cnt | s5_loop_r.cnt;
  assign old_rsum = s4_base_r.rsum | s5_loop_r.rsum;
  assign near_full = s4_base_full_r || s5_loop_full_r;
  assign room_left = ~old_cnt[ROOM_W-1:0];
  assign fit = near_full ? s4_fit_r[room_left] : s4_hits_r;
  assign fit_psum = near_full ? s4_fit_psum_r[room_left] : s4_psum_all_r;
  assign saturated = near_full ? s4_sat_r[room_left] : '0;
  assign updated.cnt = old_cnt + CNT_W'(fit);
  assign updated.rsum = old_rsum + RSUM_W'(fit_psum);

  // stage 5
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_write_r <= 1'b0;
      s5_fence_r <= 1'b0;
      s5_sat_r   <= '0;
    end else begin
      s5_write_r <= s4_valid_r && !s4_fence_r;
      s5_fence_r <= s4_valid_r && s4_fence_r;
      s5_sat_r   <= s4_valid_r && !s4_fence_r ? saturated : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    s5_coarse_r <= s4_coarse_r;
    s5_buf_r <= s4_buf_r;
    s5_sub_r <= s4_sub_r;
    s5_addr_r <= s4_addr_r;
    s5_data_r <= updated;
    s5_loop_r <= s3_fwd_r[0] ? updated : '0;
    s5_loop_full_r <= s3_fwd_r[0] && &updated.cnt[CNT_W-1:ROOM_W];
    s6_data_r <= s5_data_r;
    s7_data_r <= s6_data_r;
    s8_data_r <= s7_data_r;
  end

  assign o_fence_retire = s5_fence_r;
  assign o_fence_coarse = s5_fence_r && s5_coarse_r;
  assign o_fence_buf = s5_buf_r;
  assign o_sat = s5_sat_r;

  // sweep read, clear three cycles later with the data, put out one cycle after that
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
  logic  sweep_d3_valid_r;
  logic  sweep_d3_buf_r;
  sub_t  sweep_d3_sub_r;
  addr_t sweep_d3_addr_r;
  logic  sweep_ue;
  bin_t  sweep_data_r;
  logic  sweep_ue_r;

  assign sweep_sub  = i_sweep_bin[1:0];
  assign sweep_addr = word_of(i_sweep_slot, i_sweep_bin);
  assign sweep_ue   = sweep_d3_valid_r && ram_ue[sweep_d3_buf_r][sweep_d3_sub_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_d1_valid_r <= 1'b0;
      sweep_d2_valid_r <= 1'b0;
      sweep_d3_valid_r <= 1'b0;
      sweep_data_r     <= '0;
      sweep_ue_r       <= 1'b0;
    end else begin
      sweep_d1_valid_r <= i_sweep_read;
      sweep_d2_valid_r <= sweep_d1_valid_r;
      sweep_d3_valid_r <= sweep_d2_valid_r;
      sweep_data_r     <= sweep_d3_valid_r && !sweep_ue ?
          ram_rdata[sweep_d3_buf_r][sweep_d3_sub_r] : '0;
      sweep_ue_r <= sweep_ue;
    end
  end

  always_ff @(posedge i_clk) begin
    sweep_d1_buf_r  <= i_sweep_buf;
    sweep_d1_sub_r  <= sweep_sub;
    sweep_d1_addr_r <= sweep_addr;
    sweep_d2_buf_r  <= sweep_d1_buf_r;
    sweep_d2_sub_r  <= sweep_d1_sub_r;
    sweep_d2_addr_r <= sweep_d1_addr_r;
    sweep_d3_buf_r  <= sweep_d2_buf_r;
    sweep_d3_sub_r  <= sweep_d2_sub_r;
    sweep_d3_addr_r <= sweep_d2_addr_r;
  end

  assign o_sweep_data = sweep_data_r;
  assign o_sweep_ue   = sweep_ue_r;

  // pick sweep: clear two cycles after the read, data from the decode one cycle later
  logic [BUFFERS-1:0][SUBARRAYS-1:0] pick_read;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] pick_clear;
  addr_t pick_addr;
  addr_t pick_clear_addr;
  logic pick_d3_valid;
  logic pick_d3_buf;
  sub_t pick_d3_sub;
  addr_t pick_d3_addr;
  logic [SLOT_W-1:0] pick_d3_slot;
  logic pick_ue;

  if (PICK_P) begin : g_pick
    sub_t pick_sub;
    logic pick_d1_valid_r;
    logic pick_d1_buf_r;
    sub_t pick_d1_sub_r;
    addr_t pick_d1_addr_r;
    logic [SLOT_W-1:0] pick_d1_slot_r;
    logic pick_d2_valid_r;
    logic pick_d2_buf_r;
    sub_t pick_d2_sub_r;
    addr_t pick_d2_addr_r;
    logic [SLOT_W-1:0] pick_d2_slot_r;
    logic pick_d3_valid_r;
    logic pick_d3_buf_r;
    sub_t pick_d3_sub_r;
    addr_t pick_d3_addr_r;
    logic [SLOT_W-1:0] pick_d3_slot_r;
    bin_t pick_data_r;

    assign pick_sub  = i_pick_bin[1:0];
    assign pick_addr = word_of(i_pick_slot, i_pick_bin);
    assign pick_ue   = pick_d3_valid_r && ram_ue[pick_d3_buf_r][pick_d3_sub_r];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pick_d1_valid_r <= 1'b0;
        pick_d2_valid_r <= 1'b0;
        pick_d3_valid_r <= 1'b0;
        pick_data_r     <= '0;
      end else begin
        pick_d1_valid_r <= i_pick_read;
        pick_d2_valid_r <= pick_d1_valid_r;
        pick_d3_valid_r <= pick_d2_valid_r;
        pick_data_r <= pick_d3_valid_r && !pick_ue ? ram_rdata[pick_d3_buf_r][pick_d3_sub_r] : '0;
      end
    end

    always_ff @(posedge i_clk) begin
      pick_d1_buf_r  <= i_pick_buf;
      pick_d1_sub_r  <= pick_sub;
      pick_d1_addr_r <= pick_addr;
      pick_d1_slot_r <= i_pick_slot;
      pick_d2_buf_r  <= pick_d1_buf_r;
      pick_d2_sub_r  <= pick_d1_sub_r;
      pick_d2_addr_r <= pick_d1_addr_r;
      pick_d2_slot_r <= pick_d1_slot_r;
      pick_d3_buf_r  <= pick_d2_buf_r;
      pick_d3_sub_r  <= pick_d2_sub_r;
      pick_d3_addr_r <= pick_d2_addr_r;
      pick_d3_slot_r <= pick_d2_slot_r;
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
    assign pick_d3_valid = pick_d3_valid_r;
    assign pick_d3_buf = pick_d3_buf_r;
    assign pick_d3_sub = pick_d3_sub_r;
    assign pick_d3_addr = pick_d3_addr_r;
    assign pick_d3_slot = pick_d3_slot_r;
    assign o_pick_data = pick_data_r;
  end else begin : g_no_pick
    assign pick_read = '0;
    assign pick_clear = '0;
    assign pick_addr = '0;
    assign pick_clear_addr = '0;
    assign pick_d3_valid = 1'b0;
    assign pick_d3_buf = 1'b0;
    assign pick_d3_sub = '0;
    assign pick_d3_addr = '0;
    assign pick_d3_slot = '0;
    assign pick_ue = 1'b0;
    assign o_pick_data = '0;
  end

  // initial clear
  logic init_write;

  if (SUB_DEPTH == 1 << INIT_ADDR_W) begin : g_init_full
    assign init_write = i_init;
  end else begin : g_init_part
    assign init_write = i_init && i_init_addr < INIT_ADDR_W'(SUB_DEPTH);
  end

  // scrub read of one word in every sub-array, zero written back next cycle
  addr_t scrub_addr;
  logic  scrub_write_r;
  addr_t scrub_write_addr_r;
  logic  scrub_d2_r;
  logic  scrub_d3_r;
  addr_t scrub_d2_addr_r;
  addr_t scrub_d3_addr_r;

  assign scrub_addr = i_scrub_addr[ADDR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_write_r <= 1'b0;
      scrub_d2_r    <= 1'b0;
      scrub_d3_r    <= 1'b0;
    end else begin
      scrub_write_r <= i_scrub_read;
      scrub_d2_r    <= scrub_write_r;
      scrub_d3_r    <= scrub_d2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    scrub_write_addr_r <= scrub_addr;
    scrub_d2_addr_r    <= scrub_write_addr_r;
    scrub_d3_addr_r    <= scrub_d2_addr_r;
  end

  // ram ports
  logic [BUFFERS-1:0][SUBARRAYS-1:0] upd_read;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] upd_write;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] sweep_read;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] sweep_clear;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] ram_write;
  logic [BUFFERS-1:0][SUBARRAYS-1:0][ADDR_W-1:0] ram_write_addr;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] flip_here;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buf
    for (genvar s = 0; s < SUBARRAYS; s++) begin : g_sub
      logic ram_en;
      logic ram_we;
      addr_t ram_addr;
      bin_t ram_wdata;
      logic [HIST_CODE_W-1:0] ram_flip;

      assign upd_read[b][s] = head_read && head_r.buf_sel == 1'(b) && head_sub == 2'(s);
      assign upd_write[b][s] = s5_write_r && s5_buf_r == 1'(b) && s5_sub_r == 2'(s);
      assign sweep_read[b][s] = i_sweep_read && i_sweep_buf == 1'(b) && sweep_sub == 2'(s);
      assign sweep_clear[b][s] = sweep_d3_valid_r && sweep_d3_buf_r == 1'(b) &&
          sweep_d3_sub_r == 2'(s);

      assign ram_write[b][s] = upd_write[b][s] || sweep_clear[b][s] || init_write ||
          pick_clear[b][s] || scrub_write_r;
      assign ram_en = i_rst_n && (upd_read[b][s] || sweep_read[b][s] || pick_read[b][s] ||
          i_scrub_read || ram_write[b][s]);
      assign ram_we = ram_write[b][s];

      always_comb begin
        ram_addr = '0;
        if (upd_read[b][s]) begin
          ram_addr = ram_addr | head_addr;
        end
        if (upd_write[b][s]) begin
          ram_addr = ram_addr | s5_addr_r;
        end
        if (sweep_read[b][s]) begin
          ram_addr = ram_addr | sweep_addr;
        end
        if (sweep_clear[b][s]) begin
          ram_addr = ram_addr | sweep_d3_addr_r;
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
        if (i_scrub_read) begin
          ram_addr = ram_addr | scrub_addr;
        end
        if (scrub_write_r) begin
          ram_addr = ram_addr | scrub_write_addr_r;
        end
      end

      assign ram_write_addr[b][s] = ram_addr;

      always_comb begin
        ram_wdata = '0;
        if (upd_write[b][s]) begin
          ram_wdata = s5_data_r;
        end else if (init_write) begin
          ram_wdata = i_init_data;
        end
      end

      assign ram_flip = flip_here[b][s] ? i_flip_mask : '0;

      lrp_ram_ecc #(
          .DEPTH(SUB_DEPTH),
          .WIDTH(HIST_W)
      ) u_ram (
          .i_clk   (i_clk),
          .i_rst_n (i_rst_n),
          .i_en    (ram_en),
          .i_we    (ram_we),
          .i_addr  (ram_addr),
          .i_wdata (ram_wdata),
          .i_flip  (ram_flip),
          .o_rdata (ram_rdata[b][s]),
          .o_ce    (ram_ce[b][s]),
          .o_ue    (ram_ue[b][s]),
          .o_rvalid(ram_rvalid[b][s])
      );

`ifdef FORMAL
      f_one_access :
      assert property (@(posedge i_clk) !i_rst_n || 4'(upd_read[b][s]) + 4'(upd_write[b][s]) +
          4'(sweep_read[b][s]) + 4'(sweep_clear[b][s]) + 4'(init_write) + 4'(pick_read[b][s]) +
          4'(pick_clear[b][s]) + 4'(i_scrub_read) + 4'(scrub_write_r) <= 4'd1);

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
            pick_clear[b][s],
            i_scrub_read,
            scrub_write_r
          }
      ));

      a_no_read_of_written :
      assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
          !((upd_read[b][s] || sweep_read[b][s] || pick_read[b][s]) &&
          (upd_write[b][s] || sweep_clear[b][s] || pick_clear[b][s])));
`endif
    end
  end

  // injection: the lowest sub-array written in this cycle takes the flip
  logic [SUB_INDEX_W-1:0] first_write;

  always_comb begin
    first_write = '0;
    for (int index = BUFFERS * SUBARRAYS - 1; index >= 0; index--) begin
      if (ram_write[index/SUBARRAYS][index%SUBARRAYS]) begin
        first_write = SUB_INDEX_W'(index);
      end
    end
    flip_here = '0;
    flip_here[first_write[SUB_INDEX_W-1]][first_write[1:0]] = i_flip_take && ram_write != '0;
  end

  assign o_write_any = ram_write != '0;
  assign o_flip_sub  = first_write;
  assign o_flip_word = word_out(ram_write_addr[first_write[SUB_INDEX_W-1]][first_write[1:0]]);

  // read events: corrected and uncorrectable counts, and the first uncorrectable sub-array with
  // the word its read addressed, whichever reader issued it
  logic [BUFFERS-1:0][SUBARRAYS-1:0] read_ce;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] read_ue;
  logic [SUB_COUNT_W-1:0] ce_count;
  logic [SUB_COUNT_W-1:0] ue_count;
  logic [SUB_INDEX_W-1:0] first_ue;
  logic [ECC_WORD_W-1:0] first_ue_word;
  logic first_buf;
  sub_t first_sub;

  assign read_ce = ram_rvalid & ram_ce;
  assign read_ue = ram_rvalid & ram_ue;

  always_comb begin
    ce_count = '0;
    ue_count = '0;
    first_ue = '0;
    for (int index = BUFFERS * SUBARRAYS - 1; index >= 0; index--) begin
      ce_count = ce_count + SUB_COUNT_W'(read_ce[index/SUBARRAYS][index%SUBARRAYS]);
      ue_count = ue_count + SUB_COUNT_W'(read_ue[index/SUBARRAYS][index%SUBARRAYS]);
      if (read_ue[index/SUBARRAYS][index%SUBARRAYS]) begin
        first_ue = SUB_INDEX_W'(index);
      end
    end
  end

  assign first_buf = first_ue[SUB_INDEX_W-1];
  assign first_sub = first_ue[1:0];

  always_comb begin
    first_ue_word = '0;
    if (s3_valid_r && s3_read_r && s3_buf_r == first_buf && s3_sub_r == first_sub) begin
      first_ue_word = word_out(s3_addr_r);
    end else if (sweep_d3_valid_r && sweep_d3_buf_r == first_buf && sweep_d3_sub_r == first_sub)
        begin
      first_ue_word = word_out(sweep_d3_addr_r);
    end else if (pick_d3_valid && pick_d3_buf == first_buf && pick_d3_sub == first_sub) begin
      first_ue_word = word_out(pick_d3_addr);
    end else if (scrub_d3_r) begin
      first_ue_word = word_out(scrub_d3_addr_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ce_count <= '0;
      o_ue_count <= '0;
    end else begin
      o_ce_count <= ce_count;
      o_ue_count <= ue_count;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ue_sub  <= first_ue;
    o_ue_word <= first_ue_word;
  end

  // channel marks of uncorrectable update, sweep and pick reads, by buffer and slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mark <= '0;
    end else begin
      o_mark <= '0;
      if (upd_ue) begin
        o_mark[s3_buf_r][mark_of(s3_slot_r)] <= 1'b1;
      end
      if (pick_ue) begin
        o_mark[pick_d3_buf][mark_of(pick_d3_slot)] <= 1'b1;
      end
    end
  end

  assign o_idle = fifo_empty && !head_valid_r && !s1_valid_r && !s2_valid_r && !s3_valid_r &&
      !s4_valid_r && !s5_write_r && !s5_fence_r;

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
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(s5_write_r && s5_fence_r));

  // precomputed matches against a direct comparison with the stages
  logic [FWD_DIST-1:0] direct_match;
  logic direct_conflict;

  assign direct_match[0] = s1_valid_r && !s1_fence_r && s1_buf_r == head_r.buf_sel &&
      s1_sub_r == head_sub && s1_addr_r == head_addr;
  assign direct_match[1] = s2_valid_r && !s2_fence_r && s2_buf_r == head_r.buf_sel &&
      s2_sub_r == head_sub && s2_addr_r == head_addr;
  assign direct_match[2] = s3_valid_r && !s3_fence_r && s3_buf_r == head_r.buf_sel &&
      s3_sub_r == head_sub && s3_addr_r == head_addr;
  assign direct_match[3] = s4_valid_r && !s4_fence_r && s4_buf_r == head_r.buf_sel &&
      s4_sub_r == head_sub && s4_addr_r == head_addr;
  assign direct_match[4] = s5_write_r && s5_buf_r == head_r.buf_sel && s5_sub_r == head_sub &&
      s5_addr_r == head_addr;
  assign direct_conflict = s5_write_r && s5_buf_r == head_r.buf_sel && s5_sub_r == head_sub;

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
      s4_valid_r && !s4_fence_r |-> s4_base_r == '0 || s5_loop_r == '0);

  a_full_flags :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      s4_valid_r && !s4_fence_r |-> s4_base_full_r == &s4_base_r.cnt[CNT_W-1:ROOM_W] &&
      s5_loop_full_r == &s5_loop_r.cnt[CNT_W-1:ROOM_W]);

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
      !s4_valid_r && !s5_write_r && !s5_fence_r);

  a_sweeps_apart :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      ((pick_read | pick_clear) & (sweep_read | sweep_clear)) == '0);

  a_pick_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_pick_read, i_pick_done, hold_r}
  ));

  // ecc
  logic [BUFFERS-1:0][SUBARRAYS-1:0] any_read;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] read_d1_r;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] read_d2_r;
  logic [BUFFERS-1:0][SUBARRAYS-1:0] read_d3_r;

  assign any_read = upd_read | sweep_read | pick_read | {BUFFERS * SUBARRAYS{i_scrub_read}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_d1_r <= '0;
      read_d2_r <= '0;
      read_d3_r <= '0;
    end else begin
      read_d1_r <= any_read;
      read_d2_r <= read_d1_r;
      read_d3_r <= read_d2_r;
    end
  end

  a_read_data_in_time :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) ram_rvalid == read_d3_r);

  a_update_data_valid :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      s3_valid_r && s3_read_r |-> ram_rvalid[s3_buf_r][s3_sub_r]);

  a_sweep_data_valid :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      sweep_d3_valid_r |-> ram_rvalid[sweep_d3_buf_r][sweep_d3_sub_r]);

  a_scrub_alone :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_scrub_read || scrub_write_r |-> !head_valid_r && !s1_valid_r && !s2_valid_r &&
      !s3_valid_r && !s4_valid_r && !s5_write_r && !i_sweep_read && !sweep_d3_valid_r &&
      pick_read == '0 && pick_clear == '0 && !init_write);

  a_flip_on_write :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) $onehot0(
      flip_here
  ) && (flip_here & ~ram_write) == '0);

  a_flags_exclusive :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) (read_ce & read_ue) == '0);
`endif

endmodule
