module lrp_hist_bank
  import lrp_pkg::*;
#(
    parameter int SLOTS_P = 8,
    parameter int BINS_P = 1024,
    parameter int FIFO_DEPTH = 32,
    parameter int INIT_ADDR_W = 11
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
    output logic                   o_fence_retire,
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

  // stage 1: prefix sums
  logic s1_valid_r;
  logic s1_fence_r;
  logic s1_buf_r;
  sub_t s1_sub_r;
  addr_t s1_addr_r;
  logic [HITS_W-1:0] s1_hits_r;
  logic [EV_LANES-1:0][RES_W-1:0] s1_res_r;
  logic [2:0] s1_fwd_r;

  // stage 2: add with saturation
  logic s2_valid_r;
  logic s2_fence_r;
  logic s2_buf_r;
  sub_t s2_sub_r;
  addr_t s2_addr_r;
  logic [HITS_W-1:0] s2_hits_r;
  logic [EV_LANES:0][PSUM_W-1:0] s2_psum_r;
  logic [2:0] s2_fwd_r;

  // stage 3: write back
  logic s3_write_r;
  logic s3_fence_r;
  logic s3_buf_r;
  sub_t s3_sub_r;
  addr_t s3_addr_r;
  bin_t s3_data_r;
  logic [HITS_W-1:0] s3_sat_r;

  // values written one and two cycles ago, for forwarding
  bin_t s4_data_r;
  bin_t s5_data_r;

  // in-flight match and sub-array wait
  logic match1;
  logic match2;
  logic match3;
  logic need_read;
  logic wait_write;
  logic issue;
  logic [2:0] fwd_sel;

  assign match1 = s1_valid_r && !s1_fence_r && s1_buf_r == head_r.buf_sel && s1_sub_r == head_sub &&
      s1_addr_r == head_addr;
  assign match2 = s2_valid_r && !s2_fence_r && s2_buf_r == head_r.buf_sel && s2_sub_r == head_sub &&
      s2_addr_r == head_addr;
  assign match3 = s3_write_r && s3_buf_r == head_r.buf_sel && s3_sub_r == head_sub &&
      s3_addr_r == head_addr;

  assign need_read = head_valid_r && !head_r.fence && !match1 && !match2 && !match3;
  assign wait_write = need_read && s3_write_r && s3_buf_r == head_r.buf_sel && s3_sub_r == head_sub;
  assign issue = head_valid_r && !wait_write;
  assign fifo_pop = !fifo_empty && (!head_valid_r || issue);

  // newest match wins
  always_comb begin
    fwd_sel = 3'b000;
    if (match1) begin
      fwd_sel = 3'b001;
    end else if (match2) begin
      fwd_sel = 3'b010;
    end else if (match3) begin
      fwd_sel = 3'b100;
    end
  end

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
    s1_fence_r <= head_r.fence;
    s1_buf_r   <= head_r.buf_sel;
    s1_sub_r   <= head_sub;
    s1_addr_r  <= head_addr;
    s1_hits_r  <= head_r.hits;
    s1_res_r   <= head_r.res;
    s1_fwd_r   <= fwd_sel;
  end

  // stage 2
  logic [EV_LANES:0][PSUM_W-1:0] psum;

  always_comb begin
    logic [PSUM_W-1:0] sum;
    sum = '0;
    psum[0] = '0;
    for (int lane = 0; lane < EV_LANES; lane++) begin
      sum = sum + PSUM_W'(s1_res_r[lane]);
      psum[lane+1] = sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_fence_r <= s1_fence_r;
    s2_buf_r   <= s1_buf_r;
    s2_sub_r   <= s1_sub_r;
    s2_addr_r  <= s1_addr_r;
    s2_hits_r  <= s1_hits_r;
    s2_psum_r  <= psum;
    s2_fwd_r   <= s1_fwd_r;
  end

  // sub-arrays, [buffer][sub-array]
  bin_t [BUFFERS-1:0][SUBARRAYS-1:0] ram_rdata;

  // old value
  bin_t old;
  logic [CNT_W-1:0] room;
  logic [HITS_W-1:0] fit;
  logic [PSUM_W-1:0] fit_psum;
  bin_t updated;
  logic [HITS_W-1:0] saturated;

  always_comb begin
    case (s2_fwd_r)
      3'b001:  old = s3_data_r;
      3'b010:  old = s4_data_r;
      3'b100:  old = s5_data_r;
      default: old = ram_rdata[s2_buf_r][s2_sub_r];
    endcase
  end

  // saturating add, hits applied in lane order
  assign room = ~old.cnt;

  always_comb begin
    if (room[CNT_W-1:HITS_W] == '0 && room[HITS_W-1:0] < s2_hits_r) begin
      fit = room[HITS_W-1:0];
    end else begin
      fit = s2_hits_r;
    end
  end

  assign fit_psum = fit > HITS_W'(EV_LANES) ? s2_psum_r[EV_LANES] : s2_psum_r[fit];
  assign updated.cnt = old.cnt + CNT_W'(fit);
  assign updated.rsum = old.rsum + RSUM_W'(fit_psum);
  assign saturated = s2_hits_r - fit;

  // stage 3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_write_r <= 1'b0;
      s3_fence_r <= 1'b0;
      s3_sat_r   <= '0;
    end else begin
      s3_write_r <= s2_valid_r && !s2_fence_r;
      s3_fence_r <= s2_valid_r && s2_fence_r;
      s3_sat_r   <= s2_valid_r && !s2_fence_r ? saturated : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_buf_r  <= s2_buf_r;
    s3_sub_r  <= s2_sub_r;
    s3_addr_r <= s2_addr_r;
    s3_data_r <= updated;
    s4_data_r <= s3_data_r;
    s5_data_r <= s4_data_r;
  end

  assign o_fence_retire = s3_fence_r;
  assign o_fence_buf = s3_buf_r;
  assign o_sat = s3_sat_r;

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

      assign upd_read[b][s] = issue && need_read && head_r.buf_sel == 1'(b) && head_sub == 2'(s);
      assign upd_write[b][s] = s3_write_r && s3_buf_r == 1'(b) && s3_sub_r == 2'(s);
      assign sweep_read[b][s] = i_sweep_read && i_sweep_buf == 1'(b) && sweep_sub == 2'(s);
      assign sweep_clear[b][s] = sweep_d2_valid_r && sweep_d2_buf_r == 1'(b) &&
          sweep_d2_sub_r == 2'(s);

      assign ram_en = i_rst_n && (upd_read[b][s] || upd_write[b][s] || sweep_read[b][s] ||
          sweep_clear[b][s] || init_write);
      assign ram_we = upd_write[b][s] || sweep_clear[b][s] || init_write;

      always_comb begin
        ram_addr = '0;
        if (upd_read[b][s]) begin
          ram_addr = ram_addr | head_addr;
        end
        if (upd_write[b][s]) begin
          ram_addr = ram_addr | s3_addr_r;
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
      end

      always_comb begin
        ram_wdata = '0;
        if (upd_write[b][s]) begin
          ram_wdata = s3_data_r;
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
          3'(sweep_read[b][s]) + 3'(sweep_clear[b][s]) + 3'(init_write) <= 3'd1);

      f_no_read_of_written :
      assert property (@(posedge i_clk) !i_rst_n ||
          !((upd_read[b][s] || sweep_read[b][s]) && (upd_write[b][s] || sweep_clear[b][s])));
`endif

`ifndef SYNTHESIS
      a_one_access :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
          {upd_read[b][s], upd_write[b][s], sweep_read[b][s], sweep_clear[b][s], init_write}
      ));

      a_no_read_of_written :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !((upd_read[b][s] || sweep_read[b][s]) && (upd_write[b][s] || sweep_clear[b][s])));
`endif
    end
  end

  assign o_idle = fifo_empty && !head_valid_r && !s1_valid_r && !s2_valid_r && !s3_write_r && !s3_fence_r;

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_hits_bad == '0);

  a_push_bin_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_bin_bad == '0);

  a_one_write_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(upd_write));

  a_one_update_read_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(upd_read));

  a_no_wait_for_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r && head_r.fence |-> issue);

  a_fence_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s3_write_r && s3_fence_r));

  a_pop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({fifo_pop, issue}));
`endif

endmodule
