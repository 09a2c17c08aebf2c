module lrp_hist_fv
  import lrp_pkg::*;
#(
    parameter int FV_BANKS = 2,
    parameter int FV_BINS = 16,
    parameter int FV_FIFO_DEPTH = BANK_FIFO_DEPTH,
    parameter int FV_LANES = EV_LANES,
    parameter int FV_RES_BITS = RES_W
) (
    input logic                              i_clk,
    input logic [FV_BANKS-1:0][EV_LANES-1:0] i_push_valid,
    input upd_t [FV_BANKS-1:0][EV_LANES-1:0] i_push,
    input logic [FV_BANKS-1:0]               i_check,
    input logic [FV_BANKS-1:0]               i_track_buf,
    input logic [FV_BANKS-1:0][   BIN_W-1:0] i_track_bin,
    input bin_t [FV_BANKS-1:0]               i_preset
);

  localparam int BIN_BITS = $clog2(FV_BINS);
  localparam int SUB_DEPTH = FV_BINS / SUBARRAYS;
  localparam int INIT_ADDR_W = $clog2(SUB_DEPTH);
  localparam int FIFO_DEPTH = FV_FIFO_DEPTH;

`ifndef FORMAL
  int failures = 0;
  int covered[5] = '{default: 0};
`endif

  // reset cycles, then running; the simulator needs a second one to sample known values
`ifdef FORMAL
  localparam int RESET_CYCLES = 1;
`else
  localparam int RESET_CYCLES = 2;
`endif

  // saturating add of one entry, hits in lane order
  function automatic bin_t add_entry(bin_t value, upd_t entry);
    logic [CNT_W-1:0] room;
    logic [CNT_W-1:0] taken;
    logic [RSUM_W-1:0] added;
    bin_t result;
    room  = CNT_W'(1023) - value.cnt;
    taken = CNT_W'(entry.hits) < room ? CNT_W'(entry.hits) : room;
    added = '0;
    for (int hit = 0; hit < EV_LANES; hit++) begin
      if (CNT_W'(hit) < taken) begin
        added = added + RSUM_W'(entry.res[hit]);
      end
    end
    result.cnt  = value.cnt + taken;
    result.rsum = value.rsum + added;
    return result;
  endfunction

  logic [RESET_CYCLES-1:0] reset_r = '0;
  logic rst_n_r;

  always_ff @(posedge i_clk) begin
    reset_r <= {reset_r, 1'b1};
  end

  assign rst_n_r = reset_r[RESET_CYCLES-1];

  logic init_r;
  logic [INIT_ADDR_W-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      init_r      <= 1'b1;
      init_addr_r <= '0;
    end else if (init_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == INIT_ADDR_W'(SUB_DEPTH - 1)) begin
        init_r <= 1'b0;
      end
    end
  end

  for (genvar k = 0; k < FV_BANKS; k++) begin : g_bank
    logic track_buf_r;
    logic [BIN_BITS-1:0] track_bin_r;

    bin_t preset_r;

    // tracked bin and the value the initial clear writes, chosen freely in the reset cycle
    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        track_buf_r <= i_track_buf[k];
        track_bin_r <= i_track_bin[k][BIN_BITS-1:0];
        preset_r    <= i_preset[k];
      end
    end

    // read-back window
    logic check_start;
    logic check_rd_r;
    logic check_d1_r;
    logic check_d2_r;
    logic window;
    logic idle;

    assign window = check_rd_r || check_d1_r;

    // legal entries from free inputs: within the fifo room, hits 1..4, bins of the reduced bank
    logic [ LEVEL_W-1:0] level;
    logic [EV_LANES-1:0] push_valid;
    upd_t [EV_LANES-1:0] push;

    always_comb begin
      int count;
      count = 0;
      for (int lane = 0; lane < EV_LANES; lane++) begin
        push[lane] = '0;
        push[lane].fence = i_push[k][lane].fence;
        push[lane].buf_sel = i_push[k][lane].buf_sel;
        if (!i_push[k][lane].fence) begin
          push[lane].bin  = BIN_W'(i_push[k][lane].bin[BIN_BITS-1:0]);
          push[lane].hits = HITS_W'(i_push[k][lane].hits[1:0]) + 1'b1;
          for (int hit = 0; hit < EV_LANES; hit++) begin
            push[lane].res[hit] = RES_W'(i_push[k][lane].res[hit][FV_RES_BITS-1:0]);
          end
        end
        push_valid[lane] = 1'b0;
        if (i_push_valid[k][lane] && lane < FV_LANES && rst_n_r && !init_r && !window && !check_start &&
            count < FIFO_DEPTH - int'(level)) begin
          push_valid[lane] = 1'b1;
          count++;
        end
      end
    end

    bin_t sweep_data;
    logic fence_retire;
    logic fence_buf;
    logic [HITS_W-1:0] sat;

    lrp_hist_bank #(
        .SLOTS_P    (1),
        .BINS_P     (FV_BINS),
        .FIFO_DEPTH (FIFO_DEPTH),
        .INIT_ADDR_W(INIT_ADDR_W)
    ) u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (rst_n_r),
        .i_push_valid  (push_valid),
        .i_push        (push),
        .o_level       (level),
        .i_init        (init_r),
        .i_init_addr   (init_addr_r),
        .i_init_data   (preset_r),
        .i_sweep_read  (check_start),
        .i_sweep_buf   (track_buf_r),
        .i_sweep_slot  ('0),
        .i_sweep_bin   (BIN_W'(track_bin_r)),
        .o_sweep_data  (sweep_data),
        .o_fence_retire(fence_retire),
        .o_fence_buf   (fence_buf),
        .o_sat         (sat),
        .o_idle        (idle)
    );

    // how the updates of the tracked bin since the last read-back were served: forwarded at
    // distance 2, 3 or 4, or issued after a sub-array wait
    localparam int SEEN_W = 4;

    logic tracked_s2;
    logic tracked_head;
    logic [SEEN_W-1:0] seen_r;
    logic [SEEN_W-1:0] seen;
    logic [SEEN_W-1:0] expect_seen_r;

    assign tracked_s2 = u_bank.s2_valid_r && !u_bank.s2_fence_r && u_bank.s2_buf_r == track_buf_r &&
        {u_bank.s2_addr_r, u_bank.s2_sub_r} == track_bin_r;
    assign tracked_head = u_bank.head_valid_r && !u_bank.head_r.fence &&
        u_bank.head_r.buf_sel == track_buf_r && u_bank.head_r.bin[BIN_BITS-1:0] == track_bin_r;
    assign seen = seen_r | {tracked_head && u_bank.head_wait_r,
                            tracked_s2 ? u_bank.s2_fwd_r[3:1] : 3'b000};

    // shadow of the tracked bin, saturating in lane order
    bin_t shadow_r;
    bin_t shadow;
    bin_t expect_r;
    logic [15:0] fences_pushed_r;
    logic [15:0] fences_retired_r;
    logic [15:0] fences_pushed;

    always_comb begin
      shadow = shadow_r;
      fences_pushed = fences_pushed_r;
      for (int lane = 0; lane < EV_LANES; lane++) begin
        if (push_valid[lane] && push[lane].fence) begin
          fences_pushed = fences_pushed + 1'b1;
        end
        if (push_valid[lane] && !push[lane].fence && push[lane].buf_sel == track_buf_r &&
            push[lane].bin[BIN_BITS-1:0] == track_bin_r) begin
          shadow = add_entry(shadow, push[lane]);
        end
      end
    end

    assign check_start = i_check[k] && rst_n_r && !init_r && idle && !window;

    // The same shadow applied in issue order gives the result every update of the tracked bin must
    // compute in stage 3. This local check reaches deeper than the read-back.
    localparam int RESULT_STAGE = 3;

    logic tracked_issue;
    bin_t issued_r;
    bin_t issued;
    logic [RESULT_STAGE-1:0] result_valid_r;
    bin_t [RESULT_STAGE-1:0] result_r;
    logic waited_r;
    logic [RESULT_STAGE-1:0] result_waited_r;
    logic [2:0] result_fwd_r;

    assign tracked_issue = u_bank.issue && tracked_head;
    assign issued = tracked_issue ? add_entry(issued_r, u_bank.head_r) : issued_r;

    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        issued_r <= i_preset[k];
        result_valid_r <= '0;
      end else begin
        issued_r <= check_start ? '0 : issued;
        result_valid_r <= {result_valid_r[RESULT_STAGE-2:0], tracked_issue};
      end
    end

    always_ff @(posedge i_clk) begin
      result_r <= {result_r[RESULT_STAGE-2:0], issued};
      waited_r <= u_bank.head_valid_r && u_bank.head_wait_r;
      result_waited_r <= {result_waited_r[RESULT_STAGE-2:0], tracked_issue && waited_r};
      result_fwd_r <= u_bank.s2_fwd_r[3:1];
    end

    always_ff @(posedge i_clk) begin
      if (!rst_n_r) begin
        shadow_r <= i_preset[k];
        check_rd_r <= 1'b0;
        check_d1_r <= 1'b0;
        check_d2_r <= 1'b0;
        fences_pushed_r <= '0;
        fences_retired_r <= '0;
        seen_r <= '0;
      end else begin
        seen_r <= check_start ? '0 : seen;
        shadow_r <= check_start ? '0 : shadow;
        check_rd_r <= check_start;
        check_d1_r <= check_rd_r;
        check_d2_r <= check_d1_r;
        fences_pushed_r <= fences_pushed;
        fences_retired_r <= fences_retired_r + 16'(fence_retire);
      end
    end

    always_ff @(posedge i_clk) begin
      if (check_start) begin
        expect_r <= shadow;
        expect_seen_r <= seen;
      end
    end

    // a read three cycles before returns the shadow; nothing lost, nothing counted twice
`ifdef FORMAL
    p_value :
    assert property (@(posedge i_clk) !rst_n_r || !check_d2_r || sweep_data == expect_r);

    p_fences :
    assert property (@(posedge i_clk) !rst_n_r || !idle || fences_pushed_r == fences_retired_r);

    p_result :
    assert property (@(posedge i_clk) !rst_n_r || !result_valid_r[RESULT_STAGE-1] ||
        u_bank.updated == result_r[RESULT_STAGE-1]);

    p_sat_range :
    assert property (@(posedge i_clk) !rst_n_r || sat <= HITS_W'(EV_LANES));

    c_saturated :
    cover property (@(posedge i_clk) rst_n_r && check_d2_r && expect_r.cnt == '1);

    c_forward_2 :
    cover property (@(posedge i_clk) rst_n_r && check_d2_r && expect_seen_r[0]);

    c_forward_3 :
    cover property (@(posedge i_clk) rst_n_r && check_d2_r && expect_seen_r[1]);

    c_forward_4 :
    cover property (@(posedge i_clk) rst_n_r && check_d2_r && expect_seen_r[2]);

    c_wait :
    cover property (@(posedge i_clk) rst_n_r && check_d2_r && expect_seen_r[3]);

    c_result_forward_2 :
    cover property (@(posedge i_clk) rst_n_r && result_valid_r[RESULT_STAGE-1] && result_fwd_r[0]);

    c_result_forward_3 :
    cover property (@(posedge i_clk) rst_n_r && result_valid_r[RESULT_STAGE-1] && result_fwd_r[1]);

    c_result_forward_4 :
    cover property (@(posedge i_clk) rst_n_r && result_valid_r[RESULT_STAGE-1] && result_fwd_r[2]);

    c_result_wait :
    cover property (@(posedge i_clk) rst_n_r && result_valid_r[RESULT_STAGE-1] &&
        result_waited_r[RESULT_STAGE-1]);
`else
    p_value :
    assert property (@(posedge i_clk) check_d2_r |-> sweep_data == expect_r)
    else failures++;

    p_fences :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) idle |-> fences_pushed_r == fences_retired_r)
    else failures++;

    p_result :
    assert property (@(posedge i_clk) disable iff (!rst_n_r)
        result_valid_r[RESULT_STAGE-1] |-> u_bank.updated == result_r[RESULT_STAGE-1])
    else failures++;

    p_sat_range :
    assert property (@(posedge i_clk) disable iff (!rst_n_r) sat <= HITS_W'(EV_LANES))
    else failures++;

    c_saturated :
    cover property (@(posedge i_clk) check_d2_r && expect_r.cnt == '1) covered[0]++;

    c_forward_2 :
    cover property (@(posedge i_clk) check_d2_r && expect_seen_r[0]) covered[1]++;

    c_forward_3 :
    cover property (@(posedge i_clk) check_d2_r && expect_seen_r[1]) covered[2]++;

    c_forward_4 :
    cover property (@(posedge i_clk) check_d2_r && expect_seen_r[2]) covered[3]++;

    c_wait :
    cover property (@(posedge i_clk) check_d2_r && expect_seen_r[3]) covered[4]++;
`endif
  end

endmodule
