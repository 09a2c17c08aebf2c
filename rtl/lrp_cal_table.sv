module lrp_cal_table
  import lrp_pkg::*;
#(
    parameter int WORDS = TBL_WORDS,
    parameter int DEPTH = 2 ** TBL_ADDR_W
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // load port
    input  logic                           i_load_start,
    input  logic                           i_wr_valid,
    input  tbl_wr_t                        i_wr,
    input  logic                           i_load_done,
    // swap control
    input  logic                           i_point_start,
    input  logic                           i_running,
    input  logic                           i_snap_idle,
    output logic                           o_shadow_ready,
    output logic                           o_start_bank,
    output logic          [           1:0] o_bank_new,
    // snapshot reads
    input  logic                           i_snap_rd,
    input  logic                           i_snap_bank,
    input  logic          [TBL_ADDR_W-1:0] i_snap_addr,
    output logic          [          31:0] o_snap_rdata,
    output logic                           o_snap_ue,
    // factory results, on the active copy
    input  logic                           i_hold,
    input  logic                           i_fac_rd,
    input  logic                           i_fac_wr,
    input  logic          [TBL_ADDR_W-1:0] i_fac_addr,
    input  logic          [          31:0] i_fac_wdata,
    output logic          [          31:0] o_fac_rdata,
    output logic                           o_fac_ue,
    // read-back
    input  logic                           i_rb_req,
    input  logic          [TBL_ADDR_W-1:0] i_rb_addr,
    input  logic                           i_rb_shadow,
    output logic                           o_rb_valid,
    output logic          [          31:0] o_rb_data,
    // memory protection, of which the histogram scrub enable is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ecc_cfg_t                       i_ecc_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ecc_inj_t                       i_ecc_inj,
    output ecc_ev_t                        o_ecc_ev,
    output ecc_inj_done_t                  o_ecc_inj_done,
    output logic                           o_clear_done
);

  localparam int RAM_ADDR_W = $clog2(DEPTH);
  localparam int DATA_W = 32;
  localparam int CODE_W = DATA_W + ecc_check_bits(DATA_W);
  localparam int TIMER_W = 2 ** ECC_INTERVAL_W - 1;

  // active copy and swap, the exchange itself waits while factory results are written
  logic active_r;
  logic shadow_ready_r;
  logic flip_pend_r;
  logic swap_at_start;
  logic swap_idle;
  logic swap;
  logic flip;

  assign swap_at_start = i_point_start && shadow_ready_r && !i_load_start;
  assign swap_idle = !i_running && !i_point_start && i_snap_idle && !i_hold && shadow_ready_r && !i_load_start;
  assign swap = swap_at_start || swap_idle;
  assign flip = !i_hold && (swap ^ flip_pend_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= 1'b0;
      shadow_ready_r <= 1'b0;
      flip_pend_r    <= 1'b0;
    end else begin
      if (flip) begin
        active_r <= !active_r;
      end
      if (i_hold) begin
        flip_pend_r <= flip_pend_r ^ swap;
      end else begin
        flip_pend_r <= 1'b0;
      end
      if (i_load_start || swap) begin
        shadow_ready_r <= 1'b0;
      end else if (i_load_done) begin
        shadow_ready_r <= 1'b1;
      end
    end
  end

  assign o_shadow_ready = shadow_ready_r;
  assign o_start_bank   = active_r ^ flip_pend_r ^ swap_at_start;

  // A factory write is issued three cycles after its read, so it meets that read's decode, and is dropped
  // when the read was uncorrectable. The table drops it rather than the factory, which keeps the decode off the
  // select of the write data.
  logic fac_write;

  assign fac_write = i_fac_wr && !o_fac_ue;

  // a copy enters a new table epoch when it becomes active or takes factory results
  for (genvar b = 0; b < 2; b++) begin : g_new
    assign o_bank_new[b] = (flip && (b != 0) != active_r) || (fac_write && (b != 0) == active_r);
  end

  // table clear after reset, word w of both copies in cycle w
  logic [TBL_ADDR_W-1:0] clear_addr_r;
  logic                  clearing;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_addr_r <= '0;
      clearing     <= 1'b1;
    end else if (clearing) begin
      clear_addr_r <= clear_addr_r + 1'b1;
      if (clear_addr_r == TBL_ADDR_W'(WORDS - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  assign o_clear_done = !clearing;

  // pending read-back
  logic                  rb_pend_r;
  logic [TBL_ADDR_W-1:0] rb_addr_r;
  logic                  rb_shadow_r;
  logic                  rb_bank;
  logic                  rb_issue;

  assign rb_bank = rb_shadow_r ? !active_r : active_r;

  // scrubber position, due flag and write-back
  logic                  scrub_copy_r;
  logic [TBL_ADDR_W-1:0] scrub_word_r;
  logic                  scrub_due_r;
  logic [           2:0] scrub_flight_r;
  logic                  scrub_hit_r;
  logic                  scrub_wb_pend_r;
  logic [    DATA_W-1:0] scrub_wb_data_r;
  logic                  scrub_want;
  logic                  scrub_issue;
  logic                  scrub_wb_issue;
  logic                  scrub_copy_written;

  assign scrub_want = scrub_due_r && i_ecc_cfg.table_scrub && !clearing && !scrub_wb_pend_r && scrub_flight_r == '0;

  // port use per copy: clear, load writes, factory, snapshot reads, read-back, then the scrubber
  logic [1:0]                 ram_en;
  logic [1:0]                 ram_we;
  logic [1:0][TBL_ADDR_W-1:0] ram_addr;
  logic [1:0][    DATA_W-1:0] ram_wdata;
  logic [1:0][    CODE_W-1:0] ram_flip;
  logic [1:0][    DATA_W-1:0] ram_rdata;
  logic [1:0]                 ram_ce;
  logic [1:0]                 ram_ue;
  logic [1:0]                 ram_rvalid;
  logic [1:0]                 rb_hit;
  logic [1:0]                 load_fac_wr;
  logic [1:0]                 scrub_rd;
  logic [1:0]                 scrub_wb;

  for (genvar b = 0; b < 2; b++) begin : g_copy
    logic load_wr;
    logic snap_rd;
    logic fac_use;
    logic busy;

    assign load_wr = i_wr_valid && (b != 0) != active_r;
    assign fac_use = (i_fac_rd || i_fac_wr) && (b != 0) == active_r;
    assign snap_rd = i_snap_rd && (b != 0) == i_snap_bank;
    assign rb_hit[b]      = rb_pend_r && !clearing && (b != 0) == rb_bank && !load_wr && !fac_use && !snap_rd;
    assign busy = clearing || load_wr || fac_use || snap_rd || rb_hit[b];
    assign load_fac_wr[b] = load_wr || (fac_use && fac_write);
    assign scrub_rd[b] = scrub_want && (b != 0) == scrub_copy_r && !busy;
    assign scrub_wb[b] = scrub_wb_pend_r && (b != 0) == scrub_copy_r && !busy;

    always_comb begin
      ram_en[b] = busy || scrub_rd[b] || scrub_wb[b];
      ram_we[b] = clearing || load_fac_wr[b] || scrub_wb[b];
      if (clearing) begin
        ram_addr[b] = clear_addr_r;
      end else if (load_wr) begin
        ram_addr[b] = i_wr.addr;
      end else if (fac_use) begin
        ram_addr[b] = i_fac_addr;
      end else if (snap_rd) begin
        ram_addr[b] = i_snap_addr;
      end else if (rb_hit[b]) begin
        ram_addr[b] = rb_addr_r;
      end else begin
        ram_addr[b] = scrub_word_r;
      end
    end

    // write data selected by the writers alone, since the encoder follows it
    always_comb begin
      if (clearing) begin
        ram_wdata[b] = '0;
      end else if (load_wr) begin
        ram_wdata[b] = i_wr.data;
      end else if (fac_use) begin
        ram_wdata[b] = i_fac_wdata;
      end else begin
        ram_wdata[b] = scrub_wb_data_r;
      end
    end

    lrp_ram_ecc #(
        .DEPTH(DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_en    (ram_en[b]),
        .i_we    (ram_we[b]),
        .i_addr  (ram_addr[b][RAM_ADDR_W-1:0]),
        .i_wdata (ram_wdata[b]),
        .i_flip  (ram_flip[b]),
        .o_rdata (ram_rdata[b]),
        .o_ce    (ram_ce[b]),
        .o_ue    (ram_ue[b]),
        .o_rvalid(ram_rvalid[b])
    );
  end

  assign rb_issue = |rb_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_pend_r <= 1'b0;
    end else if (i_rb_req) begin
      rb_pend_r <= 1'b1;
    end else if (rb_issue) begin
      rb_pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rb_req) begin
      rb_addr_r   <= i_rb_addr;
      rb_shadow_r <= i_rb_shadow;
    end
  end

  // scrub timer, due flag and position
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] tick_mask;
  logic               tick;

  assign tick_mask          = ~({TIMER_W{1'b1}} << i_ecc_cfg.interval);
  assign tick               = (timer_r & tick_mask) == '0;
  assign scrub_issue        = |scrub_rd;
  assign scrub_wb_issue     = |scrub_wb;
  assign scrub_copy_written = load_fac_wr[scrub_copy_r];

  logic scrub_result;
  logic scrub_step;
  logic scrub_cancel;

  assign scrub_result = scrub_flight_r[2];
  assign scrub_cancel = scrub_hit_r || scrub_copy_written;
  assign scrub_step   = (scrub_result && !ram_ce[scrub_copy_r]) || scrub_wb_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r         <= '0;
      scrub_due_r     <= 1'b0;
      scrub_copy_r    <= 1'b0;
      scrub_word_r    <= '0;
      scrub_flight_r  <= '0;
      scrub_hit_r     <= 1'b0;
      scrub_wb_pend_r <= 1'b0;
    end else begin
      timer_r <= timer_r + 1'b1;
      if (scrub_issue) begin
        scrub_due_r <= 1'b0;
      end else if (tick && !clearing) begin
        scrub_due_r <= 1'b1;
      end
      scrub_flight_r <= {scrub_flight_r[1:0], scrub_issue};
      if (scrub_issue) begin
        scrub_hit_r <= 1'b0;
      end else if (scrub_copy_written) begin
        scrub_hit_r <= 1'b1;
      end
      if (scrub_result && ram_ce[scrub_copy_r] && !scrub_cancel) begin
        scrub_wb_pend_r <= 1'b1;
      end else if (scrub_wb_issue || (scrub_wb_pend_r && scrub_copy_written)) begin
        scrub_wb_pend_r <= 1'b0;
      end
      if (scrub_step) begin
        if (scrub_word_r == TBL_ADDR_W'(WORDS - 1)) begin
          scrub_word_r <= '0;
          scrub_copy_r <= !scrub_copy_r;
        end else begin
          scrub_word_r <= scrub_word_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (scrub_result) begin
      scrub_wb_data_r <= ram_rdata[scrub_copy_r];
    end
  end

  // injection: the first write of the class, copy 0 before copy 1
  ecc_inj_t inj_r;
  logic     inj_taken_r;
  logic     inj_armed;
  logic     inj_copy;
  logic     inj_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_r <= '0;
    end else begin
      inj_r <= i_ecc_inj;
    end
  end

  assign inj_armed = inj_r.arm && inj_r.cls == ECC_TABLE && !inj_taken_r;
  assign inj_copy  = !ram_we[0];
  assign inj_take  = inj_armed && (ram_en[0] && ram_we[0] || ram_en[1] && ram_we[1]);

  for (genvar b = 0; b < 2; b++) begin : g_flip
    assign ram_flip[b] = inj_take && inj_copy == (b != 0) ? inj_r.mask[CODE_W-1:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_taken_r    <= 1'b0;
      o_ecc_inj_done <= '0;
    end else begin
      if (!inj_r.arm) begin
        inj_taken_r <= 1'b0;
      end else if (inj_take) begin
        inj_taken_r <= 1'b1;
      end
      o_ecc_inj_done <= '0;
      if (inj_take) begin
        o_ecc_inj_done <= '{done: 1'b1, inst: ECC_INST_W'(inj_copy), word: ram_addr[inj_copy]};
      end
    end
  end

  // events: the word of every read follows it to its decode, then three registers to ECC_EV_LAT
  localparam int EV_REGS = ECC_EV_LAT - ECC_READ_LAT;

  logic    [ECC_READ_LAT-1:0][1:0][TBL_ADDR_W-1:0] word_r;
  ecc_ev_t                                         ev_now;
  ecc_ev_t [     EV_REGS-1:0]                      ev_r;
  logic    [             1:0]                      read_ce;
  logic    [             1:0]                      read_ue;

  always_ff @(posedge i_clk) begin
    word_r <= {word_r[ECC_READ_LAT-2:0], ram_addr};
  end

  always_comb begin
    read_ce        = ram_rvalid & ram_ce;
    read_ue        = ram_rvalid & ram_ue;
    ev_now.ce      = ECC_NUM_W'(read_ce[0]) + ECC_NUM_W'(read_ce[1]);
    ev_now.ue      = ECC_NUM_W'(read_ue[0]) + ECC_NUM_W'(read_ue[1]);
    ev_now.ue_inst = '0;
    ev_now.ue_word = '0;
    if (read_ue != '0) begin
      ev_now.ue_inst = ECC_INST_W'(!read_ue[0]);
      ev_now.ue_word = word_r[ECC_READ_LAT-1][!read_ue[0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_r <= '0;
    end else begin
      ev_r <= {ev_r[EV_REGS-2:0], ev_now};
    end
  end

  assign o_ecc_ev = ev_r[EV_REGS-1];

  // read data three cycles after the access
  logic [2:0] snap_bank_r;
  logic [2:0] fac_bank_r;
  logic [2:0] rb_issue_r;
  logic [2:0] rb_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rb_issue_r <= '0;
      o_rb_valid <= 1'b0;
    end else begin
      rb_issue_r <= {rb_issue_r[1:0], rb_issue};
      o_rb_valid <= rb_issue_r[2];
    end
  end

  always_ff @(posedge i_clk) begin
    snap_bank_r <= {snap_bank_r[1:0], i_snap_bank};
    fac_bank_r  <= {fac_bank_r[1:0], active_r};
    rb_bank_r   <= {rb_bank_r[1:0], rb_bank};
    if (rb_issue_r[2]) begin
      o_rb_data <= ram_rdata[rb_bank_r[2]];
    end
  end

  assign o_snap_rdata = ram_rdata[snap_bank_r[2]];
  assign o_snap_ue    = ram_ue[snap_bank_r[2]];
  assign o_fac_rdata  = ram_rdata[fac_bank_r[2]];
  assign o_fac_ue     = ram_ue[fac_bank_r[2]];

  // Words written by a load or the factory since the scrub read of that word, an account kept apart from
  // the scrubber for the checks below; it is left out of synthesis but kept for the proof.
`ifndef SYNTHESIS
  `define LRP_CAL_TABLE_CHECKS
`elsif FORMAL
  `define LRP_CAL_TABLE_CHECKS
`endif

`ifdef LRP_CAL_TABLE_CHECKS
  logic [1:0][WORDS-1:0] newer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      newer_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < WORDS; w++) begin
          if (ram_en[b] && ram_we[b] && !scrub_wb[b] && int'(ram_addr[b]) == w) begin
            newer_r[b][w] <= 1'b1;
          end else if (scrub_rd[b] && int'(ram_addr[b]) == w) begin
            newer_r[b][w] <= 1'b0;
          end
        end
      end
    end
  end

  logic wb_over_newer;
  logic flight_newer;
  logic pend_newer;

  assign wb_over_newer = scrub_wb_issue && newer_r[scrub_copy_r][scrub_word_r];
  assign flight_newer = scrub_flight_r != '0 && newer_r[scrub_copy_r][scrub_word_r] && !scrub_hit_r;
  assign pend_newer = scrub_wb_pend_r && newer_r[scrub_copy_r][scrub_word_r];
`endif
  `undef LRP_CAL_TABLE_CHECKS

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      p_wb_not_over_newer : assert (!wb_over_newer);
      p_flight_sees_newer : assert (!flight_newer);
      p_pend_not_newer : assert (!pend_newer);
      p_scrub_one_stage :
      assert ($countones(scrub_flight_r) <= 1 && !(scrub_flight_r != '0 && scrub_wb_pend_r));
      p_scrub_word_in_table : assert (scrub_word_r < TBL_ADDR_W'(WORDS));
      p_scrub_after_clear : assert (!clearing || (!scrub_wb_pend_r && scrub_flight_r == '0));
    end
  end
`endif

`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {i_load_start, i_wr_valid, i_load_done, i_point_start, i_snap_rd, i_rb_req}
  ));

  a_no_write_when_ready :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_wr_valid |-> !shadow_ready_r);

  a_write_in_image :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_wr_valid |-> i_wr.addr < TBL_ADDR_W'(WORDS));

  a_snapshot_not_overwritten :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_wr_valid && i_snap_rd |-> i_snap_bank == active_r);

  a_no_load_while_flip_waits :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_wr_valid |-> !flip_pend_r);

  a_factory_alone :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_fac_rd || i_fac_wr |-> i_hold && !i_snap_rd);

  a_one_read_back :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) i_rb_req |-> !rb_pend_r && rb_issue_r == '0);

  a_nothing_during_clear :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      clearing |-> !i_wr_valid && !i_fac_rd && !i_fac_wr && !i_snap_rd);

  a_scrub_one_in_flight :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      scrub_issue |-> !scrub_wb_pend_r && scrub_flight_r == '0 && $onehot(
      scrub_rd
  ));

  a_scrub_write_back_not_over_newer :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !wb_over_newer);

  a_scrub_read_sees_newer :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !flight_newer);

  a_scrub_pending_not_newer :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !pend_newer);

  a_events_known :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !$isunknown(
      {o_ecc_ev, o_ecc_inj_done}
  ));

  a_one_injection :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1) !(ram_flip[0] != '0 && ram_flip[1] != '0));
`endif

endmodule
