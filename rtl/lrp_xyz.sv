module lrp_xyz
  import lrp_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  ctx_t       [CONTEXTS-1:0] i_ctx,
    // item stream from lrp_coinc
    input  logic                      i_valid,
    input  coinc_rec_t                i_item,
    // item stream towards lrp_dma, XYZ_LATENCY cycles later
    output logic                      o_valid,
    output xyz_rec_t                  o_item,
    // angle table load from lrp_dma
    input  logic                      i_load_start,
    input  logic                      i_wr_valid,
    input  angle_wr_t                 i_wr,
    input  logic                      i_load_done,
    // ANGLE_STATUS
    output logic                      o_active_valid,
    output logic                      o_shadow_ready,
    output logic       [ SWAPS_W-1:0] o_swaps
);

  localparam int ROTATE_LATENCY = CORDIC_STEPS + 1;
  localparam int VALUE_W = XYZ_RANGE_W + CORDIC_FRAC;
  localparam int PRODUCT_STAGES = 6;
  // input, table read, operands, two rotations, products and output
  localparam int BUILT_LATENCY = 3 + 2 * ROTATE_LATENCY + PRODUCT_STAGES + 1;
  localparam int PAD_STAGES = XYZ_LATENCY - BUILT_LATENCY;
  localparam int ROW_W = $clog2(ANGLE_ROWS);
  localparam int AXES = 3;
  localparam int HALF_W = CORDIC_W / 2;
  localparam int SIDE_DELAY = XYZ_LATENCY - 3;
  localparam int SIDE_DEPTH = 64;
  localparam logic signed [XYZ_RANGE_W-1:0] RANGE_MAX = {1'b0, {(XYZ_RANGE_W - 1) {1'b1}}};
  localparam logic signed [XYZ_RANGE_W-1:0] RANGE_MIN = {1'b1, {(XYZ_RANGE_W - 1) {1'b0}}};

  if (PAD_STAGES < 0) begin : g_bad_latency
    $error("lrp_xyz: the pipeline needs %0d cycles, more than XYZ_LATENCY", BUILT_LATENCY);
  end

  typedef logic signed [CORDIC_W-1:0] coord_t;

  typedef struct packed {
    logic signed [ANGLE_W-1:0] azimuth;
    logic signed [ANGLE_W-1:0] elevation;
  } row_t;

  // fields that wait beside the arithmetic
  typedef struct packed {
    coinc_rec_t item;
    logic xyz_on;
    logic [ANGLE_W-1:0] alpha;
    logic [SWAPS_W-1:0] swaps;
    logic coords;
  } side_t;

  localparam int SIDE_W = $bits(side_t);
  localparam int SIDE_ADDR_W = $clog2(SIDE_DEPTH);

  // table state and the swap at the first item of a point
  logic               active_r;
  logic               active_valid_r;
  logic               shadow_ready_r;
  logic [SWAPS_W-1:0] swaps_r;
  logic               chan0_r;
  logic               point_first;
  logic               swap;

  assign point_first = i_valid && i_item.rec.chan == '0 && !chan0_r;
  assign swap        = point_first && shadow_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      active_valid_r <= 1'b0;
      shadow_ready_r <= 1'b0;
      swaps_r        <= '0;
      chan0_r        <= 1'b0;
    end else begin
      if (i_valid) begin
        chan0_r <= i_item.rec.chan == '0;
      end
      if (swap) begin
        active_r       <= !active_r;
        active_valid_r <= 1'b1;
        swaps_r        <= swaps_r + 1'b1;
      end
      if (swap || i_load_start) begin
        shadow_ready_r <= 1'b0;
      end else if (i_load_done) begin
        shadow_ready_r <= 1'b1;
      end
    end
  end

  assign o_active_valid = active_valid_r;
  assign o_shadow_ready = shadow_ready_r;
  assign o_swaps        = swaps_r;

  // input register
  logic       in_valid_r;
  coinc_rec_t in_item_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_item_r <= i_item;
  end

  // table copies, the shadow written by loads
  logic [ROW_W-1:0] in_row;
  row_t             copy_row[2];

  assign in_row = in_item_r.rec.chan[ROW_W-1:0];

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    row_t rows_r[ANGLE_ROWS];

    always_ff @(posedge i_clk) begin
      if (i_wr_valid && active_r != 1'(copy)) begin
        rows_r[i_wr.addr] <= i_wr.data;
      end
    end

    assign copy_row[copy] = rows_r[in_row];
  end

  // table read and range saturation; the state registers already hold the item's swap decision
  logic                                in_xyz;
  logic        [          ANGLE_W-1:0] in_alpha;
  logic                                in_coords;
  logic signed [      XYZ_RANGE_W-1:0] in_range;
  row_t                                in_angles;
  logic        [RANGE_W-XYZ_RANGE_W:0] in_range_top;

  assign in_xyz       = i_ctx[in_item_r.rec.ctx].cfg.xyz;
  assign in_alpha     = i_ctx[in_item_r.rec.ctx].alpha;
  assign in_coords    = in_xyz && active_valid_r && in_item_r.rec.has_echo;
  assign in_angles    = copy_row[active_r];
  assign in_range_top = in_item_r.rec.range16[RANGE_W-1:XYZ_RANGE_W-1];

  always_comb begin
    if (in_range_top == '0 || in_range_top == '1) begin
      in_range = in_item_r.rec.range16[XYZ_RANGE_W-1:0];
    end else if (in_item_r.rec.range16[RANGE_W-1]) begin
      in_range = RANGE_MIN;
    end else begin
      in_range = RANGE_MAX;
    end
  end

  // items without coordinates rotate zero, so no unloaded row reaches the arithmetic
  logic                          read_valid_r;
  logic signed [XYZ_RANGE_W-1:0] read_range_r;
  row_t                          read_angles_r;
  logic        [    ANGLE_W-1:0] read_alpha_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_range_r  <= in_coords ? in_range : '0;
    read_angles_r <= in_coords ? in_angles : '0;
    read_alpha_r  <= in_coords ? in_alpha : '0;
  end

  // side fields
  side_t side_in;
  side_t side_out;
  logic  side_read;

  always_comb begin
    side_in = '{item: in_item_r, xyz_on: in_xyz, alpha: in_alpha, swaps: swaps_r, coords: in_coords};
    side_in.item.rec.flags.no_angle = in_xyz && !active_valid_r;
  end

  // The side fields of an item are written at the input register and read SIDE_DELAY cycles later, a cycle
  // before the output register takes them. The pointer steps in every cycle, so gaps cannot skew the two.
  logic [SIDE_ADDR_W-1:0] side_write_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_write_ptr_r <= '0;
    end else begin
      side_write_ptr_r <= side_write_ptr_r + 1'b1;
    end
  end

  lrp_ram_2p #(
      .DEPTH(SIDE_DEPTH),
      .WIDTH(SIDE_W)
  ) u_side (
      .i_clk  (i_clk),
      .i_we   (in_valid_r),
      .i_waddr(side_write_ptr_r),
      .i_wdata(side_in),
      .i_re   (side_read),
      .i_raddr(side_write_ptr_r - SIDE_ADDR_W'(SIDE_DELAY)),
      .o_rdata(side_out)
  );

  // operands, with az and the padding to XYZ_LATENCY
  logic                      op_valid_r[PAD_STAGES+1];
  logic signed [VALUE_W-1:0] op_value_r[PAD_STAGES+1];
  logic        [ANGLE_W-1:0] op_az_r   [PAD_STAGES+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage <= PAD_STAGES; stage++) begin
        op_valid_r[stage] <= 1'b0;
      end
    end else begin
      op_valid_r[0] <= read_valid_r;
      for (int stage = 1; stage <= PAD_STAGES; stage++) begin
        op_valid_r[stage] <= op_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    op_value_r[0] <= {read_range_r, CORDIC_FRAC'(0)};
    op_az_r[0]    <= read_alpha_r + read_angles_r.azimuth;
    for (int stage = 1; stage <= PAD_STAGES; stage++) begin
      op_value_r[stage] <= op_value_r[stage-1];
      op_az_r[stage]    <= op_az_r[stage-1];
    end
  end

  // each rotation takes its angle a cycle before its value
  logic [ANGLE_W-1:0] tilt_angle;

  if (PAD_STAGES == 0) begin : g_elev_now
    assign tilt_angle = read_angles_r.elevation;
  end else begin : g_elev_wait
    logic [ANGLE_W-1:0] elev_r[PAD_STAGES];

    always_ff @(posedge i_clk) begin
      elev_r[0] <= read_angles_r.elevation;
      for (int stage = 1; stage < PAD_STAGES; stage++) begin
        elev_r[stage] <= elev_r[stage-1];
      end
    end

    assign tilt_angle = elev_r[PAD_STAGES-1];
  end

  // rotation by the elevation, (P, Z) from r 2^8
  logic   tilt_valid;
  coord_t tilt_p;
  coord_t tilt_z;

  lrp_cordic #(
      .VALUE_W(VALUE_W)
  ) u_tilt (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(op_valid_r[PAD_STAGES]),
      .i_value(op_value_r[PAD_STAGES]),
      .i_angle(tilt_angle),
      .o_valid(tilt_valid),
      .o_x    (tilt_p),
      .o_y    (tilt_z)
  );

  // az waits for the second rotation
  logic [ANGLE_W-1:0] az_wait_r[ROTATE_LATENCY-1];

  always_ff @(posedge i_clk) begin
    az_wait_r[0] <= op_az_r[PAD_STAGES];
    for (int stage = 1; stage < ROTATE_LATENCY - 1; stage++) begin
      az_wait_r[stage] <= az_wait_r[stage-1];
    end
  end

  // rotation of P by az, (X, Y)
  logic   turn_valid;
  coord_t turn_x;
  coord_t turn_y;

  lrp_cordic #(
      .VALUE_W(CORDIC_W)
  ) u_turn (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tilt_valid),
      .i_value(tilt_p),
      .i_angle(az_wait_r[ROTATE_LATENCY-2]),
      .o_valid(turn_valid),
      .o_x    (turn_x),
      .o_y    (turn_y)
  );

  // gain, (v G + 2^38) >> 39
  logic        [PRODUCT_STAGES-1:0] product_valid_r;
  coord_t                           axis_in         [AXES];
  logic signed [         XYZ_W-1:0] axis_product    [AXES];
  logic signed [         XYZ_W-1:0] axis_out        [AXES];

  // z is scaled right after the first rotation and waits as its product
  assign axis_in[0] = turn_x;
  assign axis_in[1] = turn_y;
  assign axis_in[2] = tilt_z;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      product_valid_r <= '0;
    end else begin
      product_valid_r <= {product_valid_r[PRODUCT_STAGES-2:0], turn_valid};
    end
  end

  // With v = vh 2^16 + vl and G = gh 2^16 + gl, the sum is 2^32 A + 2^16 B + (vl gl mod 2^16), where
  // A = vh gh + floor(vh gl / 2^16) + floor(vl gh / 2^16) + 2^6 and B gathers the lower halves of
  // vh gl and vl gh and the upper half of vl gl. The result is (A + floor(B / 2^16)) >> 7, and
  // A is formed as 2^16 H + L so that no sum is wider than 18 bits.
  for (genvar axis = 0; axis < AXES; axis++) begin : g_axis
    localparam logic [CORDIC_W-1:0] GAIN = CORDIC_W'(axis == AXES - 1 ? XYZ_GAIN1 : XYZ_GAIN2);
    localparam int ROUND_SHIFT = XYZ_GAIN_SHIFT - CORDIC_W;
    localparam logic [HALF_W-1:0] ROUND = 1 << (ROUND_SHIFT - 1);
    localparam int COLUMN_W = HALF_W + 2;
    localparam int NIBBLE_W = 4;
    localparam int BYTE_W = 2 * NIBBLE_W;
    localparam int NIBBLES = HALF_W / NIBBLE_W;
    localparam int NIBBLE_PART_W = HALF_W + NIBBLE_W;
    localparam int BYTE_PART_W = HALF_W + BYTE_W;

    logic signed [HALF_W:0] value_high;
    logic signed [HALF_W:0] value_low;

    assign value_high = {axis_in[axis][CORDIC_W-1], axis_in[axis][CORDIC_W-1:HALF_W]};
    assign value_low  = {1'b0, axis_in[axis][HALF_W-1:0]};

    // each 16-bit half of the value by each nibble of both halves of the gain
    logic signed [NIBBLE_PART_W-1:0] high_nibble_r[2][NIBBLES];
    logic        [NIBBLE_PART_W-1:0] low_nibble_r [2][NIBBLES];

    always_ff @(posedge i_clk) begin
      for (int half = 0; half < 2; half++) begin
        for (int nibble = 0; nibble < NIBBLES; nibble++) begin
          high_nibble_r[half][nibble] <= NIBBLE_PART_W'(value_high * $signed(
              {1'b0, GAIN[half*HALF_W+nibble*NIBBLE_W+:NIBBLE_W]}
          ));
          low_nibble_r[half][nibble] <= NIBBLE_PART_W'(value_low * $signed(
              {1'b0, GAIN[half*HALF_W+nibble*NIBBLE_W+:NIBBLE_W]}
          ));
        end
      end
    end

    // products with the gain bytes, by sums of 20 bits above the lowest nibble
    logic signed [BYTE_PART_W-1:0] high_byte_r[2][2];
    logic        [BYTE_PART_W-1:0] low_byte_r [2][2];

    always_ff @(posedge i_clk) begin
      for (int half = 0; half < 2; half++) begin
        for (int byte_index = 0; byte_index < 2; byte_index++) begin
          high_byte_r[half][byte_index] <= {
            high_nibble_r[half][2*byte_index+1] + (high_nibble_r[half][2*byte_index] >>> NIBBLE_W),
            high_nibble_r[half][2*byte_index][NIBBLE_W-1:0]
          };
          low_byte_r[half][byte_index] <= {
            low_nibble_r[half][2*byte_index+1] + (low_nibble_r[half][2*byte_index] >> NIBBLE_W),
            low_nibble_r[half][2*byte_index][NIBBLE_W-1:0]
          };
        end
      end
    end

    // the four products of the halves, by sums of 24 bits above the lowest byte
    logic signed [CORDIC_W-1:0] high_high_r;
    logic signed [CORDIC_W-1:0] high_low_r;
    logic        [CORDIC_W-1:0] low_high_r;
    logic        [  HALF_W-1:0] low_low_r;

    always_ff @(posedge i_clk) begin
      high_high_r <= {high_byte_r[1][1] + (high_byte_r[1][0] >>> BYTE_W), high_byte_r[1][0][BYTE_W-1:0]};
      high_low_r  <= {high_byte_r[0][1] + (high_byte_r[0][0] >>> BYTE_W), high_byte_r[0][0][BYTE_W-1:0]};
      low_high_r  <= {low_byte_r[1][1] + (low_byte_r[1][0] >> BYTE_W), low_byte_r[1][0][BYTE_W-1:0]};
      low_low_r   <= HALF_W'((low_byte_r[0][1] + (low_byte_r[0][0] >> BYTE_W)) >> BYTE_W);
    end

    // columns: carry of B, and L without it
    logic        [COLUMN_W-1:0] l_pair_r;
    logic        [  HALF_W-1:0] l_rest_r;
    logic        [         1:0] b_carry_r;
    logic signed [  HALF_W-1:0] h_r;

    always_ff @(posedge i_clk) begin
      b_carry_r <= 2'((COLUMN_W'(high_low_r[HALF_W-1:0]) + COLUMN_W'(low_high_r[HALF_W-1:0])
          + COLUMN_W'(low_low_r)) >> HALF_W);
      l_pair_r <= COLUMN_W'(high_high_r[HALF_W-1:0]) + COLUMN_W'(low_high_r[CORDIC_W-1:HALF_W]) + COLUMN_W'(ROUND);
      l_rest_r <= high_low_r[CORDIC_W-1:HALF_W];
      h_r <= high_high_r[CORDIC_W-1:HALF_W] - HALF_W'(high_low_r[CORDIC_W-1]);
    end

    // L with the carry of B, of which the bits below 2^7 drop out
    localparam int KEPT_W = COLUMN_W - ROUND_SHIFT;

    logic        [KEPT_W-1:0] l_kept_r;
    logic signed [HALF_W-1:0] h_last_r;

    always_ff @(posedge i_clk) begin
      l_kept_r <= KEPT_W'((l_pair_r + COLUMN_W'(l_rest_r) + COLUMN_W'(b_carry_r)) >> ROUND_SHIFT);
      h_last_r <= h_r;
    end

    // floor of the sum over 2^39
    localparam int CARRY_W = COLUMN_W - HALF_W;

    logic signed [ HALF_W:0] upper;
    logic signed [XYZ_W-1:0] result_r;

    assign upper = (HALF_W + 1)'(h_last_r) + (HALF_W + 1)'(l_kept_r[KEPT_W-1-:CARRY_W]);

    always_ff @(posedge i_clk) begin
      result_r <= XYZ_W'($signed({upper, l_kept_r[KEPT_W-CARRY_W-1:0]}));
    end

    assign axis_product[axis] = result_r;
  end

  // z waits for the second rotation
  logic signed [XYZ_W-1:0] z_wait_r[ROTATE_LATENCY];

  always_ff @(posedge i_clk) begin
    z_wait_r[0] <= axis_product[2];
    for (int stage = 1; stage < ROTATE_LATENCY; stage++) begin
      z_wait_r[stage] <= z_wait_r[stage-1];
    end
  end

  assign axis_out[0] = axis_product[0];
  assign axis_out[1] = axis_product[1];
  assign axis_out[2] = z_wait_r[ROTATE_LATENCY-1];

  // output
  assign side_read   = product_valid_r[PRODUCT_STAGES-2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= product_valid_r[PRODUCT_STAGES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    o_item.item   <= side_out.item;
    o_item.xyz_on <= side_out.xyz_on;
    o_item.alpha  <= side_out.alpha;
    o_item.swaps  <= side_out.swaps;
    o_item.x      <= side_out.coords ? axis_out[0] : '0;
    o_item.y      <= side_out.coords ? axis_out[1] : '0;
    o_item.z      <= side_out.coords ? axis_out[2] : '0;
  end

  if (SIDE_DELAY >= SIDE_DEPTH) begin : g_bad_side_depth
    $error("lrp_xyz: the side queue of %0d words cannot delay by %0d cycles", SIDE_DEPTH, SIDE_DELAY);
  end

`ifndef SYNTHESIS
  localparam logic signed [XYZ_W-1:0] COORD_LIMIT = 1 << (XYZ_RANGE_W - 1);

  // the valid bits as XYZ_LATENCY says they must be, and the rows of the load that runs
  logic [XYZ_LATENCY-1:0] sent_r;
  logic                   load_open_r;
  logic [        ROW_W:0] load_rows_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r      <= '0;
      load_open_r <= 1'b0;
      load_rows_r <= '0;
    end else begin
      sent_r <= {sent_r[XYZ_LATENCY-2:0], i_valid};
      if (i_load_start) begin
        load_open_r <= 1'b1;
        load_rows_r <= '0;
      end else begin
        if (i_wr_valid) begin
          load_rows_r <= load_rows_r + 1'b1;
        end
        if (i_load_done) begin
          load_open_r <= 1'b0;
        end
      end
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) sent_r[XYZ_LATENCY-1] |-> o_valid);

  a_no_extra_output :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_valid |-> sent_r[XYZ_LATENCY-1]);

  a_no_output_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);

  a_receive_channel :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_valid |-> i_item.rec.chan < CH_W'(RX_CHANNELS));

  a_input_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_valid, i_load_start, i_wr_valid, i_load_done}
  ));

  a_word_in_load :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_wr_valid |-> load_open_r);

  a_rows_in_order :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_wr_valid |-> load_rows_r < (ROW_W + 1)'(ANGLE_ROWS) && i_wr.addr == load_rows_r[ROW_W-1:0]);

  a_start_apart_from_done :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(i_load_start && i_load_done));

  a_done_after_every_row :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_load_done |-> load_open_r && load_rows_r + (ROW_W + 1)'(i_wr_valid) == (ROW_W + 1)'(ANGLE_ROWS));

  // a ready shadow is never written, so a swap never takes a copy in the middle of a load
  a_ready_shadow_kept :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_wr_valid |-> !shadow_ready_r);

  a_swap_only_when_ready :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) swap |-> shadow_ready_r && !i_load_done);

  // a read of the side queue for every item that entered SIDE_DELAY cycles before, and for no other
  a_side_read_per_item :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) side_read == sent_r[SIDE_DELAY]);

  a_status_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {o_valid, o_active_valid, o_shadow_ready, o_swaps}
  ));

  a_output_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_valid |-> !$isunknown(
      {o_item.xyz_on, o_item.alpha, o_item.swaps, o_item.x, o_item.y, o_item.z, o_item.item.rec.flags}
  ));

  a_no_angle_with_xyz :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_valid && o_item.item.rec.flags.no_angle |-> o_item.xyz_on && o_item.swaps == '0);

  a_coords_bounded :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) o_valid |->
      o_item.x >= -COORD_LIMIT && o_item.x <= COORD_LIMIT && o_item.y >= -COORD_LIMIT &&
      o_item.y <= COORD_LIMIT && o_item.z >= -COORD_LIMIT && o_item.z <= COORD_LIMIT);
`endif

endmodule
