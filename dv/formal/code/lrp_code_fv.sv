module lrp_code_fv
  import lrp_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_init_done,
    input code_cfg_t             i_cfg,
    input logic                  i_req_valid,
    input logic      [TAG_W-1:0] i_req_tag
);

  logic                    req_ready;
  logic                    rsp_valid;
  logic [       TAG_W-1:0] rsp_tag;
  logic [CODE_DELAY_W-1:0] rsp_delay;

  lrp_code u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_init_done(i_init_done),
      .i_cfg      (i_cfg),
      .i_req_valid(i_req_valid),
      .i_req_tag  (i_req_tag),
      .o_req_ready(req_ready),
      .o_rsp_valid(rsp_valid),
      .o_rsp_tag  (rsp_tag),
      .o_rsp_delay(rsp_delay)
  );

  // π_k stepped out of the LFSR itself, not read from the generated tables
  function automatic logic [TAG_W-1:0] feedback(input int bits);
    case (bits)
      1: return TAG_W'('h01);
      5: return TAG_W'('h05);
      8: return TAG_W'('h1d);
      default: return TAG_W'('h03);
    endcase
  endfunction

  function automatic logic [TAG_W-1:0] lfsr_perm(input int bits, input logic [TAG_W-1:0] index);
    logic [TAG_W-1:0] state;
    logic [TAG_W-1:0] value;
    state = TAG_W'(1);
    value = '0;
    for (int step = 1; step < 2 ** bits; step++) begin
      if (index == TAG_W'(step)) value = state;
      state = ((state << 1) & TAG_W'(2 ** bits - 1)) ^ (state[bits-1] ? feedback(bits) : '0);
    end
    return value;
  endfunction

  function automatic logic [CODE_DELAY_W-1:0] delay_of(input logic [TAG_W-1:0] tag,
                                                       input code_cfg_t cfg);
    logic [TAG_W-1:0] low_mask;
    logic [TAG_W-1:0] word;
    logic [TAG_W-1:0] code;
    low_mask = (TAG_W'(1) << cfg.span) - TAG_W'(1);
    word = lfsr_perm(TAG_W, lfsr_perm(TAG_W, tag >> cfg.span) ^ cfg.seed);
    code = '0;
    for (int span = 1; span < TAG_W; span++) begin
      if (int'(cfg.span) == span) begin
        code = lfsr_perm(span, lfsr_perm(span, tag & low_mask) ^ (word & low_mask)) ^
            (word >> (TAG_W - span));
      end
    end
    return cfg.enable ? CODE_DELAY_W'(code) : '0;
  endfunction

  // the block starts in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // expected answers
  logic                                      ready_r;
  logic [CODE_LATENCY-1:0]                   expect_valid_r;
  logic [CODE_LATENCY-1:0][       TAG_W-1:0] expect_tag_r;
  logic [CODE_LATENCY-1:0][CODE_DELAY_W-1:0] expect_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
      expect_valid_r <= '0;
    end else begin
      ready_r <= i_init_done;
      expect_valid_r <= {expect_valid_r[CODE_LATENCY-2:0], i_req_valid && ready_r};
    end
    expect_tag_r   <= {expect_tag_r[CODE_LATENCY-2:0], i_req_tag};
    expect_delay_r <= {expect_delay_r[CODE_LATENCY-2:0], delay_of(i_req_tag, i_cfg)};
  end

  always_ff @(posedge i_clk) begin
    if (started_r) begin
      assert (req_ready == ready_r);
      assert (rsp_valid == expect_valid_r[CODE_LATENCY-1]);
      if (rsp_valid) begin
        assert (rsp_tag == expect_tag_r[CODE_LATENCY-1]);
        assert (rsp_delay == expect_delay_r[CODE_LATENCY-1]);
      end
    end
  end

  // answers at both ends of the range, and back to back
  always_ff @(posedge i_clk) begin
    if (started_r) begin
      cover (rsp_valid && rsp_delay == '1);
      cover (rsp_valid && i_cfg.enable && rsp_delay == '0 && rsp_tag != '0);
      cover (rsp_valid && expect_valid_r[CODE_LATENCY-2]);
    end
  end

endmodule
