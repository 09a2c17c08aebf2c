module lrp_ingress_merge
  import lrp_pkg::*;
(
    input  logic [EV_LANES-1:0]               i_acc,
    input  logic [EV_LANES-1:0][EV_LANES-1:0] i_same,
    input  logic [EV_LANES-1:0][  BANK_W-1:0] i_bank,
    input  logic [EV_LANES-1:0][  SLOT_W-1:0] i_slot,
    input  logic [EV_LANES-1:0][   BIN_W-1:0] i_bin,
    input  logic [EV_LANES-1:0][   RES_W-1:0] i_res,
    input  logic                              i_buf,
    output logic [   BANKS-1:0][EV_LANES-1:0] o_upd_valid,
    output upd_t [   BANKS-1:0][EV_LANES-1:0] o_upd
);

  localparam int unsigned RANK_W = LANE_W;

  // group leaders: first lane of each (channel, bin)
  logic [EV_LANES-1:0] leader;

  always_comb begin
    for (int j = 0; j < EV_LANES; j++) begin
      leader[j] = i_acc[j];
      for (int i = 0; i < j; i++) begin
        if (i_same[i][j]) begin
          leader[j] = 1'b0;
        end
      end
    end
  end

  // hits and residuals of each group in lane order
  logic [EV_LANES-1:0][  HITS_W-1:0]            hits;
  logic [EV_LANES-1:0][EV_LANES-1:0][RES_W-1:0] res;

  always_comb begin
    for (int i = 0; i < EV_LANES; i++) begin
      logic [HITS_W-1:0] position;
      position = HITS_W'(1);
      res[i] = '0;
      res[i][0] = i_res[i];
      for (int j = i + 1; j < EV_LANES; j++) begin
        if (i_same[i][j]) begin
          res[i][position[LANE_W-1:0]] = i_res[j];
          position = position + HITS_W'(1);
        end
      end
      hits[i] = position;
    end
  end

  // push slot of each leader within its bank
  logic [EV_LANES-1:0][RANK_W-1:0] rank;

  always_comb begin
    for (int j = 0; j < EV_LANES; j++) begin
      rank[j] = '0;
      for (int i = 0; i < j; i++) begin
        if (leader[i] && i_bank[i] == i_bank[j]) begin
          rank[j] = rank[j] + RANK_W'(1);
        end
      end
    end
  end

  // slot steering
  always_comb begin
    o_upd_valid = '0;
    o_upd = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < EV_LANES; s++) begin
        for (int j = 0; j < EV_LANES; j++) begin
          if (leader[j] && i_bank[j] == BANK_W'(b) && rank[j] == RANK_W'(s)) begin
            o_upd_valid[b][s] = 1'b1;
            o_upd[b][s].buf_sel = i_buf;
            o_upd[b][s].slot = i_slot[j];
            o_upd[b][s].bin = i_bin[j];
            o_upd[b][s].hits = hits[j];
            o_upd[b][s].res = res[j];
          end
        end
      end
    end
  end

endmodule
