module lrp_regs_ecc
  import lrp_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic          [ APB_ADDR_W-1:0] i_addr,
    // the registers take bits 11:0 of a write
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic          [           31:0] i_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            i_write,
    output logic                            o_hit,
    output logic          [           31:0] o_rdata,
    output logic                            o_illegal,
    input  ecc_ev_t       [ECC_CLASSES-1:0] i_ev,
    input  ecc_inj_done_t [ECC_CLASSES-1:0] i_inj_done,
    output ecc_cfg_t                        o_cfg,
    output ecc_inj_t                        o_inj,
    output logic                            o_evt_ce,
    output logic                            o_evt_ue
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned CLASS_W = 2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam ecc_cfg_t ECC_CFG_RESET = '{
      table_scrub: 1'b1,
      hist_scrub: 1'b1,
      interval: ECC_INTERVAL_W'(6)
  };

  // code word bits of a class
  function automatic logic [ECC_BIT_W-1:0] code_bits(input logic [CLASS_W-1:0] cls);
    case (cls)
      ECC_TABLE: return ECC_BIT_W'(39);
      ECC_COEF:  return ECC_BIT_W'(27);
      default:   return ECC_BIT_W'(31);
    endcase
  endfunction

  // register state
  ecc_cfg_t cfg_r;
  logic [2*ECC_CLASSES-1:0] status_r;
  logic [ECC_CLASSES-1:0][COUNT_W-1:0] ce_count_r;
  logic [ECC_CLASSES-1:0][COUNT_W-1:0] ue_count_r;
  logic log_valid_r;
  logic [CLASS_W-1:0] log_class_r;
  logic [ECC_INST_W-1:0] log_inst_r;
  logic [ECC_WORD_W-1:0] log_word_r;
  logic inj_arm_r;
  logic inj_double_r;
  logic [CLASS_W-1:0] inj_class_r;
  logic [ECC_BIT_W-1:0] inj_bit_r;
  logic [ECC_CODE_MAX-1:0] inj_mask_r;
  logic inj_acted_r;
  logic [ECC_INST_W-1:0] inj_inst_r;
  logic [ECC_WORD_W-1:0] inj_word_r;

  // write fields
  logic wr_arm;
  logic wr_double;
  logic [CLASS_W-1:0] wr_class;
  logic [ECC_BIT_W-1:0] wr_bit;
  logic [ECC_BIT_W-1:0] wr_bits;

  assign wr_arm    = i_wdata[0];
  assign wr_double = i_wdata[1];
  assign wr_class  = i_wdata[3:2];
  assign wr_bit    = i_wdata[9:4];
  assign wr_bits   = code_bits(wr_class);

  // read mux and write checks
  always_comb begin
    o_hit = 1'b1;
    o_rdata = '0;
    o_illegal = 1'b0;
    case (i_addr)
      REG_ECC_CFG: begin
        o_rdata[0] = cfg_r.table_scrub;
        o_rdata[1] = cfg_r.hist_scrub;
        o_rdata[ECC_INTERVAL_W+7:8] = cfg_r.interval;
        o_illegal = i_wdata[ECC_INTERVAL_W+7:8] == '0;
      end
      REG_ECC_STATUS: begin
        o_rdata[2*ECC_CLASSES-1:0] = status_r;
      end
      REG_ECC_COUNT_HIST, REG_ECC_COUNT_TABLE, REG_ECC_COUNT_COEF, REG_ECC_COUNT_DUMP: begin
        o_rdata = {ue_count_r[i_addr[3:2]], ce_count_r[i_addr[3:2]]};
      end
      REG_ECC_LOG: begin
        o_rdata[ECC_WORD_W-1:0] = log_word_r;
        o_rdata[ECC_INST_W+15:16] = log_inst_r;
        o_rdata[25:24] = log_class_r;
        o_rdata[31] = log_valid_r;
        o_illegal = 1'b1;
      end
      REG_ECC_INJECT: begin
        o_rdata[0] = inj_arm_r;
        o_rdata[1] = inj_double_r;
        o_rdata[3:2] = inj_class_r;
        o_rdata[9:4] = inj_bit_r;
        o_rdata[10] = inj_acted_r;
        o_rdata[ECC_INST_W+10:11] = inj_inst_r;
        o_rdata[ECC_WORD_W+17:18] = inj_word_r;
        o_illegal = wr_arm && (wr_bit >= wr_bits || (wr_double && wr_bit + 1'b1 >= wr_bits));
      end
      default: begin
        o_hit = 1'b0;
      end
    endcase
  end

  // events of the cycle
  logic [ECC_CLASSES-1:0] ce_seen;
  logic [ECC_CLASSES-1:0] ue_seen;
  logic [ECC_CLASSES-1:0] log_take;

  always_comb begin
    for (int q = 0; q < ECC_CLASSES; q++) begin
      ce_seen[q]  = i_ev[q].ce != '0;
      ue_seen[q]  = i_ev[q].ue != '0;
      log_take[q] = ue_seen[q] && !status_r[2*q+1];
    end
  end

  assign o_evt_ce = ce_seen != '0;
  assign o_evt_ue = ue_seen != '0;

  // configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= ECC_CFG_RESET;
    end else if (i_write && i_addr == REG_ECC_CFG) begin
      cfg_r.table_scrub <= i_wdata[0];
      cfg_r.hist_scrub  <= i_wdata[1];
      cfg_r.interval    <= i_wdata[ECC_INTERVAL_W+7:8];
    end
  end

  // status, an event winning over a clear of its bit
  logic [2*ECC_CLASSES-1:0] status_set;
  logic [2*ECC_CLASSES-1:0] status_clear;

  always_comb begin
    for (int q = 0; q < ECC_CLASSES; q++) begin
      status_set[2*q]   = ce_seen[q];
      status_set[2*q+1] = ue_seen[q];
    end
    status_clear = (i_write && i_addr == REG_ECC_STATUS) ? i_wdata[2*ECC_CLASSES-1:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else begin
      status_r <= (status_r & ~status_clear) | status_set;
    end
  end

  // counts; a write keeps only the increment of its access cycle, selected after the add
  logic [ECC_CLASSES-1:0][COUNT_W-1:0] ce_count_nxt;
  logic [ECC_CLASSES-1:0][COUNT_W-1:0] ue_count_nxt;
  logic [ECC_CLASSES-1:0] count_clear;

  function automatic logic [COUNT_W-1:0] count_add(input logic [COUNT_W-1:0] count,
                                                   input logic [ECC_NUM_W-1:0] increment);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(increment);
    return sum > {1'b0, COUNT_MAX} ? COUNT_MAX : sum[COUNT_W-1:0];
  endfunction

  always_comb begin
    for (int q = 0; q < ECC_CLASSES; q++) begin
      count_clear[q]  = i_write && i_addr == REG_ECC_COUNT_HIST + APB_ADDR_W'(4 * q);
      ce_count_nxt[q] = count_clear[q] ? COUNT_W'(i_ev[q].ce) : count_add(ce_count_r[q], i_ev[q].ce);
      ue_count_nxt[q] = count_clear[q] ? COUNT_W'(i_ev[q].ue) : count_add(ue_count_r[q], i_ev[q].ue);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_count_r <= '0;
      ue_count_r <= '0;
    end else begin
      ce_count_r <= ce_count_nxt;
      ue_count_r <= ue_count_nxt;
    end
  end

  // log of the first uncorrectable read of a class, lowest class first
  logic [CLASS_W-1:0] log_class;

  always_comb begin
    log_class = '0;
    for (int q = ECC_CLASSES - 1; q >= 0; q--) begin
      if (log_take[q]) begin
        log_class = CLASS_W'(q);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_valid_r <= 1'b0;
      log_class_r <= '0;
      log_inst_r  <= '0;
      log_word_r  <= '0;
    end else if (log_take != '0) begin
      log_valid_r <= 1'b1;
      log_class_r <= log_class;
      log_inst_r  <= i_ev[log_class].ue_inst;
      log_word_r  <= i_ev[log_class].ue_word;
    end
  end

  // injection
  logic inj_write;
  logic inj_done;
  logic [ECC_CODE_MAX-1:0] wr_mask;

  assign inj_write = i_write && i_addr == REG_ECC_INJECT;
  assign inj_done  = i_inj_done[inj_class_r].done;

  assign wr_mask   = (ECC_CODE_MAX'(1) | (wr_double ? ECC_CODE_MAX'(2) : '0)) << wr_bit;

  // An arming write clears the report and wins over a report arriving in its access cycle, which
  // belongs to the previous arming. A report during a withdrawal is still recorded.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_arm_r    <= 1'b0;
      inj_double_r <= 1'b0;
      inj_class_r  <= '0;
      inj_bit_r    <= '0;
      inj_mask_r   <= '0;
      inj_acted_r  <= 1'b0;
      inj_inst_r   <= '0;
      inj_word_r   <= '0;
    end else begin
      if (inj_write) begin
        inj_arm_r    <= wr_arm;
        inj_double_r <= wr_double;
        inj_class_r  <= wr_class;
        inj_bit_r    <= wr_bit;
        inj_mask_r   <= wr_mask;
      end else if (inj_done) begin
        inj_arm_r <= 1'b0;
      end
      if (inj_write && wr_arm) begin
        inj_acted_r <= 1'b0;
        inj_inst_r  <= '0;
        inj_word_r  <= '0;
      end else if (inj_done) begin
        inj_acted_r <= 1'b1;
        inj_inst_r  <= i_inj_done[inj_class_r].inst;
        inj_word_r  <= i_inj_done[inj_class_r].word;
      end
    end
  end

  assign o_cfg = cfg_r;
  assign o_inj = '{arm: inj_arm_r, cls: inj_class_r, mask: inj_mask_r};

`ifndef SYNTHESIS
  a_interval_legal :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) cfg_r.interval != '0);

  a_inject_mask_in_code :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      inj_arm_r |-> inj_mask_r >> code_bits(
      inj_class_r
  ) == '0);

  a_inject_mask_bits :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) inj_arm_r |-> $countones(
      inj_mask_r
  ) == (inj_double_r ? 2 : 1));

  a_log_valid_kept :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) log_valid_r |=> log_valid_r);

  a_log_with_status :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && log_take != '0 |=> status_r[2*log_class_r+1]);

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown({i_ev, i_inj_done}));
`endif

endmodule
