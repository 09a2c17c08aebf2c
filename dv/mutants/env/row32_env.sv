// Pushes beyond the room are illegal, so the clamp passes every legal push
// vector unchanged and replaces an illegal one by its legal first part.
module row32_env
  import lrp_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic [             EV_LANES-1:0] i_push,
    input  upd_t [             EV_LANES-1:0] i_data,
    input  logic                             i_pop,
    output upd_t                             o_data,
    output logic                             o_empty,
    output logic [$clog2(BANK_FIFO_DEPTH):0] o_level
);

  localparam int ROOM_W = $clog2(BANK_FIFO_DEPTH) + 1;

  logic [  ROOM_W-1:0] room;
  logic [EV_LANES-1:0] legal_push;

  // writer rule: at most the room is pushed
  always_comb begin
    logic [ROOM_W-1:0] kept;
    room = ROOM_W'(BANK_FIFO_DEPTH) - o_level;
    kept = '0;
    for (int lane = 0; lane < EV_LANES; lane++) begin
      legal_push[lane] = i_push[lane] && kept < room;
      if (legal_push[lane]) begin
        kept = kept + 1'b1;
      end
    end
  end

  lrp_hist_fifo #(
      .WIDTH ($bits(upd_t)),
      .DEPTH (BANK_FIFO_DEPTH),
      .PUSHES(EV_LANES)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (legal_push),
      .i_data (i_data),
      .i_pop  (i_pop),
      .o_data (o_data),
      .o_empty(o_empty),
      .o_level(o_level)
  );

endmodule
