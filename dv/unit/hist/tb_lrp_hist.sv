`timescale 1ns / 1ps

module tb_lrp_hist;
  import lrp_pkg::*;

  localparam int FIFO_ROOM = BANK_FIFO_DEPTH;
  localparam int MAX_CYCLES = 400_000;
  localparam int STALL_LIMIT = 40_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // dut ports
  logic [BANKS-1:0][EV_LANES-1:0] upd_valid;
  upd_t [BANKS-1:0][EV_LANES-1:0] upd;
  logic [BANKS-1:0][LEVEL_W-1:0] fifo_level;
  logic init_done;
  logic fence_done;
  logic fence_buf;
  logic [BANKS-1:0][HITS_W-1:0] sat_events;
  logic sweep_start;
  logic sweep_buf;
  logic [CTX_W-1:0] sweep_ctx;
  logic sweep_dump;
  logic sweep_busy;
  logic [BUFFERS-1:0] buf_free;
  logic chan_credit;
  logic slot_issue;
  logic dump_ok;
  sweep_t sweep;
  bin_t [RX_BANKS-1:0] sweep_data;
  bin_t [REF_CHANNELS-1:0] ref_data;
  logic coarse_valid;
  logic [CTX_W-1:0] coarse_ctx;
  logic coarse_buf;
  logic pick_done;
  pick_pos_t pick_pos;
  bin_t [RX_BANKS-1:0] pick_data;
  logic [RX_BANKS-1:0] sweep_ecc;
  logic [REF_CHANNELS-1:0] ref_ecc;
  logic ctx_busy;
  ecc_cfg_t ecc_cfg;
  ecc_inj_t ecc_inj;
  ecc_ev_t ecc_ev;
  ecc_inj_done_t ecc_inj_done;

  lrp_hist u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_upd_valid   (upd_valid),
      .i_upd         (upd),
      .o_fifo_level  (fifo_level),
      .o_init_done   (init_done),
      .o_fence_done  (fence_done),
      .o_fence_buf   (fence_buf),
      .o_sat_events  (sat_events),
      .i_sweep_start (sweep_start),
      .i_sweep_buf   (sweep_buf),
      .i_sweep_ctx   (sweep_ctx),
      .i_sweep_dump  (sweep_dump),
      .o_sweep_busy  (sweep_busy),
      .o_buf_free    (buf_free),
      .i_chan_credit (chan_credit),
      .o_slot_issue  (slot_issue),
      .i_dump_ok     (dump_ok),
      .o_sweep       (sweep),
      .o_sweep_data  (sweep_data),
      .o_ref_data    (ref_data),
      .i_coarse_valid(coarse_valid),
      .i_coarse_ctx  (coarse_ctx),
      .i_coarse_buf  (coarse_buf),
      .i_pick_done   (pick_done),
      .o_pick_pos    (pick_pos),
      .o_pick_data   (pick_data),
      .o_sweep_ecc   (sweep_ecc),
      .o_ref_ecc     (ref_ecc),
      .i_arm         (1'b0),
      .i_running     (1'b0),
      .i_ctx_busy    (ctx_busy),
      .i_ecc_cfg     (ecc_cfg),
      .i_ecc_inj     (ecc_inj),
      .o_ecc_ev      (ecc_ev),
      .o_ecc_inj_done(ecc_inj_done)
  );

  // ------------------------------------------------------------------
  // reference model, written from the histogram specification
  // ------------------------------------------------------------------

  typedef enum int {
    M_INIT,
    M_FREE,
    M_ACCUM,
    M_CLOSING,
    M_CLOSED,
    M_SWEEP
  } mstate_e;

  typedef struct {
    bit valid;
    bit fence;
    bit coarse;
    bit buf_sel;
    int slot;
    int bin;
    int sat;
  } stage_t;

  typedef struct {
    bit   valid;
    int   slot;
    int   bin;
    bin_t data[BANKS];
    bit   ue[BANKS];
  } sbin_t;

  // reads of one cycle as the ecc event of that cycle
  typedef struct {
    int ce;
    int ue;
    int inst;
    int word;
  } ev_m_t;

  bin_t mem_m[BANKS][BUFFERS][SLOTS][BINS];
  upd_t fifo_m[BANKS][$];
  bit head_valid_m[BANKS];
  upd_t head_m[BANKS];
  bit hold_m[BANKS];
  stage_t st1_m[BANKS];
  stage_t st2_m[BANKS];
  stage_t st3_m[BANKS];
  stage_t st4_m[BANKS];
  stage_t st5_m[BANKS];

  // flipped bits of stored words, by instance and word, and channel marks by buffer
  int flip_m[int];
  bit mark_m[BUFFERS][CHANNELS];
  ev_m_t ev_m[int];
  int scrub_addr_m;
  bit scrub_write_m;
  int scrub_write_addr_m;
  bit pick_busy_m;
  bit inj_armed_m;
  bit inj_taken_m;
  bit [ECC_CODE_MAX-1:0] inj_mask_m;
  bit inj_done_m;
  int inj_inst_m;
  int inj_word_m;

  int cycle_after_reset;
  bit fence_seen_m[BUFFERS][BANKS];
  bit fence_done_m;
  bit fence_buf_m;
  mstate_e own_m[BUFFERS];

  bit busy_m;
  bit active_m;
  bit sbuf_m;
  bit [CTX_W-1:0] sctx_m;
  bit sdump_m;
  int next_slot_m;
  int next_bin_m;
  sbin_t rd_m;
  sbin_t d1_m;
  sbin_t d2_m;
  sbin_t out_m;

  // pick sweep: coarse fences seen, position and pipeline
  bit coarse_seen_m[RX_BANKS];
  bit pick_active_m;
  bit pick_buf_m;
  bit [CTX_W-1:0] pick_ctx_m;
  int pick_slot_m;
  int pick_bin_m;
  sbin_t prd_m;
  sbin_t pd1_m;
  sbin_t pd2_m;
  sbin_t pd3_m;
  sbin_t pout_m;

  // coverage of the model
  int cov_fwd[6];
  int cov_wait;
  int cov_sat_full;
  int cov_sat_part;
  int cov_fence;
  int cov_sweeps[BUFFERS];
  int cov_credit_stall;
  int cov_dump_stall;
  int cov_resets;
  int cov_empty_sweeps;
  int cov_picks;
  int cov_pick_beside_sweep;
  int cov_held;
  int cov_close_in_pick;
  int cov_inj[3];
  int cov_ce;
  int cov_upd_ue;
  int cov_sweep_ue;
  int cov_pick_ue;
  int cov_scrub_reads;
  int cov_scrub_flips;
  int cov_flagged_bins;
  int cov_ref_odd_ue;
  int cov_ref_scrub_ue;
  int cov_ref_flagged;
  int ev_checks;

  int cycles;
  int checks;
  int bin_checks;
  int pick_bin_checks;
  int errors;

  function automatic int slot_of(int bank, upd_t e);
    return bank >= REF_BANK0 ? 0 : int'(e.slot);
  endfunction

  function automatic void model_reset();
    for (int bank = 0; bank < BANKS; bank++) begin
      fifo_m[bank].delete();
      head_valid_m[bank] = 0;
      hold_m[bank] = 0;
      st1_m[bank] = '{default: 0};
      st2_m[bank] = '{default: 0};
      st3_m[bank] = '{default: 0};
      st4_m[bank] = '{default: 0};
      st5_m[bank] = '{default: 0};
      for (int b = 0; b < BUFFERS; b++) begin
        fence_seen_m[b][bank] = 0;
        for (int s = 0; s < SLOTS; s++) begin
          for (int n = 0; n < BINS; n++) begin
            mem_m[bank][b][s][n] = '0;
          end
        end
      end
    end
    cycle_after_reset = 0;
    fence_done_m = 0;
    fence_buf_m = 0;
    own_m[0] = M_INIT;
    own_m[1] = M_INIT;
    busy_m = 0;
    active_m = 0;
    rd_m = '{default: 0};
    d1_m = '{default: 0};
    d2_m = '{default: 0};
    out_m = '{default: 0};
    coarse_seen_m = '{default: 0};
    pick_active_m = 0;
    pick_buf_m = 0;
    pick_ctx_m = 0;
    prd_m = '{default: 0};
    pd1_m = '{default: 0};
    pd2_m = '{default: 0};
    pd3_m = '{default: 0};
    pout_m = '{default: 0};
    flip_m.delete();
    mark_m = '{default: 0};
    ev_m.delete();
    scrub_addr_m = 0;
    scrub_write_m = 0;
    pick_busy_m = 0;
    inj_taken_m = 0;
    inj_done_m = 0;
  endfunction

  // instance and word of a bin, doc/spec/ecc.rst
  function automatic int inst_of(int bank, int b, int bin);
    return 8 * bank + 4 * b + bin % 4;
  endfunction

  function automatic int word_of(int slot, int bin);
    return (1024 * slot + bin) / 4;
  endfunction

  function automatic int key_of(int inst, int word);
    return inst * 2048 + word;
  endfunction

  function automatic int channel_of(int bank, int slot);
    return bank >= REF_BANK0 ? RX_CHANNELS + bank - REF_BANK0 : 8 * slot + bank;
  endfunction

  // a read issued in cycle t: its event is due in cycle t + ECC_EV_LAT; returns the flips
  function automatic int read_word(int t, int inst, int word);
    int flips;
    flips = 0;
    if (flip_m.exists(key_of(inst, word))) flips = flip_m[key_of(inst, word)];
    if (flips == 0) return 0;
    if (!ev_m.exists(t + ECC_EV_LAT)) ev_m[t+ECC_EV_LAT] = '{0, 0, 0, 0};
    if (flips == 1) begin
      ev_m[t+ECC_EV_LAT].ce++;
      cov_ce++;
    end else begin
      if (ev_m[t+ECC_EV_LAT].ue == 0 || inst < ev_m[t+ECC_EV_LAT].inst) begin
        ev_m[t+ECC_EV_LAT].inst = inst;
        ev_m[t+ECC_EV_LAT].word = word;
      end
      ev_m[t+ECC_EV_LAT].ue++;
    end
    return flips;
  endfunction

  // saturating add of one entry, returns the saturated hits
  function automatic int apply_entry(int bank, upd_t e);
    int slot;
    int cnt;
    int rsum;
    int fit;
    slot = slot_of(bank, e);
    cnt  = int'(mem_m[bank][e.buf_sel][slot][e.bin].cnt);
    rsum = int'(mem_m[bank][e.buf_sel][slot][e.bin].rsum);
    fit  = 0;
    for (int hit = 0; hit < int'(e.hits); hit++) begin
      if (cnt < 1023) begin
        cnt++;
        rsum += int'(e.res[hit]);
        fit++;
      end
    end
    mem_m[bank][e.buf_sel][slot][e.bin].cnt  = CNT_W'(cnt);
    mem_m[bank][e.buf_sel][slot][e.bin].rsum = RSUM_W'(rsum);
    if (fit == 0 && e.hits != 0) cov_sat_full++;
    if (fit != 0 && fit < int'(e.hits)) cov_sat_part++;
    return int'(e.hits) - fit;
  endfunction

  function automatic bit same_bin(stage_t st, int bank, upd_t e);
    return st.valid && !st.fence && st.buf_sel == e.buf_sel && st.slot == slot_of(bank, e) &&
        st.bin == int'(e.bin);
  endfunction

  function automatic bit same_sub(stage_t st, upd_t e);
    return st.valid && !st.fence && st.buf_sel == e.buf_sel && st.bin[1:0] == e.bin[1:0];
  endfunction

  // one cycle of the bank model with the pushes of that cycle
  function automatic bit bank_step(int bank, logic [EV_LANES-1:0] valid,
                                   upd_t [EV_LANES-1:0] entries);
    bit issue;
    bit pop;
    bit retire;
    stage_t issued;
    upd_t h;
    retire = st5_m[bank].valid && st5_m[bank].fence;
    issue  = 0;
    issued = '{default: 0};
    if (head_valid_m[bank]) begin
      h = head_m[bank];
      if (h.fence) begin
        issue = 1;
      end else if (same_bin(st1_m[bank], bank, h)) begin
        issue = 1;
        cov_fwd[1]++;
      end else if (same_bin(st2_m[bank], bank, h)) begin
        issue = 1;
        cov_fwd[2]++;
      end else if (same_bin(st3_m[bank], bank, h)) begin
        issue = 1;
        cov_fwd[3]++;
      end else if (same_bin(st4_m[bank], bank, h)) begin
        issue = 1;
        cov_fwd[4]++;
      end else if (same_bin(st5_m[bank], bank, h)) begin
        issue = 1;
        cov_fwd[5]++;
      end else if (same_sub(st5_m[bank], h)) begin
        issue = 0;
        cov_wait++;
      end else begin
        int slot;
        issue = 1;
        cov_fwd[0]++;
        slot = slot_of(bank, h);
        if (read_word(
                cycle_after_reset, inst_of(bank, h.buf_sel, int'(h.bin)), word_of(slot, int'(h.bin))
            ) == 2) begin
          mem_m[bank][h.buf_sel][slot][h.bin] = '0;
          mark_m[h.buf_sel][channel_of(bank, slot)] = 1;
          cov_upd_ue++;
          if (bank >= REF_BANK0 && h.slot[0]) cov_ref_odd_ue++;
        end
      end
      if (issue) begin
        issued.valid = 1;
        issued.fence = h.fence;
        issued.coarse = h.fence && h.coarse;
        issued.buf_sel = h.buf_sel;
        issued.slot = slot_of(bank, h);
        issued.bin = int'(h.bin);
        issued.sat = h.fence ? 0 : apply_entry(bank, h);
      end
    end
    // a bank holds behind its coarse fence until the pick is done
    pop = fifo_m[bank].size() > 0 && (!head_valid_m[bank] || issue) && !hold_m[bank];
    if (bank < RX_BANKS && hold_m[bank] && fifo_m[bank].size() > 0) cov_held++;
    st5_m[bank] = st4_m[bank];
    st4_m[bank] = st3_m[bank];
    st3_m[bank] = st2_m[bank];
    st2_m[bank] = st1_m[bank];
    st1_m[bank] = issued;
    if (pop) begin
      head_m[bank] = fifo_m[bank].pop_front();
      head_valid_m[bank] = 1;
      if (head_m[bank].fence && head_m[bank].coarse) hold_m[bank] = 1;
    end else if (issue) begin
      head_valid_m[bank] = 0;
    end
    for (int lane = 0; lane < EV_LANES; lane++) begin
      if (valid[lane]) fifo_m[bank].push_back(entries[lane]);
    end
    return retire;
  endfunction

  function automatic bit ok(logic [255:0] got, logic [255:0] exp);
    checks++;
    if (got !== exp) begin
      errors++;
      return 0;
    end
    return 1;
  endfunction

  task automatic check(string what, logic [255:0] got, logic [255:0] exp);
    if (!ok(got, exp) && errors < 30) begin
      $error("cycle %0d: %s got %0h expected %0h", cycle_after_reset, what, got, exp);
    end
  endtask

  // compare every output with the model for the present cycle
  task automatic check_outputs();
    check("init_done", init_done, cycle_after_reset >= CLEAR_CYCLES);
    for (int bank = 0; bank < BANKS; bank++) begin
      if (!ok(fifo_level[bank], fifo_m[bank].size()) && errors < 30) begin
        $error("cycle %0d: fifo_level[%0d] got %0d expected %0d", cycle_after_reset, bank,
               fifo_level[bank], fifo_m[bank].size());
      end
      if (!ok(
              sat_events[bank], st5_m[bank].valid && !st5_m[bank].fence ? st5_m[bank].sat : 0
          ) && errors < 30) begin
        $error("cycle %0d: sat_events[%0d] got %0d expected %0d", cycle_after_reset, bank,
               sat_events[bank], st5_m[bank].sat);
      end
    end
    check("fence_done", fence_done, fence_done_m);
    if (fence_done_m) check("fence_buf", fence_buf, fence_buf_m);
    check("buf_free", buf_free, {own_m[1] == M_FREE, own_m[0] == M_FREE});
    check("sweep_busy", sweep_busy, busy_m);
    check("slot_issue", slot_issue, rd_m.valid && rd_m.bin == 0);
    check("sweep.valid", sweep.valid, out_m.valid);
    if (out_m.valid) begin
      check("sweep.ctx", sweep.ctx, sctx_m);
      check("sweep.slot", sweep.slot, out_m.slot);
      check("sweep.bin", sweep.bin, out_m.bin);
      check("sweep.first", sweep.first, out_m.bin == 0);
      check("sweep.last", sweep.last, out_m.bin == BINS - 1);
      for (int bank = 0; bank < BANKS; bank++) begin
        bin_t got;
        bin_t exp;
        got = bank < REF_BANK0 ? sweep_data[bank] : ref_data[bank-REF_BANK0];
        exp = bank < REF_BANK0 || out_m.slot == 0 ? out_m.data[bank] : '0;
        if (!ok(got, exp) && errors < 30) begin
          $error(
              "cycle %0d: bank %0d buffer %0d slot %0d bin %0d got cnt %0d rsum %0d expected cnt %0d rsum %0d",
              cycle_after_reset, bank, sbuf_m, out_m.slot, out_m.bin, got.cnt, got.rsum, exp.cnt,
              exp.rsum);
        end
        if (bank < REF_BANK0 || out_m.slot == 0) bin_checks++;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        bit got_flag;
        bit exp_flag;
        got_flag = bank < REF_BANK0 ? sweep_ecc[bank] : ref_ecc[bank-REF_BANK0];
        exp_flag = (bank < REF_BANK0 || out_m.slot == 0) &&
            (out_m.ue[bank] || mark_m[sbuf_m][channel_of(bank, out_m.slot)]);
        if (!ok(got_flag, exp_flag) && errors < 30) begin
          $error("cycle %0d: ecc flag of bank %0d slot %0d bin %0d got %0d expected %0d",
                 cycle_after_reset, bank, out_m.slot, out_m.bin, got_flag, exp_flag);
        end
        if (exp_flag) cov_flagged_bins++;
        if (exp_flag && bank >= REF_BANK0) cov_ref_flagged++;
      end
    end else begin
      check("sweep idle", sweep, '0);
      check("sweep_data idle", sweep_data, '0);
      check("ref_data idle", ref_data, '0);
      check("sweep_ecc idle", sweep_ecc, '0);
      check("ref_ecc idle", ref_ecc, '0);
    end

    // ecc events and injection
    begin
      ev_m_t exp_ev;
      exp_ev = '{0, 0, 0, 0};
      if (ev_m.exists(cycle_after_reset)) exp_ev = ev_m[cycle_after_reset];
      check("ecc_ev.ce", ecc_ev.ce, exp_ev.ce);
      check("ecc_ev.ue", ecc_ev.ue, exp_ev.ue);
      if (exp_ev.ue != 0) begin
        check("ecc_ev.ue_inst", ecc_ev.ue_inst, exp_ev.inst);
        check("ecc_ev.ue_word", ecc_ev.ue_word, exp_ev.word);
      end
      if (exp_ev.ce != 0 || exp_ev.ue != 0) ev_checks++;
      ev_m.delete(cycle_after_reset);
    end
    check("ecc_inj_done.done", ecc_inj_done.done, inj_done_m);
    if (inj_done_m) begin
      check("ecc_inj_done.inst", ecc_inj_done.inst, inj_inst_m);
      check("ecc_inj_done.word", ecc_inj_done.word, inj_word_m);
    end
    check("pick_pos.valid", pick_pos.valid, pout_m.valid);
    if (pout_m.valid) begin
      check("pick_pos.ctx", pick_pos.ctx, pick_ctx_m);
      check("pick_pos.buf_sel", pick_pos.buf_sel, pick_buf_m);
      check("pick_pos.slot", pick_pos.slot, pout_m.slot);
      check("pick_pos.bin", pick_pos.bin, pout_m.bin);
      check("pick_pos.first", pick_pos.first, pout_m.bin == 0);
      check("pick_pos.last", pick_pos.last, pout_m.bin == PICK_BINS - 1);
      for (int bank = 0; bank < RX_BANKS; bank++) begin
        if (!ok(pick_data[bank], pout_m.data[bank]) && errors < 30) begin
          $error(
              "cycle %0d: pick bank %0d buffer %0d slot %0d bin %0d got cnt %0d rsum %0d expected cnt %0d rsum %0d",
              cycle_after_reset, bank, pick_buf_m, pout_m.slot, pout_m.bin, pick_data[bank].cnt,
              pick_data[bank].rsum, pout_m.data[bank].cnt, pout_m.data[bank].rsum);
        end
        pick_bin_checks++;
      end
    end else begin
      check("pick_pos idle", pick_pos, '0);
      check("pick_data idle", pick_data, '0);
    end
  endtask

  // the writes of the present cycle clear the flips of their words, and the first of them
  // takes an armed injection; the scrubber reads when the histogram is idle
  function automatic void write_word(int inst, int word, ref int first_inst, ref int first_word);
    flip_m.delete(key_of(inst, word));
    if (first_inst < 0 || inst < first_inst) begin
      first_inst = inst;
      first_word = word;
    end
  endfunction

  function automatic int depth_of(int bank);
    return bank >= REF_BANK0 ? BINS / 4 : SLOTS * BINS / 4;
  endfunction

  // a sub-array word holds bin 4 word + sub of the slots laid end to end
  function automatic void zero_word(int bank, int b, int sub, int word);
    int index;
    index = 4 * word + sub;
    mem_m[bank][b][index/BINS][index%BINS] = '0;
  endfunction

  task automatic ecc_step();
    int first_inst;
    int first_word;
    bit idle;
    int x;
    x = cycle_after_reset;
    first_inst = -1;
    first_word = 0;

    for (int bank = 0; bank < BANKS; bank++) begin
      if (st5_m[bank].valid && !st5_m[bank].fence) begin
        write_word(inst_of(bank, st5_m[bank].buf_sel, st5_m[bank].bin), word_of(
                   st5_m[bank].slot, st5_m[bank].bin), first_inst, first_word);
      end
      if (d2_m.valid && (bank < REF_BANK0 || d2_m.slot == 0)) begin
        write_word(inst_of(bank, sbuf_m, d2_m.bin), word_of(
                   bank < REF_BANK0 ? d2_m.slot : 0, d2_m.bin), first_inst, first_word);
      end
      if (pd2_m.valid && bank < RX_BANKS) begin
        write_word(inst_of(bank, pick_buf_m, pd2_m.bin), word_of(pd2_m.slot, pd2_m.bin), first_inst,
                   first_word);
      end
      for (int b = 0; b < BUFFERS; b++) begin
        for (int sub = 0; sub < SUBARRAYS; sub++) begin
          if (scrub_write_m) begin
            write_word(8 * bank + 4 * b + sub, scrub_write_addr_m % depth_of(bank), first_inst,
                       first_word);
            zero_word(bank, b, sub, scrub_write_addr_m % depth_of(bank));
          end
          if (x < CLEAR_CYCLES && x < depth_of(bank)) begin
            write_word(8 * bank + 4 * b + sub, x, first_inst, first_word);
          end
        end
      end
    end

    inj_done_m = 0;
    if (!inj_armed_m) inj_taken_m = 0;
    if (inj_armed_m && !inj_taken_m && first_inst >= 0) begin
      inj_taken_m = 1;
      inj_done_m = 1;
      inj_inst_m = first_inst;
      inj_word_m = first_word;
      flip_m[key_of(first_inst, first_word)] = $countones(inj_mask_m);
      if (scrub_write_m) cov_inj[2]++;
      else if (first_inst < 80 && x >= CLEAR_CYCLES) cov_inj[$countones(inj_mask_m)-1]++;
    end
    inj_armed_m = ecc_inj.arm && ecc_inj.cls == ECC_HIST;
    inj_mask_m = ecc_inj.mask;

    // scrub read of every sub-array, written with zero next cycle
    idle = ecc_cfg.hist_scrub && (x & ((1 << ecc_cfg.interval) - 1)) == 0 && !ctx_busy &&
        !busy_m && !pick_busy_m && x >= CLEAR_CYCLES;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (fifo_m[bank].size() != 0 || head_valid_m[bank] || st1_m[bank].valid ||
          st2_m[bank].valid || st3_m[bank].valid || st4_m[bank].valid || st5_m[bank].valid) begin
        idle = 0;
      end
    end
    scrub_write_m = idle;
    if (idle) begin
      scrub_write_addr_m = scrub_addr_m;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int index = 0; index < BUFFERS * SUBARRAYS; index++) begin
          if (read_word(x, 8 * bank + index, scrub_addr_m % depth_of(bank)) != 0) begin
            cov_scrub_flips++;
          end
        end
      end
      scrub_addr_m = (scrub_addr_m + 1) % 2048;
      cov_scrub_reads++;
      if (ev_m.exists(x + ECC_EV_LAT)) begin
        ev_m_t ev;
        ev = ev_m[x+ECC_EV_LAT];
        if (ev.ue != 0 && ev.word != 0 && (ev.inst == 8 * REF_BANK0 || ev.inst == 8 * REF_BANK0 + 8))
          cov_ref_scrub_ue++;
      end
    end
    if (coarse_valid) pick_busy_m = 1;
    if (pick_done) pick_busy_m = 0;
  endtask

  // advance the whole model by the inputs of the present cycle
  task automatic model_step();
    bit retire[BANKS];
    bit retire_buf[BANKS];
    bit retire_coarse[BANKS];
    bit coarse_all;
    sbin_t next_prd;
    bit all_seen[BUFFERS];
    bit entry_push[BUFFERS];
    bit fence_push[BUFFERS];
    bit decided;
    bit busy_now;
    sbin_t next_rd;

    busy_now = busy_m;

    ecc_step();

    // pushes seen by the ownership states
    entry_push = '{default: 0};
    fence_push = '{default: 0};
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < EV_LANES; lane++) begin
        if (upd_valid[bank][lane]) begin
          entry_push[upd[bank][lane].buf_sel] = 1;
          if (upd[bank][lane].fence && !upd[bank][lane].coarse) begin
            fence_push[upd[bank][lane].buf_sel] = 1;
          end
        end
      end
    end

    // banks
    for (int bank = 0; bank < BANKS; bank++) begin
      retire_buf[bank] = st5_m[bank].buf_sel;
      retire_coarse[bank] = st5_m[bank].coarse;
      retire[bank] = bank_step(bank, upd_valid[bank], upd[bank]);
    end

    // fence aggregation
    for (int b = 0; b < BUFFERS; b++) begin
      all_seen[b] = 1;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (retire[bank] && !retire_coarse[bank] && retire_buf[bank] == b) begin
          fence_seen_m[b][bank] = 1;
        end
        if (!fence_seen_m[b][bank]) all_seen[b] = 0;
      end
    end
    fence_done_m = 0;
    for (int b = 0; b < BUFFERS; b++) begin
      if (all_seen[b] && !fence_done_m) begin
        fence_done_m = 1;
        fence_buf_m  = b[0];
        for (int bank = 0; bank < BANKS; bank++) fence_seen_m[b][bank] = 0;
        cov_fence++;
      end
    end

    // coarse fences of all receive banks start the pick sweep, which never pauses
    coarse_all = 1;
    for (int bank = 0; bank < RX_BANKS; bank++) begin
      if (retire[bank] && retire_coarse[bank]) coarse_seen_m[bank] = 1;
      if (!coarse_seen_m[bank]) coarse_all = 0;
    end
    if (coarse_all) begin
      coarse_seen_m = '{default: 0};
      pick_active_m = 1;
      pick_slot_m = 0;
      pick_bin_m = 0;
    end
    next_prd = '{default: 0};
    if (pick_active_m) begin
      next_prd.valid = 1;
      next_prd.slot  = pick_slot_m;
      next_prd.bin   = pick_bin_m;
      if (pick_slot_m == SLOTS - 1 && pick_bin_m == PICK_BINS - 1) pick_active_m = 0;
      if (pick_bin_m == PICK_BINS - 1) begin
        pick_bin_m = 0;
        pick_slot_m++;
      end else begin
        pick_bin_m++;
      end
    end
    if (prd_m.valid) begin
      for (int bank = 0; bank < RX_BANKS; bank++) begin
        prd_m.data[bank] = mem_m[bank][pick_buf_m][prd_m.slot][prd_m.bin];
        mem_m[bank][pick_buf_m][prd_m.slot][prd_m.bin] = '0;
        if (read_word(
                cycle_after_reset,
                inst_of(
                    bank, pick_buf_m, prd_m.bin
                ),
                word_of(
                    prd_m.slot, prd_m.bin)
            ) == 2) begin
          prd_m.data[bank] = '0;
          mark_m[pick_buf_m][channel_of(bank, prd_m.slot)] = 1;
          cov_pick_ue++;
        end
      end
      if (rd_m.valid) cov_pick_beside_sweep++;
    end
    pout_m = pd3_m;
    pd3_m  = pd2_m;
    pd2_m  = pd1_m;
    pd1_m  = prd_m;
    prd_m  = next_prd;
    if (coarse_valid) begin
      pick_ctx_m = coarse_ctx;
      pick_buf_m = coarse_buf;
    end
    if (pick_done) begin
      for (int bank = 0; bank < RX_BANKS; bank++) hold_m[bank] = 0;
    end

    // sweep decision and pipeline
    decided = active_m && (next_bin_m != 0 || chan_credit) && (!sdump_m || dump_ok);
    if (active_m && !decided) begin
      if (next_bin_m == 0 && !chan_credit) cov_credit_stall++;
      else cov_dump_stall++;
    end
    next_rd = '{default: 0};
    if (decided) begin
      next_rd.valid = 1;
      next_rd.slot  = next_slot_m;
      next_rd.bin   = next_bin_m;
      if (next_slot_m == SLOTS - 1 && next_bin_m == BINS - 1) active_m = 0;
      if (next_bin_m == BINS - 1) begin
        next_bin_m = 0;
        next_slot_m++;
      end else begin
        next_bin_m++;
      end
    end

    // the read captures the bins and the clear empties them
    if (rd_m.valid) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        rd_m.ue[bank] = 0;
        if (bank < REF_BANK0 || rd_m.slot == 0) begin
          rd_m.data[bank] = mem_m[bank][sbuf_m][bank<REF_BANK0?rd_m.slot : 0][rd_m.bin];
          mem_m[bank][sbuf_m][bank<REF_BANK0?rd_m.slot : 0][rd_m.bin] = '0;
          if (read_word(
                  cycle_after_reset - 1,
                  inst_of(
                      bank, sbuf_m, rd_m.bin
                  ),
                  word_of(
                      bank < REF_BANK0 ? rd_m.slot : 0, rd_m.bin)
              ) == 2) begin
            rd_m.data[bank] = '0;
            rd_m.ue[bank]   = 1;
            cov_sweep_ue++;
          end
        end else begin
          rd_m.data[bank] = '0;
        end
      end
    end

    // buffer ownership
    for (int b = 0; b < BUFFERS; b++) begin
      case (own_m[b])
        M_INIT: if (cycle_after_reset == CLEAR_CYCLES - 1) own_m[b] = M_FREE;
        M_FREE: begin
          if (fence_push[b]) own_m[b] = M_CLOSING;
          else if (entry_push[b]) own_m[b] = M_ACCUM;
        end
        M_ACCUM: if (fence_push[b]) own_m[b] = M_CLOSING;
        M_CLOSING: if (fence_done_m && fence_buf_m == b) own_m[b] = M_CLOSED;
        M_CLOSED: if (sweep_start && !busy_now && sweep_buf == b) own_m[b] = M_SWEEP;
        M_SWEEP:
        if (d2_m.valid && d2_m.slot == SLOTS - 1 && d2_m.bin == BINS - 1) own_m[b] = M_FREE;
        default: ;
      endcase
    end

    if (out_m.valid) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if ((bank < REF_BANK0 || out_m.slot == 0) && out_m.ue[bank]) begin
          mark_m[sbuf_m][channel_of(bank, out_m.slot)] = 1;
        end
        if (out_m.bin == BINS - 1 && (bank < REF_BANK0 || out_m.slot == 0)) begin
          mark_m[sbuf_m][channel_of(bank, out_m.slot)] = 0;
        end
      end
    end

    if (d2_m.valid && d2_m.slot == SLOTS - 1 && d2_m.bin == BINS - 1) busy_m = 0;
    out_m = d2_m;
    d2_m  = d1_m;
    d1_m  = rd_m;
    rd_m  = next_rd;

    if (sweep_start && !busy_now) begin
      busy_m = 1;
      active_m = 1;
      sbuf_m = sweep_buf;
      sctx_m = sweep_ctx;
      sdump_m = sweep_dump;
      next_slot_m = 0;
      next_bin_m = 0;
    end
    cycle_after_reset++;
  endtask

  // ------------------------------------------------------------------
  // stimulus: ingress and sequencer stand-ins
  // ------------------------------------------------------------------

  typedef enum int {
    P_IDLE,
    P_OPEN,
    P_CLOSE
  } pstate_e;

  typedef enum int {
    Z_NONE,
    Z_COARSE,
    Z_MARKED,
    Z_GUARD,
    Z_FINE
  } zphase_e;

  pstate_e pstate;
  zphase_e zphase;
  int coarse_left;
  int fence_wait;
  int guard_left;
  bit pick_running;
  int pick_done_wait;
  bit next_buf;
  bit point_buf;
  int point_left;
  int point_kind;
  int hot_slot[BANKS][4];
  int hot_bin[BANKS][4];
  int burst_left;
  int rate;
  int points_opened;
  int points_swept;
  bit closed_q[$];
  int start_delay;
  int credit_low_left;
  int target_points;
  int reset_at_point;

  function automatic void new_hot_bins();
    for (int bank = 0; bank < BANKS; bank++) begin
      int base_bin;
      int base_slot;
      base_bin = $urandom_range(0, BINS - 9);
      base_slot = $urandom_range(0, SLOTS - 1);
      hot_slot[bank][0] = base_slot;
      hot_bin[bank][0] = base_bin;
      hot_slot[bank][1] = base_slot;
      hot_bin[bank][1] = base_bin + 4;
      hot_slot[bank][2] = base_slot;
      hot_bin[bank][2] = base_bin + 1;
      hot_slot[bank][3] = $urandom_range(0, SLOTS - 1);
      hot_bin[bank][3] = base_bin;
    end
  endfunction

  function automatic upd_t random_update(int bank, bit b);
    upd_t e;
    int   pick;
    e = '0;
    e.buf_sel = b;
    pick = $urandom_range(0, 99);
    // kinds: 0 uniform, 1 hot bins, 2 saturation
    if ((point_kind == 1 && pick < 60) || (point_kind == 2 && pick < 85) || (point_kind == 0 && pick < 15))
        begin
      int h;
      h = $urandom_range(0, point_kind == 2 ? 1 : 3);
      e.slot = SLOT_W'(hot_slot[bank][h]);
      e.bin = BIN_W'(hot_bin[bank][h]);
    end else begin
      e.slot = SLOT_W'($urandom_range(0, SLOTS - 1));
      e.bin  = BIN_W'($urandom_range(0, BINS - 1));
    end
    if (bank >= REF_BANK0 && $urandom_range(0, 3) == 0)
      e.slot = SLOT_W'($urandom_range(0, SLOTS - 1));
    e.hits = HITS_W'(point_kind == 2 ? $urandom_range(2, 4) : $urandom_range(1, 4));
    for (int lane = 0; lane < EV_LANES; lane++) e.res[lane] = RES_W'($urandom_range(0, 31));
    return e;
  endfunction

  task automatic drive_idle();
    upd_valid = '0;
    upd = '0;
    coarse_valid = 1'b0;
    coarse_ctx = '0;
    coarse_buf = 1'b0;
    pick_done = 1'b0;
    sweep_start = 1'b0;
    sweep_buf = 1'b0;
    sweep_ctx = '0;
    sweep_dump = 1'b0;
    chan_credit = 1'b0;
    dump_ok = 1'b0;
    ctx_busy = 1'b1;
    ecc_inj = '0;
  endtask

  // injections through the write port of the wrapper, one at a time
  int inj_wait;
  bit inj_enable;

  task automatic drive_injection();
    if (ecc_inj.arm) begin
      if (ecc_inj_done.done) begin
        ecc_inj  = '0;
        inj_wait = $urandom_range(1, 400);
      end
    end else if (inj_enable && inj_wait > 0) begin
      inj_wait--;
    end else if (inj_enable) begin
      int bit_index;
      ecc_inj.arm  = 1'b1;
      ecc_inj.cls  = ECC_HIST;
      ecc_inj.mask = '0;
      if ($urandom_range(0, 1) == 0) begin
        bit_index = $urandom_range(0, HIST_W + 5);
        ecc_inj.mask[bit_index] = 1'b1;
      end else begin
        bit_index = $urandom_range(0, HIST_W + 4);
        ecc_inj.mask[bit_index] = 1'b1;
        ecc_inj.mask[bit_index+1] = 1'b1;
      end
    end
  endtask

  task automatic drive_cycle();
    upd_valid = '0;
    upd = '0;
    coarse_valid = 1'b0;
    coarse_ctx = '0;
    coarse_buf = 1'b0;
    pick_done = 1'b0;
    sweep_start = 1'b0;
    sweep_buf = 1'b0;
    sweep_ctx = CTX_W'($urandom);
    sweep_dump = 1'b0;
    drive_injection();

    // credit with long low stretches and dump pacing
    if (credit_low_left > 0) begin
      credit_low_left--;
      chan_credit = 1'b0;
    end else begin
      chan_credit = $urandom_range(0, 99) < 85;
      if ($urandom_range(0, 999) == 0) credit_low_left = $urandom_range(50, 400);
    end
    dump_ok = $urandom_range(0, 99) < 70;

    if (!init_done) return;

    // open a point on the next buffer once it is free
    if (pstate == P_IDLE && points_opened < target_points && buf_free[next_buf] && !pick_running)
        begin
      if ($urandom_range(0, 3) == 0) begin
        pstate = P_OPEN;
        point_buf = next_buf;
        next_buf = !next_buf;
        points_opened++;
        point_kind = $urandom_range(0, 9) < 2 ? 3 : $urandom_range(0, 2);
        point_left = point_kind == 3 ? $urandom_range(0, 3) : $urandom_range(400, 2500);
        zphase = $urandom_range(0, 2) != 0 ? Z_COARSE : Z_NONE;
        coarse_left = $urandom_range(0, point_left);
        new_hot_bins();
        burst_left = 0;
      end
    end

    if (pstate == P_OPEN) begin
      bit rx_open;
      bit rx_fence;
      rx_open  = 1;
      rx_fence = 0;

      // zoom point: coarse marker, its fence three cycles later, guard shots without receive
      // updates, then fine updates, which may wait behind the fence while the pick runs
      case (zphase)
        Z_COARSE: begin
          if (coarse_left == 0) begin
            coarse_valid = 1'b1;
            coarse_ctx = CTX_W'($urandom);
            coarse_buf = point_buf;
            zphase = Z_MARKED;
            fence_wait = 3;
            pick_running = 1;
          end else begin
            coarse_left--;
          end
        end
        Z_MARKED: begin
          if (fence_wait > 1) begin
            fence_wait--;
          end else begin
            rx_open  = 0;
            rx_fence = 1;
            for (int bank = 0; bank < RX_BANKS; bank++) begin
              if (int'(fifo_level[bank]) > FIFO_ROOM - 3) rx_fence = 0;
            end
            if (rx_fence) begin
              zphase = Z_GUARD;
              guard_left = $urandom_range(0, 1) == 0 ? $urandom_range(0, 60) :
                  $urandom_range(600, 1200);
            end
          end
        end
        Z_GUARD: begin
          rx_open = 0;
          if (guard_left == 0) zphase = Z_FINE;
          else guard_left--;
        end
        default: ;
      endcase

      if (burst_left == 0) begin
        burst_left = $urandom_range(5, 60);
        rate = $urandom_range(0, 4);
      end
      burst_left--;
      for (int bank = 0; bank < BANKS; bank++) begin
        int room;
        int n;
        room = FIFO_ROOM - int'(fifo_level[bank]);
        n = point_kind == 3 ? 0 : $urandom_range(0, rate);
        if (bank < RX_BANKS && !rx_open) n = 0;
        if (n > room) n = room;
        for (int lane = 0; lane < n; lane++) begin
          upd_valid[bank][lane] = 1'b1;
          upd[bank][lane] = random_update(bank, point_buf);
        end
        // leave a hole in the lanes now and then
        if (n >= 2 && n < EV_LANES && $urandom_range(0, 3) == 0) begin
          upd_valid[bank][n] = 1'b1;
          upd[bank][n] = upd[bank][0];
          upd_valid[bank][0] = 1'b0;
        end
        // the coarse fence, now and then behind an update or ahead of one
        if (bank < RX_BANKS && rx_fence) begin
          int lane;
          lane = 0;
          if ($urandom_range(0, 2) == 0) begin
            upd_valid[bank][lane] = 1'b1;
            upd[bank][lane] = random_update(bank, point_buf);
            lane++;
          end
          upd_valid[bank][lane] = 1'b1;
          upd[bank][lane] = '0;
          upd[bank][lane].fence = 1'b1;
          upd[bank][lane].coarse = 1'b1;
          upd[bank][lane].buf_sel = point_buf;
          if ($urandom_range(0, 9) == 0) begin
            upd_valid[bank][lane+1] = 1'b1;
            upd[bank][lane+1] = random_update(bank, point_buf);
          end
        end
      end
      if (point_left == 0) begin
        if (zphase != Z_COARSE && zphase != Z_MARKED) pstate = P_CLOSE;
      end else begin
        point_left--;
      end
    end else if (pstate == P_CLOSE) begin
      bit room_all;
      room_all = 1;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (int'(fifo_level[bank]) > FIFO_ROOM - 2) room_all = 0;
      end
      if (room_all) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          int lane;
          lane = 0;
          if ($urandom_range(0, 1) == 0) begin
            upd_valid[bank][0] = 1'b1;
            upd[bank][0] = random_update(bank, point_buf);
            lane = 1;
          end
          upd_valid[bank][lane] = 1'b1;
          upd[bank][lane] = '0;
          upd[bank][lane].fence = 1'b1;
          upd[bank][lane].buf_sel = point_buf;
        end
        if (pick_running) cov_close_in_pick++;
        pstate = P_IDLE;
      end
    end

    // lrp_zoom stand-in: the pick ends some cycles after the last coarse bin
    if (pick_pos.valid && pick_pos.slot == SLOTS - 1 && pick_pos.last) begin
      pick_done_wait = $urandom_range(0, 40);
    end
    if (pick_done_wait == 0) begin
      pick_done = 1'b1;
      pick_running = 0;
      cov_picks++;
    end
    if (pick_done_wait >= 0) pick_done_wait--;

    // sequencer: sweep the closed point once its fence has retired
    if (fence_done) begin
      closed_q.push_back(fence_buf);
    end
    if (closed_q.size() > 0 && !sweep_busy && !fence_done) begin
      if (start_delay > 0) begin
        start_delay--;
      end else begin
        sweep_start = 1'b1;
        sweep_buf   = closed_q.pop_front();
        sweep_dump  = $urandom_range(0, 2) == 0;
        points_swept++;
        cov_sweeps[sweep_buf]++;
        start_delay = $urandom_range(0, 30);
      end
    end

    // contexts stand-in: in use from the opening of a point until its buffer is free again
    ctx_busy = pstate != P_IDLE || buf_free != 2'b11 || pick_running || closed_q.size() > 0;
  endtask

  // ------------------------------------------------------------------
  // reference bank point
  // ------------------------------------------------------------------

  // pushes and a sweep start set before a directed cycle last that cycle only
  task automatic directed_cycle();
    check_outputs();
    if (ecc_inj.arm && ecc_inj_done.done) ecc_inj = '0;
    model_step();
    @(negedge clk);
    cycles++;
    upd_valid   = '0;
    upd         = '0;
    sweep_start = 1'b0;
  endtask

  task automatic directed_wait(int count);
    repeat (count) directed_cycle();
  endtask

  task automatic ref_update(int bank, int slot, int bin);
    upd[bank][0] = '0;
    upd[bank][0].buf_sel = 1'b0;
    upd[bank][0].slot = SLOT_W'(slot);
    upd[bank][0].bin = BIN_W'(bin);
    upd[bank][0].hits = HITS_W'($urandom_range(1, EV_LANES));
    for (int lane = 0; lane < EV_LANES; lane++)
      upd[bank][0].res[lane] = RES_W'($urandom_range(0, 31));
    upd_valid[bank][0] = 1'b1;
    directed_cycle();
  endtask

  // the write of a lone update is the only write of its cycle, so a double-bit injection armed
  // ahead of it lands in the reference bank
  task automatic ref_update_flipped(int bank, int slot, int bin);
    int bit_index;
    int count;
    int key;
    ecc_inj = '0;
    ecc_inj.arm = 1'b1;
    ecc_inj.cls = ECC_HIST;
    bit_index = $urandom_range(0, HIST_W + 4);
    ecc_inj.mask[bit_index] = 1'b1;
    ecc_inj.mask[bit_index+1] = 1'b1;
    directed_wait(3);
    ref_update(bank, slot, bin);
    count = 0;
    while (ecc_inj.arm && count < 100) begin
      directed_cycle();
      count++;
    end
    key = key_of(inst_of(bank, 0, bin), word_of(0, bin));
    if (!flip_m.exists(key) || flip_m[key] != 2) begin
      $error("injection missed bank %0d bin %0d", bank, bin);
      errors++;
    end
    directed_wait(10);
  endtask

  // buffer 0 takes reference updates only: an uncorrectable update read from an odd push slot,
  // which the bank ignores, then a flipped word of sub-array 0; the point is halted after its close,
  // so the scrubber reads that word before the sweep
  task automatic ref_bank_point();
    int bank;
    int bin_read;
    int bin_scrub;
    int count;
    bank = REF_BANK0 + $urandom_range(0, 1);
    bin_read = $urandom_range(0, BINS - 1);
    bin_scrub = 4 * $urandom_range(1, BINS / 4 - 1);
    if (bin_scrub / 4 == bin_read / 4) bin_scrub = 4 * (bin_scrub / 4 % (BINS / 4 - 1) + 1);
    upd_valid = '0;
    upd = '0;
    coarse_valid = 1'b0;
    pick_done = 1'b0;
    sweep_start = 1'b0;
    sweep_dump = 1'b0;
    chan_credit = 1'b1;
    dump_ok = 1'b1;
    ctx_busy = 1'b1;
    ecc_inj = '0;
    directed_wait(8);

    // uncorrectable update read
    ref_update_flipped(bank, $urandom_range(0, SLOTS - 1), bin_read);
    ref_update(bank, 2 * $urandom_range(0, SLOTS / 2 - 1) + 1, bin_read);
    directed_wait(10);

    // word for the scrubber
    ref_update_flipped(bank, $urandom_range(0, SLOTS - 1), bin_scrub);

    // close
    for (int b = 0; b < BANKS; b++) begin
      upd_valid[b][0] = 1'b1;
      upd[b][0] = '0;
      upd[b][0].fence = 1'b1;
      upd[b][0].buf_sel = 1'b0;
    end
    directed_cycle();
    count = 0;
    while (own_m[0] != M_CLOSED && count < 100) begin
      directed_cycle();
      count++;
    end

    // a halt may free the context of a closed point ahead of its sweep, and the scrubber then runs
    ctx_busy = 1'b0;
    count = 0;
    while (cov_ref_scrub_ue == 0 && count < 5000) begin
      directed_cycle();
      count++;
    end
    directed_wait(2 * ECC_EV_LAT);
    ctx_busy = 1'b1;
    directed_wait(4);

    // sweep
    sweep_start = 1'b1;
    sweep_buf   = 1'b0;
    directed_cycle();
    count = 0;
    while (own_m[0] != M_FREE && count < 20000) begin
      directed_cycle();
      count++;
    end
    directed_wait(10);
    if (own_m[0] != M_FREE) begin
      $error("reference bank point not swept");
      errors++;
    end
  endtask

  // ------------------------------------------------------------------
  // run
  // ------------------------------------------------------------------

  task automatic apply_reset();
    rst_n = 1'b0;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    pstate = P_IDLE;
    zphase = Z_NONE;
    pick_running = 0;
    pick_done_wait = -1;
    next_buf = 0;
    closed_q.delete();
    start_delay = 0;
    credit_low_left = 0;
    inj_wait = $urandom_range(1, 400);
    inj_armed_m = 0;
  endtask

  int last_progress;
  int progress_mark;

  initial begin
    checks = 0;
    bin_checks = 0;
    pick_bin_checks = 0;
    cov_picks = 0;
    cov_pick_beside_sweep = 0;
    cov_held = 0;
    cov_close_in_pick = 0;
    errors = 0;
    cycles = 0;
    cov_fwd = '{default: 0};
    cov_wait = 0;
    cov_sat_full = 0;
    cov_sat_part = 0;
    cov_fence = 0;
    cov_sweeps = '{default: 0};
    cov_credit_stall = 0;
    cov_dump_stall = 0;
    cov_resets = 0;
    cov_inj = '{default: 0};
    cov_ce = 0;
    cov_upd_ue = 0;
    cov_sweep_ue = 0;
    cov_pick_ue = 0;
    cov_scrub_reads = 0;
    cov_scrub_flips = 0;
    cov_flagged_bins = 0;
    cov_ref_odd_ue = 0;
    cov_ref_scrub_ue = 0;
    cov_ref_flagged = 0;
    ev_checks = 0;
    inj_enable = 1;
    ecc_cfg = '{
        table_scrub: 1'b0,
        hist_scrub: 1'b1,
        interval: ECC_INTERVAL_W'($urandom_range(1, 3))
    };
    points_opened = 0;
    points_swept = 0;
    target_points = 10;
    reset_at_point = $urandom_range(3, 5);
    drive_idle();
    @(negedge clk);
    apply_reset();
    last_progress = 0;
    progress_mark = 0;

    forever begin
      // the present cycle: outputs against the model, then inputs
      check_outputs();
      drive_cycle();
      model_step();
      @(negedge clk);
      cycles++;

      if (points_swept + bin_checks != progress_mark) begin
        progress_mark = points_swept + bin_checks;
        last_progress = cycles;
      end
      if (cycles - last_progress > STALL_LIMIT || cycles > MAX_CYCLES) begin
        $error(
            "watchdog: no progress at cycle %0d (points opened %0d swept %0d, point state %0d, buffers %0d/%0d)",
            cycles, points_opened, points_swept, pstate, own_m[0], own_m[1]);
        errors++;
        break;
      end

      // a reset in the middle of a point leaves data in the arrays for the initial clear to hide
      if (cov_resets == 0 && points_opened >= reset_at_point && pstate == P_OPEN && point_left == 200) begin
        cov_resets++;
        points_opened = 0;
        points_swept  = 0;
        target_points = 14;
        apply_reset();
      end

      if (points_opened == target_points && points_swept == target_points && pstate == P_IDLE &&
          !busy_m && out_m.valid == 0 && d2_m.valid == 0) begin
        break;
      end
    end

    // scrub pass: at INTERVAL 1 the scrubber writes every other cycle, so an injection lands on a
    // scrub write, and the next pass reads the flipped word back
    if (errors == 0) begin
      ecc_cfg.interval = ECC_INTERVAL_W'(1);
      for (int pass = 0; pass < 2; pass++) begin
        inj_enable = 0;
        ecc_inj = '0;
        ecc_inj.arm = 1'b1;
        ecc_inj.cls = ECC_HIST;
        ecc_inj.mask[pass*7] = 1'b1;
        if (pass == 1) ecc_inj.mask[pass*7+1] = 1'b1;
        for (int n = 0; n < 4200; n++) begin
          check_outputs();
          if (ecc_inj.arm && ecc_inj_done.done) ecc_inj = '0;
          model_step();
          @(negedge clk);
          cycles++;
        end
      end
      ref_bank_point();
    end

    $display("cycles %0d, checks %0d, swept bin checks %0d, picked bin checks %0d, errors %0d",
             cycles, checks, bin_checks, pick_bin_checks, errors);
    $display(
        "ecc: injections single/double/on a scrub write %0d/%0d/%0d, corrected reads %0d, uncorrectable update/sweep/pick reads %0d/%0d/%0d",
        cov_inj[0], cov_inj[1], cov_inj[2], cov_ce, cov_upd_ue, cov_sweep_ue, cov_pick_ue);
    $display(
        "ecc: scrub reads %0d, of flipped words %0d, flagged swept bins %0d, cycles with events checked %0d",
        cov_scrub_reads, cov_scrub_flips, cov_flagged_bins, ev_checks);
    $display(
        "ecc: reference banks: uncorrectable reads from odd slots %0d, scrub reads logged %0d, flagged bins %0d",
        cov_ref_odd_ue, cov_ref_scrub_ue, cov_ref_flagged);
    $display(
        "issue: read %0d, forwarded at distance 1/2/3/4/5: %0d/%0d/%0d/%0d/%0d, sub-array waits %0d",
        cov_fwd[0], cov_fwd[1], cov_fwd[2], cov_fwd[3], cov_fwd[4], cov_fwd[5], cov_wait);
    $display("saturation: fully saturated entries %0d, partly saturated %0d", cov_sat_full,
             cov_sat_part);
    $display(
        "fences %0d, sweeps of buffer 0/1: %0d/%0d, credit stalls %0d, dump stalls %0d, resets %0d",
        cov_fence, cov_sweeps[0], cov_sweeps[1], cov_credit_stall, cov_dump_stall, cov_resets);
    $display(
        "picks %0d, pick beside sweep %0d cycles, held bank cycles %0d, closes during a pick %0d",
        cov_picks, cov_pick_beside_sweep, cov_held, cov_close_in_pick);

    // the stimulus must have reached every case it is meant to cover
    if (cov_fwd[1] == 0 || cov_fwd[2] == 0 || cov_fwd[3] == 0 || cov_fwd[4] == 0 ||
        cov_fwd[5] == 0 || cov_wait == 0 || cov_inj[0] == 0 || cov_inj[1] == 0 || cov_inj[2] < 2 ||
        cov_ce == 0 || cov_upd_ue == 0 || cov_sweep_ue == 0 || cov_scrub_reads < 4096 || cov_scrub_flips < 2 ||
        cov_flagged_bins == 0 || cov_ref_odd_ue == 0 || cov_ref_scrub_ue == 0 || cov_ref_flagged == 0 ||
        cov_sat_full == 0 ||
        cov_sat_part == 0 || cov_sweeps[0] < 2 || cov_sweeps[1] < 2 || cov_credit_stall == 0 ||
        cov_dump_stall == 0 || cov_resets == 0 || cov_picks < 4 || cov_pick_beside_sweep == 0 ||
        cov_held == 0 || cov_close_in_pick == 0) begin
      $error("stimulus missed a case it must cover");
      errors++;
    end

    if (errors == 0 && checks > 0 && bin_checks > 0 && pick_bin_checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
