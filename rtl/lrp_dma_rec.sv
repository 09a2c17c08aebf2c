module lrp_dma_rec
  import lrp_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  ctx_t     [  CONTEXTS-1:0] i_ctx,
    input  logic                      i_item_valid,
    input  xyz_rec_t                  i_item,
    input  logic                      i_item_discard,
    input  logic     [AXI_ADDR_W-1:0] i_item_base,
    input  logic                      i_discard_all,
    output logic                      o_head_valid,
    output logic                      o_head_discard,
    output logic                      o_head_point_end,
    output logic     [     CTX_W-1:0] o_head_ctx,
    output logic                      o_head_long,
    output logic     [AXI_ADDR_W-1:0] o_head_addr,
    input  logic                      i_half,
    input  logic     [           1:0] i_beat,
    output logic     [AXI_DATA_W-1:0] o_beat_data,
    input  logic                      i_head_free
);

  // one slot per record credit of the merge
  localparam int unsigned SLOTS_N = COINC_SLOTS;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS_N);
  localparam logic [CH_W-1:0] LAST_CHAN = CH_W'(RX_CHANNELS - 1);

  typedef struct packed {
    logic signed [RANGE_W-1:0] range16;
    logic pass;
    logic [SUPPORT_W-1:0] support;
    logic [TIME_W-1:0] time16;
    logic [SIG_W-1:0] sig;
    logic [WIDTH_W-1:0] width;
  } rec_echo_t;

  // coordinate slot of a long record, X in the low word
  typedef struct packed {
    logic [6:0] zero;
    logic no_angle;
    logic [SWAPS_W-1:0] swaps;
    logic [ANGLE_W-1:0] alpha;
    logic signed [XYZ_W-1:0] z;
    logic signed [XYZ_W-1:0] y;
    logic signed [XYZ_W-1:0] x;
  } rec_coord_t;

  typedef struct packed {
    logic discard;
    logic point_end;
    logic [CTX_W-1:0] ctx;
    logic is_long;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_ADDR_W-1:0] addr_upper;
    logic [POINT_W-1:0] point;
    logic [TEMP_W-1:0] temp;
    rec_flags_t flags;
    logic [CH_W-1:0] chan;
    logic [2:0] count;
    logic [15:0] bg;
    logic [7:0] ref_missing;
    logic [7:0] ref_double;
  } rec_head_t;

  // item stage, with the buffer base and the context fields of its cycle
  logic                      item_valid_r;
  xyz_rec_t                  item_r;
  logic                      item_long_r;
  logic                      item_discard_r;
  logic     [AXI_ADDR_W-1:0] item_base_r;
  logic     [   POINT_W-1:0] item_point_r;
  logic     [    TEMP_W-1:0] item_temp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_valid_r <= 1'b0;
    end else begin
      item_valid_r <= i_item_valid;
    end
  end

  // a halt in the entry cycle discards the staged item as it would a held one
  always_ff @(posedge i_clk) begin
    item_r         <= i_item;
    item_long_r    <= i_ctx[i_item.item.rec.ctx].cfg.xyz;
    item_discard_r <= i_item_discard || i_discard_all;
    item_base_r    <= i_item_base;
    item_point_r   <= i_ctx[i_item.item.rec.ctx].point;
    item_temp_r    <= i_ctx[i_item.item.rec.ctx].temp;
  end

  // slot state
  logic       [   SLOTS_N-1:0]                 full_r;
  logic       [   SLOTS_N-1:0]                 full_nxt;
  logic                                        started_r;
  logic                                        started_nxt;
  logic       [SLOT_IDX_W-1:0]                 fill_slot_r;
  logic       [SLOT_IDX_W-1:0]                 fill_slot_nxt;
  logic       [SLOT_IDX_W-1:0]                 head_slot_r;
  logic       [SLOT_IDX_W-1:0]                 head_slot_nxt;
  rec_head_t  [   SLOTS_N-1:0]                 head_r;
  rec_head_t  [   SLOTS_N-1:0]                 head_nxt;
  rec_echo_t  [   SLOTS_N-1:0][MAX_ECHOES-1:0] echo_r;
  rec_echo_t  [   SLOTS_N-1:0][MAX_ECHOES-1:0] echo_nxt;
  rec_coord_t [   SLOTS_N-1:0][MAX_ECHOES-1:0] coord_r;
  rec_coord_t [   SLOTS_N-1:0][MAX_ECHOES-1:0] coord_nxt;

  // item into the slot being filled
  rec_flags_t                                  fill_flags;
  logic                                        fill_discard;
  logic       [           2:0]                 fill_count;
  rec_flags_t                                  item_flags;
  rec_echo_t                                   item_echo;
  rec_coord_t                                  item_coord;
  coinc_rec_t                                  item;

  assign item = item_r.item;

  assign fill_flags = head_r[fill_slot_r].flags;
  assign fill_discard = head_r[fill_slot_r].discard;
  assign fill_count = started_r ? head_r[fill_slot_r].count : 3'd0;

  // NO_ANGLE only in long records
  always_comb begin
    item_flags = item.rec.flags;
    item_flags.no_angle = item.rec.flags.no_angle && item_long_r;
  end

  // support and pass go into TIME only while the point's filter is on
  assign item_echo.range16 = item.rec.range16;
  assign item_echo.pass = item.coinc_on && item.pass;
  assign item_echo.support = item.coinc_on ? item.support : '0;
  assign item_echo.time16 = item.rec.time16;
  assign item_echo.sig = item.rec.sig;
  assign item_echo.width = item.rec.width;

  // without a valid table only the scan angle is reported
  always_comb begin
    item_coord = '0;
    item_coord.no_angle = item.rec.flags.no_angle;
    item_coord.alpha = item_r.alpha;
    if (!item.rec.flags.no_angle) begin
      item_coord.swaps = item_r.swaps;
      item_coord.z = item_r.z;
      item_coord.y = item_r.y;
      item_coord.x = item_r.x;
    end
  end

  always_comb begin
    full_nxt      = full_r;
    started_nxt   = started_r;
    fill_slot_nxt = fill_slot_r;
    head_slot_nxt = head_slot_r;
    head_nxt      = head_r;
    echo_nxt      = echo_r;
    coord_nxt     = coord_r;

    // assembly
    if (item_valid_r) begin
      started_nxt = 1'b1;
      if (!started_r) begin
        head_nxt[fill_slot_r].flags   = item_flags;
        head_nxt[fill_slot_r].discard = item_discard_r;
        head_nxt[fill_slot_r].count   = 3'd0;
      end else begin
        head_nxt[fill_slot_r].flags   = fill_flags | item_flags;
        head_nxt[fill_slot_r].discard = fill_discard | item_discard_r;
      end

      if (item.rec.has_echo && fill_count < 3'(MAX_ECHOES)) begin
        echo_nxt[fill_slot_r][fill_count[1:0]] = item_echo;
        coord_nxt[fill_slot_r][fill_count[1:0]] = item_coord;
        head_nxt[fill_slot_r].count = fill_count + 3'd1;
      end

      if (item.rec.last) begin
        head_nxt[fill_slot_r].point_end = item.rec.chan == LAST_CHAN;
        head_nxt[fill_slot_r].ctx = item.rec.ctx;
        head_nxt[fill_slot_r].is_long = item_long_r;
        if (item_long_r) begin
          head_nxt[fill_slot_r].addr = item_base_r + {18'h00000, item.rec.chan, 7'b0000000};
        end else begin
          head_nxt[fill_slot_r].addr = item_base_r + {19'h00000, item.rec.chan, 6'b000000};
        end
        head_nxt[fill_slot_r].addr_upper = item_base_r + {18'h00000, item.rec.chan, 7'b1000000};
        head_nxt[fill_slot_r].point = item_point_r;
        head_nxt[fill_slot_r].temp = item_temp_r;
        head_nxt[fill_slot_r].chan = item.rec.chan;
        head_nxt[fill_slot_r].bg = item.rec.bsum[BSUM_W-1-:16];
        head_nxt[fill_slot_r].ref_missing = item.rec.ref_missing;
        head_nxt[fill_slot_r].ref_double = item.rec.ref_double;
        full_nxt[fill_slot_r] = 1'b1;
        started_nxt = 1'b0;
        fill_slot_nxt = fill_slot_r + 1'b1;
      end
    end

    // drain
    if (i_head_free) begin
      full_nxt[head_slot_r] = 1'b0;
      head_slot_nxt = head_slot_r + 1'b1;
    end

    // a halt discards every record held or in assembly
    if (i_discard_all) begin
      for (int slot = 0; slot < SLOTS_N; slot++) begin
        head_nxt[slot].discard = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r      <= '0;
      started_r   <= 1'b0;
      fill_slot_r <= '0;
      head_slot_r <= '0;
    end else begin
      full_r      <= full_nxt;
      started_r   <= started_nxt;
      fill_slot_r <= fill_slot_nxt;
      head_slot_r <= head_slot_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    head_r  <= head_nxt;
    echo_r  <= echo_nxt;
    coord_r <= coord_nxt;
  end

  // head slot towards the write channel
  rec_head_t                            out_head;
  logic      [RECORD_BYTES*8-1:0]       out_record;
  rec_echo_t [    MAX_ECHOES-1:0]       out_echo;
  logic      [    MAX_ECHOES-1:0][31:0] out_time;

  assign out_head         = head_r[head_slot_r];
  assign o_head_valid     = full_r[head_slot_r];
  assign o_head_discard   = out_head.discard;
  assign o_head_point_end = out_head.point_end;
  assign o_head_ctx       = out_head.ctx;
  assign o_head_long      = out_head.is_long;
  assign o_head_addr      = i_half ? out_head.addr_upper : out_head.addr;

  always_comb begin
    for (int idx = 0; idx < MAX_ECHOES; idx++) begin
      if (3'(idx) < out_head.count) begin
        out_echo[idx] = echo_r[head_slot_r][idx];
      end else begin
        out_echo[idx] = '0;
      end
    end
  end

  // The fine-shot count and ZOOM_SHORT are read from the context as the record leaves. They are
  // set at the close, and the context stays in use until the point's write-back.
  rec_flags_t out_flags;
  logic [15:0] out_fine;

  always_comb begin
    out_flags = out_head.flags;
    out_fine  = '0;
    if (i_ctx[out_head.ctx].cfg.zoom) begin
      out_flags.zoom_short = out_head.flags.zoom_short || i_ctx[out_head.ctx].zoom_short;
      out_fine = 16'(i_ctx[out_head.ctx].n_fine);
    end
  end

  // TIME words
  always_comb begin
    out_time = '0;
    for (int idx = 0; idx < MAX_ECHOES; idx++) begin
      out_time[idx][TIME_W-1:0] = out_echo[idx].time16;
      out_time[idx][TIME_SUPPORT_LSB+:SUPPORT_W] = out_echo[idx].support;
      out_time[idx][TIME_PASS_BIT] = out_echo[idx].pass;
    end
  end

  // record layout, byte 0 in bits 7:0
  always_comb begin
    out_record = '0;
    out_record[31:0] = out_head.point;
    out_record[47:32] = out_flags[15:0];
    out_record[55:48] = {1'b0, out_head.chan};
    out_record[63:56] = {3'b000, out_flags.cal_ecc, out_flags.hist_ecc, out_head.count};
    out_record[79:64] = {4'b0000, out_head.temp};
    out_record[95:80] = out_head.bg;
    out_record[103:96] = out_head.ref_missing;
    out_record[111:104] = out_head.ref_double;
    out_record[127:112] = out_fine;
    for (int idx = 0; idx < MAX_ECHOES; idx++) begin
      out_record[128+96*idx+:32] = out_echo[idx].range16;
      out_record[160+96*idx+:32] = out_time[idx];
      out_record[192+96*idx+:16] = out_echo[idx].sig;
      out_record[208+96*idx+:16] = out_echo[idx].width;
    end
  end

  // coordinate slots of the upper half, beat k holding echo slot k
  rec_coord_t out_coord;

  always_comb begin
    out_coord = '0;
    if (3'(i_beat) < out_head.count) begin
      out_coord = coord_r[head_slot_r][i_beat];
    end
  end

  assign o_beat_data = i_half ? out_coord : out_record[AXI_DATA_W*i_beat+:AXI_DATA_W];

  // lint waiver: the transform bit is read from the context instead
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = item_r.xyz_on;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // the upstream credit count keeps a free slot for every record it starts
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) item_valid_r |-> !full_r[fill_slot_r]);

  a_free_only_full :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_head_free |-> full_r[head_slot_r]);

  a_item_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(i_item_valid));

  a_upper_half_long :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_half && o_head_valid |-> out_head.is_long);
`endif

endmodule
