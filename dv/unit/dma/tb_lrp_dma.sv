`timescale 1ns / 1ps

module tb_lrp_dma;
  import lrp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam logic [31:0] RING_BASE = 32'h0001_0000;
  localparam logic [31:0] RING_BASE_MOVED = 32'h0002_0000;
  localparam int unsigned RING_SIZE = 8;
  localparam int unsigned TBL_WORDS_N = TBL_WORDS;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;

  always #1 i_clk = !i_clk;

  // dut inputs
  ctx_t [CONTEXTS-1:0] ctx = '0;
  logic running = 1'b1;
  logic [31:0] ring_base = RING_BASE;
  logic [15:0] ring_size = 16'(RING_SIZE);
  logic ring_write = 1'b0;
  logic [15:0] desc_head = '0;
  logic flush_req = 1'b0;
  logic err_clear = 1'b0;
  logic claim_req = 1'b0;
  logic [CTX_W-1:0] claim_ctx = '0;
  logic rec_valid = 1'b0;
  xyz_rec_t rec = '0;

  // dut outputs
  logic [15:0] desc_tail;
  logic flush_done;
  logic flush_refused;
  logic halted;
  logic busy;
  logic [31:0] err_addr;
  logic drop_inc;
  logic evt_desc_done;
  logic evt_drop;
  logic evt_axi_err;
  logic claim_ack;
  logic claim_drop;
  logic ctx_release;
  logic [CTX_W-1:0] release_ctx;
  logic rec_pop;
  logic dump_ok;
  logic tbl_load_start;
  logic tbl_wr_valid;
  tbl_wr_t tbl_wr;
  logic tbl_load_done;
  logic tbl_hold = 1'b0;
  logic factory_active = 1'b0;
  logic tbl_busy;
  logic angle_load_start;
  logic angle_wr_valid;
  angle_wr_t angle_wr;
  logic angle_load_done;

  // axi
  logic awvalid;
  logic awready = 1'b0;
  logic [AXI_ID_W-1:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready = 1'b0;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic bvalid = 1'b0;
  logic bready;
  logic [1:0] bresp = '0;
  logic arvalid;
  logic arready = 1'b0;
  logic [AXI_ID_W-1:0] arid;
  logic [31:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid = 1'b0;
  logic rready;
  logic [127:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;

  sweep_t sweep = '0;
  bin_t [RX_BANKS-1:0] sweep_data = '0;
  bin_t [REF_CHANNELS-1:0] ref_data = '0;
  logic [RX_BANKS-1:0] sweep_ecc = '0;
  logic [REF_CHANNELS-1:0] ref_ecc = '0;
  logic tbl_clear_done = 1'b1;
  ecc_inj_t ecc_inj = '0;
  ecc_ev_t ecc_ev;
  ecc_inj_done_t ecc_inj_done;

  // page masks of both buffers as the zoom unit holds them, read combinationally by beat
  logic mask_buf;
  logic [2:0] mask_beat;
  logic [AXI_DATA_W-1:0] masks;
  logic [PAGES-1:0] page_mask[BUFFERS][RX_CHANNELS] = '{default: '0};
  int mask_reads = 0;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      masks[16*i+:16] = page_mask[mask_buf][8*mask_beat+i];
    end
  end

  lrp_dma u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ctx             (ctx),
      .i_running         (running),
      .i_ring_base       (ring_base),
      .i_ring_size       (ring_size),
      .i_ring_write      (ring_write),
      .i_desc_head       (desc_head),
      .o_desc_tail       (desc_tail),
      .i_flush_req       (flush_req),
      .o_flush_done      (flush_done),
      .o_flush_refused   (flush_refused),
      .i_err_clear       (err_clear),
      .o_halted          (halted),
      .o_busy            (busy),
      .o_err_addr        (err_addr),
      .o_drop_inc        (drop_inc),
      .o_evt_desc_done   (evt_desc_done),
      .o_evt_drop        (evt_drop),
      .o_evt_axi_err     (evt_axi_err),
      .i_claim_req       (claim_req),
      .i_claim_ctx       (claim_ctx),
      .o_claim_ack       (claim_ack),
      .o_claim_drop      (claim_drop),
      .o_ctx_release     (ctx_release),
      .o_release_ctx     (release_ctx),
      .i_rec_valid       (rec_valid),
      .i_rec             (rec),
      .o_rec_pop         (rec_pop),
      .i_sweep           (sweep),
      .i_sweep_data      (sweep_data),
      .i_ref_data        (ref_data),
      .i_sweep_ecc       (sweep_ecc),
      .i_ref_ecc         (ref_ecc),
      .o_dump_ok         (dump_ok),
      .o_mask_buf        (mask_buf),
      .o_mask_beat       (mask_beat),
      .i_masks           (masks),
      .o_tbl_load_start  (tbl_load_start),
      .o_tbl_wr_valid    (tbl_wr_valid),
      .o_tbl_wr          (tbl_wr),
      .o_tbl_load_done   (tbl_load_done),
      .i_tbl_hold        (tbl_hold),
      .i_factory_active  (factory_active),
      .i_tbl_clear_done  (tbl_clear_done),
      .o_tbl_busy        (tbl_busy),
      .o_angle_load_start(angle_load_start),
      .o_angle_wr_valid  (angle_wr_valid),
      .o_angle_wr        (angle_wr),
      .o_angle_load_done (angle_load_done),
      .i_ecc_inj         (ecc_inj),
      .o_ecc_ev          (ecc_ev),
      .o_ecc_inj_done    (ecc_inj_done),
      .o_awvalid         (awvalid),
      .i_awready         (awready),
      .o_awid            (awid),
      .o_awaddr          (awaddr),
      .o_awlen           (awlen),
      .o_awsize          (awsize),
      .o_awburst         (awburst),
      .o_awcache         (awcache),
      .o_awprot          (awprot),
      .o_wvalid          (wvalid),
      .i_wready          (wready),
      .o_wdata           (wdata),
      .o_wstrb           (wstrb),
      .o_wlast           (wlast),
      .i_bvalid          (bvalid),
      .o_bready          (bready),
      .i_bid             ('0),
      .i_bresp           (bresp),
      .o_arvalid         (arvalid),
      .i_arready         (arready),
      .o_arid            (arid),
      .o_araddr          (araddr),
      .o_arlen           (arlen),
      .o_arsize          (arsize),
      .o_arburst         (arburst),
      .o_arcache         (arcache),
      .o_arprot          (arprot),
      .i_rvalid          (rvalid),
      .o_rready          (rready),
      .i_rid             ('0),
      .i_rdata           (rdata),
      .i_rresp           (rresp),
      .i_rlast           (rlast)
  );

  // checking
  int checks = 0;
  int errors = 0;
  longint cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("[%0d] check failed: %s", cycle, what);
    end
  endtask

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", cycle);
      $fatal(1, "TEST FAILED");
    end
  end

  // memory model
  logic [127:0] mem[logic [27:0]];
  int stall_pct = 40;
  logic [31:0] err_lo = 32'hffff_ffff;
  logic [31:0] err_hi = 32'h0;

  logic [31:0] err_wr_lo = 32'hffff_ffff;
  logic [31:0] err_wr_hi = 32'h0;

  function automatic bit in_err(input logic [31:0] addr);
    return addr >= err_lo && addr <= err_hi;
  endfunction

  // writes only, so a descriptor can be read but not written back
  function automatic bit in_wr_err(input logic [31:0] addr);
    return addr >= err_wr_lo && addr <= err_wr_hi;
  endfunction

  function automatic logic [127:0] mem_rd(input logic [31:0] addr);
    if (mem.exists(addr[31:4])) begin
      return mem[addr[31:4]];
    end
    return '0;
  endfunction

  function automatic logic [7:0] mem_byte(input logic [31:0] addr);
    logic [127:0] word;
    word = mem_rd(addr);
    return word[8*addr[3:0]+:8];
  endfunction

  function automatic logic [31:0] mem_word(input logic [31:0] addr);
    logic [127:0] word;
    word = mem_rd(addr);
    return word[32*addr[3:2]+:32];
  endfunction

  task automatic mem_wr_word(input logic [31:0] addr, input logic [31:0] data);
    logic [127:0] word;
    word = mem_rd(addr);
    word[32*addr[3:2]+:32] = data;
    mem[addr[31:4]] = word;
  endtask

  function automatic bit stall();
    return ($urandom % 100) < stall_pct;
  endfunction

  // write channels
  typedef struct {
    logic [31:0] addr;
    int len;
    longint at;
  } burst_t;

  burst_t aw_q[$];
  burst_t aw_log[$];
  // write bursts by start address and length, kept until the point using them is checked
  int aw_seen[logic [31:0]];
  longint last_item_cycle[CONTEXTS];
  int rec_watch[logic [31:0]];
  logic [31:0] pend_rec63_addr;
  longint rec_latency_q[$];
  logic [127:0] w_beats[$];
  int w_len_q[$];
  int w_cur_len = 0;
  logic [1:0] b_q[$];
  int b_delay = 0;
  bit b_hold = 0;
  bit b_hold_err = 0;
  bit w_hold = 0;
  int wr_outstanding = 0;
  int aw_count = 0;

  // transactions in flight at a reset are abandoned, and the memory side is reset with the block
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_q.delete();
      w_beats.delete();
      w_len_q.delete();
      b_q.delete();
      w_cur_len = 0;
      wr_outstanding = 0;
    end else begin
      if (awvalid && awready) begin
        burst_t burst;
        check(awsize == 3'd4 && awburst == 2'b01 && awcache == 4'b0011 && awprot == 0 && awid == 0,
              "aw attributes");
        check(awaddr[3:0] == 0, "aw address aligned");
        check((awaddr[11:4] + awlen) < 256, "aw burst crosses 4 KB");
        burst.addr = awaddr;
        burst.len = int'(awlen) + 1;
        burst.at = cycle;
        aw_log.push_back(burst);
        aw_seen[awaddr] = int'(awlen) + 1;
        dump_order(awaddr, int'(awlen) + 1);
        aw_q.push_back(burst);
        wr_outstanding++;
        aw_count++;
        check(wr_outstanding <= 4, "at most four write bursts outstanding");
      end
      if (wvalid && wready) begin
        check(wstrb == '1, "wstrb all ones");
        w_beats.push_back(wdata);
        w_cur_len++;
        if (wlast) begin
          w_len_q.push_back(w_cur_len);
          w_cur_len = 0;
        end
      end
      while (aw_q.size() != 0 && w_len_q.size() != 0) begin
        burst_t burst;
        int len;
        logic err;
        burst = aw_q.pop_front();
        len   = w_len_q.pop_front();
        check(len == burst.len, "w beats match awlen");
        err = in_err(burst.addr) || in_wr_err(burst.addr);
        if (rec_watch.exists(burst.addr)) begin
          rec_latency_q.push_back(cycle - last_item_cycle[rec_watch[burst.addr]]);
          rec_watch.delete(burst.addr);
        end
        for (int k = 0; k < len; k++) begin
          logic [127:0] beat;
          beat = w_beats.pop_front();
          if (!err) begin
            mem[burst.addr[31:4]+28'(k)] = beat;
          end
        end
        b_q.push_back(err ? 2'b10 : 2'b00);
      end
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        wr_outstanding--;
        void'(b_q.pop_front());
        b_delay = $urandom % 6;
      end else if (!bvalid && b_q.size() != 0 && !b_hold && !(b_hold_err && b_q[0][1])) begin
        if (b_delay > 0) begin
          b_delay--;
        end else if (!stall()) begin
          bvalid <= 1'b1;
          bresp  <= b_q[0];
        end
      end
      awready <= !stall();
      wready  <= !stall() && !w_hold;
    end
  end

  // Dump buffers by base address: a zoom dump point writes its mask block as its first dump burst,
  // split into two halves when it crosses 4 KB, and a point without zoom never writes there.
  typedef enum int {
    DUMP_PLAIN,
    DUMP_MASK_FIRST,
    DUMP_MASK_SECOND,
    DUMP_MASK_DONE
  } dump_kind_e;

  dump_kind_e dump_kind[logic [31:0]];
  // bytes of the records ahead of the histograms, 4096 or 8192 with long records
  int dump_rec_bytes[logic [31:0]];
  // the dump bursts of a point all go out before the first of the next point
  bit dump_closed[logic [31:0]];
  logic [31:0] dump_last_base = '1;
  int mask_bursts = 0;
  int mask_splits = 0;

  function automatic void dump_order(input logic [31:0] addr, input int len);
    foreach (dump_kind[base]) begin
      logic [31:0] mask_at;
      bit split;
      mask_at = base + 32'(dump_rec_bytes[base]) + 32'd270336;
      split   = base[11:6] == 6'h3f;
      if (addr < base + 32'(dump_rec_bytes[base]) || addr >= mask_at + 32'd128) continue;
      if (base != dump_last_base) begin
        check(!dump_closed[base], $sformatf("dump burst of %08x after the next point's", base));
        if (dump_kind.exists(dump_last_base)) dump_closed[dump_last_base] = 1;
        dump_last_base = base;
      end
      case (dump_kind[base])
        DUMP_MASK_FIRST: begin
          check(addr == mask_at && len == (split ? 4 : 8), $sformatf(
                "first dump burst of %08x at %08x, %0d beats: expected the mask block",
                base,
                addr,
                len
                ));
          mask_bursts++;
          if (split) mask_splits++;
          dump_kind[base] = split ? DUMP_MASK_SECOND : DUMP_MASK_DONE;
        end
        DUMP_MASK_SECOND: begin
          check(addr == mask_at + 32'd64 && len == 4, $sformatf(
                "second dump burst of %08x at %08x: expected the rest of the mask block", base, addr
                ));
          dump_kind[base] = DUMP_MASK_DONE;
        end
        default: begin
          check(addr < mask_at, $sformatf("dump burst of %08x at %08x in the mask block", base, addr
                ));
        end
      endcase
    end
  endfunction

  // read channels
  burst_t ar_q[$];
  burst_t ar_log[$];
  int r_beat = 0;
  int rd_outstanding = 0;
  int ar_count = 0;
  bit r_hold = 0;
  // cycles from the AR handshake to the first R beat of the burst, at least
  int r_latency = 1;
  longint r_fire_log[$];

  function automatic bit r_due();
    return r_beat != 0 || cycle + 1 >= ar_q[0].at + longint'(r_latency);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      ar_q.delete();
      r_beat = 0;
      rd_outstanding = 0;
    end else begin
      if (arvalid && arready) begin
        burst_t burst;
        check(arsize == 3'd4 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 0 && arid == 0,
              "ar attributes");
        check((araddr[11:4] + arlen) < 256, "ar burst crosses 4 KB");
        check(arlen < 16, "ar burst at most 16 beats");
        burst.addr = araddr;
        burst.len  = int'(arlen) + 1;
        burst.at   = cycle;
        ar_q.push_back(burst);
        ar_log.push_back(burst);
        rd_outstanding++;
        ar_count++;
        check(rd_outstanding <= 1, "one read burst outstanding");
      end
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        r_fire_log.push_back(cycle);
        r_beat++;
        if (r_beat == ar_q[0].len) begin
          void'(ar_q.pop_front());
          rd_outstanding--;
          r_beat = 0;
        end
      end else if (!rvalid && ar_q.size() != 0 && !r_hold && r_due() && !stall()) begin
        logic [31:0] beat_addr;
        beat_addr = ar_q[0].addr + 32'(16 * r_beat);
        rvalid <= 1'b1;
        rdata  <= mem_rd(beat_addr);
        rresp  <= in_err(ar_q[0].addr) ? 2'b10 : 2'b00;
        rlast  <= r_beat == ar_q[0].len - 1;
      end
      arready <= !stall();
    end
  end

  // expected descriptor write-backs, in ring order
  typedef struct {
    int idx;
    logic [31:0] w[4];
    bit is_point;
    int ctx;
    bit dump;
    bit zoom;
    bit short;
    int point;
    logic [PAGES-1:0] masks[RX_CHANNELS];
    bit long_rec;
    logic [7:0] recs[64][128];
  } wb_exp_t;

  // histograms of dump points, by point number
  typedef bin_t hist_arr_t[CHANNELS*BINS];
  hist_arr_t hists[int];

  // per-bin flags of the sweep, by point number: a channel marked from some bin on, and single bins
  typedef bit flag_arr_t[CHANNELS*BINS];
  flag_arr_t hist_flags[int];
  int flagged_words_checked = 0;

  // the injected dump buffer word of a point, found in memory by its changed data bits and bit 31
  typedef struct {
    bit double;
    int point;
    logic [HIST_W-1:0] mask;
    logic [HIST_W-1:0] data;
    int word;
    int inst;
    int hits;
  } dump_inj_t;

  dump_inj_t dump_inj = '{
      double: 0,
      point: -1,
      mask: '0,
      data: '0,
      word: 0,
      inst: 0,
      hits: 0
  };
  int dump_words_checked = 0;
  bit dump_hold_allowed = 0;
  int dump_ok_low_cycles = 0;

  function automatic logic [31:0] dump_word(input bin_t bin);
    return {1'b0, bin.rsum, 6'b000000, bin.cnt};
  endfunction

  function automatic int dump_mismatches(input logic [31:0] buf_addr, input int point,
                                         input bit long_rec);
    int bad;
    bad = 0;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int b = 0; b < BINS; b++) begin
        logic [31:0] addr;
        logic [31:0] got;
        logic [31:0] want;
        addr = buf_addr + (long_rec ? 32'd8192 : 32'd4096) + 32'(4096 * ch) + 32'(4 * b);
        got  = mem_word(addr);
        want = dump_word(hists[point][ch*BINS+b]);
        if (hist_flags.exists(point) && hist_flags[point][ch*BINS+b]) begin
          want[31] = 1'b1;
          flagged_words_checked++;
        end
        // The injected word is found by its place in the beat and the data written, and it may
        // equal its expected value when the flip is in check bits only.
        if (dump_inj.double && dump_inj.point == point && b % 4 == dump_inj.inst % 4 &&
            hists[point][ch*BINS+b] == dump_inj.data &&
            ((ch < RX_CHANNELS ? ch % 8 : ch - RX_CHANNELS + 8) * 16 + (b / 4) % 16) == dump_inj.word &&
            got == (dump_word(
                bin_t'(hists[point][ch*BINS+b] ^ dump_inj.mask)
            ) | 32'h8000_0000)) begin
          dump_inj.hits++;
        end else if (got != want) begin
          if (bad < 4) begin
            $display("dump ch %0d bin %0d at %08x: %08x expected %08x", ch, b, addr, got, want);
          end
          bad++;
        end
        dump_words_checked++;
      end
    end
    return bad;
  endfunction

  // mask of channel c at bytes 2c and 2c + 1 of the block, empty for a point without fine shots
  function automatic int mask_mismatches(input wb_exp_t exp);
    int bad;
    bad = 0;
    for (int c = 0; c < RX_CHANNELS; c++) begin
      logic [31:0] addr;
      logic [15:0] got;
      logic [15:0] want;
      addr = exp.w[0] + (exp.long_rec ? 32'd278528 : 32'd274432) + 32'(2 * c);
      got  = {mem_byte(addr + 1), mem_byte(addr)};
      want = exp.short ? 16'h0000 : exp.masks[c];
      if (got != want) begin
        if (bad < 4)
          $display("mask of channel %0d at %08x: %04x expected %04x", c, addr, got, want);
        bad++;
      end
      mask_reads++;
    end
    return bad;
  endfunction

  // records of a point in memory, byte-exact: 64 bytes at w0 + 64 c, or 128 at w0 + 128 c
  function automatic int record_mismatches(input wb_exp_t exp, input bit verbose = 0);
    int bad;
    int size;
    size = exp.long_rec ? 128 : 64;
    bad  = 0;
    for (int ch = 0; ch < 64; ch++) begin
      for (int b = 0; b < size; b++) begin
        logic [31:0] addr;
        addr = exp.w[0] + 32'(size * ch + b);
        if (mem_byte(addr) != exp.recs[ch][b]) begin
          if (verbose && bad < 4) begin
            $display("record ch %0d byte %0d: %02x expected %02x", ch, b, mem_byte(addr),
                     exp.recs[ch][b]);
          end
          bad++;
        end
      end
    end
    return bad;
  endfunction

  // every record is one 4-beat burst, or two for a long record, and nothing else lands among them
  function automatic bit record_bursts_ok(input wb_exp_t exp);
    int region;
    int found;
    bit ok;
    region = exp.long_rec ? 8192 : 4096;
    ok = 1;
    found = 0;
    for (int k = 0; k < region / 64; k++) begin
      logic [31:0] addr;
      addr = exp.w[0] + 32'(64 * k);
      if (!aw_seen.exists(addr) || aw_seen[addr] != 4) begin
        if (ok) $display("record burst at %08x missing or not 4 beats", addr);
        ok = 0;
      end
    end
    foreach (aw_seen[addr]) begin
      if (addr >= exp.w[0] && addr < exp.w[0] + 32'(region)) found++;
    end
    for (int k = 0; k < region / 64; k++) aw_seen.delete(exp.w[0] + 32'(64 * k));
    return ok && found == region / 64;
  endfunction

  int long_points_checked = 0;

  wb_exp_t wb_q[$];
  longint wb_latency_q[$];
  int desc_done_count = 0;
  int drop_count = 0;
  int exp_drops = 0;
  bit [CONTEXTS-1:0] ctx_used = '0;
  bit [CONTEXTS-1:0] release_ok = '0;
  int credits = 4;
  int wb_err_ctx = -1;
  bit [CONTEXTS-1:0] in_flight = '0;
  int in_flight_max = 0;
  int claim_acks = 0;
  int evt_count_axi_err = 0;
  longint dump_sweep_q[$];

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (evt_desc_done) begin
        wb_exp_t exp;
        desc_done_count++;
        check(wb_q.size() != 0, "write-back expected");
        if (wb_q.size() != 0) begin
          logic [31:0] daddr;
          exp   = wb_q.pop_front();
          daddr = ring_base + 32'(16 * exp.idx);
          for (int k = 0; k < 4; k++) begin
            check(mem_word(daddr + 32'(4 * k)) == exp.w[k], $sformatf(
                  "descriptor %0d word %0d: %08x, expected %08x",
                  exp.idx,
                  k,
                  mem_word(
                      daddr + 32'(4 * k)
                  ),
                  exp.w[k]
                  ));
          end
          check(desc_tail == 16'((exp.idx + 1) % int'(ring_size)), "tail after write-back");
          if (exp.is_point) begin
            int bad;
            bad = 0;
            bad = record_mismatches(exp, 1);
            check(bad == 0, $sformatf("records of descriptor %0d byte-exact", exp.idx));
            check(record_bursts_ok(exp), $sformatf("record bursts of descriptor %0d", exp.idx));
            if (exp.long_rec) long_points_checked++;
            if (exp.dump) begin
              check(dump_mismatches(exp.w[0], exp.point, exp.long_rec) == 0, $sformatf(
                    "histograms of descriptor %0d word-exact", exp.idx));
            end
            if (exp.dump && exp.zoom) begin
              check(mask_mismatches(exp) == 0, $sformatf("mask block of descriptor %0d", exp.idx));
            end
            if (!exp.dump) begin
              wb_latency_q.push_back(cycle - last_item_cycle[exp.ctx]);
            end
            release_ok[exp.ctx] = 1'b1;
          end
        end
      end
      // a failed write-back of a claimed point releases its context after the error
      if (evt_axi_err && wb_err_ctx >= 0) begin
        release_ok[wb_err_ctx] = 1'b1;
        wb_err_ctx = -1;
      end
      if (claim_ack) begin
        claim_acks++;
        if (!claim_drop) begin
          in_flight[claim_ctx] = 1'b1;
          if ($countones(in_flight) > in_flight_max) begin
            in_flight_max = $countones(in_flight);
          end
        end
      end
      if (ctx_release) begin
        in_flight[release_ctx] = 1'b0;
        check(release_ok[release_ctx] && ctx_used[release_ctx], $sformatf(
              "release of context %0d expected", release_ctx));
        release_ok[release_ctx] = 1'b0;
        ctx_used[release_ctx]   = 1'b0;
      end
      if (evt_axi_err) begin
        evt_count_axi_err++;
      end
      if (drop_inc) begin
        drop_count++;
        check(evt_drop, "drop event with the count");
      end
      if (rec_pop) begin
        credits++;
        check(credits <= 4, "record credit returned once");
      end
      check(dump_ok || dump_hold_allowed, "dump_ok high outside a claimed dump sweep");
      if (!dump_ok) begin
        dump_ok_low_cycles++;
      end
    end
  end

  // table load monitor
  logic [31:0] tbl_image[TBL_WORDS_N];
  int tbl_idx = 0;
  int tbl_loads = 0;
  int tbl_starts = 0;
  int tbl_words_written = 0;
  bit tbl_active = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (tbl_load_start) begin
        tbl_starts++;
        check(!tbl_active, "table load start once");
        tbl_active = 1;
        tbl_idx = 0;
      end
      if (tbl_load_start || tbl_wr_valid || tbl_load_done) begin
        check(tbl_busy, "load busy from its start through its done pulse");
      end
      if (!tbl_active && !tbl_load_start && !tbl_load_done) begin
        check(!tbl_busy, "load busy only during a load");
      end
      if (tbl_wr_valid) begin
        check(tbl_active, "table write inside a load");
        check(!tbl_hold, "no table write while held");
        check(tbl_wr.addr == TBL_ADDR_W'(tbl_idx) && tbl_wr.data == tbl_image[tbl_idx], $sformatf(
              "table word %0d: addr %0d data %08x, expected %08x",
              tbl_idx,
              tbl_wr.addr,
              tbl_wr.data,
              tbl_image[tbl_idx]
              ));
        tbl_idx++;
        tbl_words_written++;
      end
      if (tbl_load_done) begin
        check(tbl_active && tbl_idx == TBL_WORDS_N, "table load done after 1072 words");
        tbl_active = 0;
        tbl_loads++;
      end
    end
  end

  // first cycle of the latest end of the table clear
  longint clear_end_cycle = -1;
  logic clear_done_q = 1'b1;

  always @(posedge i_clk) begin
    if (tbl_clear_done && !clear_done_q) clear_end_cycle = cycle;
    clear_done_q <= tbl_clear_done;
  end

  // whether the last ring write met the engine evaluating a descriptor (state 2 of its engine)
  bit evaluated_at_strobe;

  always @(posedge i_clk) begin
    if (ring_write) evaluated_at_strobe = int'(u_dut.u_ring.eng_r) == 2;
  end

  // Dump buffer macros as the ECC note gives them: instance 4 half + word, a read issued in cycle t
  // handed over in cycle t + 6, and an armed injection taken by the first write from the second
  // cycle after the arming, the lowest instance written in that cycle.
  localparam int unsigned DUMP_MACROS = 8;
  localparam int unsigned DUMP_WORDS = 256;

  logic [DUMP_MACROS-1:0] dram_en;
  logic [DUMP_MACROS-1:0] dram_we;
  logic [DUMP_MACROS-1:0][7:0] dram_addr;
  logic [DUMP_MACROS-1:0][HIST_W-1:0] dram_wdata;

  for (genvar h = 0; h < 2; h++) begin : g_dram_half
    for (genvar w = 0; w < 4; w++) begin : g_dram_word
      assign dram_en[4*h+w] = u_dut.u_dump.g_half[h].g_word[w].u_ram.i_en;
      assign dram_we[4*h+w] = u_dut.u_dump.g_half[h].g_word[w].u_ram.i_we;
      assign dram_addr[4*h+w] = u_dut.u_dump.g_half[h].g_word[w].u_ram.i_addr;
      assign dram_wdata[4*h+w] = u_dut.u_dump.g_half[h].g_word[w].u_ram.i_wdata;
    end
  end

  typedef struct {
    int ce;
    int ue;
    int inst;
    int word;
  } ev_exp_t;

  int dram_flips[DUMP_MACROS][DUMP_WORDS] = '{default: 0};
  ev_exp_t ev_exp[longint];
  longint ecc_cycle = 0;
  bit inj_seen = 0;
  longint inj_from = 0;
  bit inj_taken = 0;
  longint inj_done_at = -1;
  int inj_done_inst = 0;
  int inj_done_word = 0;
  logic [HIST_W-1:0] inj_done_data = '0;
  int ev_ce_seen = 0;
  int ev_ue_seen = 0;
  int inj_done_seen = 0;
  int dump_reads = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_exp.delete();
      inj_seen = 0;
      inj_taken = 0;
      inj_done_at = -1;
    end else begin
      ev_exp_t ev;
      ev = '{ce: 0, ue: 0, inst: 0, word: 0};

      // arming
      if (ecc_inj.arm && ecc_inj.cls == ECC_DUMP) begin
        if (!inj_seen) begin
          inj_seen = 1;
          inj_from = ecc_cycle + 1;
        end
      end else begin
        inj_seen  = 0;
        inj_taken = 0;
      end

      // writes: the lowest instance of the first write cycle takes an armed injection
      for (int i = 0; i < DUMP_MACROS; i++) begin
        if (dram_en[i] && dram_we[i]) begin
          int weight;
          weight = 0;
          if (inj_seen && !inj_taken && ecc_cycle >= inj_from) begin
            weight = $countones(ecc_inj.mask[30:0]);
            inj_taken = 1;
            inj_done_at = ecc_cycle + 1;
            inj_done_inst = i;
            inj_done_word = int'(dram_addr[i]);
            inj_done_data = dram_wdata[i];
          end
          dram_flips[i][dram_addr[i]] = weight;
        end
      end

      // reads, counted six cycles later
      for (int i = 0; i < DUMP_MACROS; i++) begin
        if (dram_en[i] && !dram_we[i]) begin
          dump_reads++;
          if (dram_flips[i][dram_addr[i]] == 1) begin
            ev.ce++;
          end else if (dram_flips[i][dram_addr[i]] >= 2) begin
            if (ev.ue == 0) begin
              ev.inst = i;
              ev.word = int'(dram_addr[i]);
            end
            ev.ue++;
          end
        end
      end
      if (ev.ce != 0 || ev.ue != 0) begin
        ev_exp[ecc_cycle+ECC_EV_LAT] = ev;
      end

      // the event and the injection report of this cycle
      ev = '{ce: 0, ue: 0, inst: 0, word: 0};
      if (ev_exp.exists(ecc_cycle)) begin
        ev = ev_exp[ecc_cycle];
        ev_exp.delete(ecc_cycle);
      end
      check(
          int'(ecc_ev.ce) == ev.ce && int'(ecc_ev.ue) == ev.ue &&
            (ev.ue == 0 || (int'(ecc_ev.ue_inst) == ev.inst && int'(ecc_ev.ue_word) == ev.word)),
          $sformatf(
          "dump ECC event ce %0d ue %0d inst %0d word %0d, expected %0d %0d %0d %0d",
          ecc_ev.ce,
          ecc_ev.ue,
          ecc_ev.ue_inst,
          ecc_ev.ue_word,
          ev.ce,
          ev.ue,
          ev.inst,
          ev.word
          ));
      ev_ce_seen += int'(ecc_ev.ce);
      ev_ue_seen += int'(ecc_ev.ue);
      check(ecc_inj_done.done == (inj_done_at == ecc_cycle), $sformatf(
            "dump injection report %0d, expected %0d", ecc_inj_done.done, inj_done_at == ecc_cycle
            ));
      if (inj_done_at == ecc_cycle) begin
        inj_done_seen++;
        check(int'(ecc_inj_done.inst) == inj_done_inst && int'(ecc_inj_done.word) == inj_done_word,
              $sformatf(
              "dump injection at instance %0d word %0d, expected %0d %0d",
              ecc_inj_done.inst,
              ecc_inj_done.word,
              inj_done_inst,
              inj_done_word
              ));
      end
    end
    ecc_cycle++;
  end

  // arm an injection as the register would, and disarm once it is reported
  task automatic inject_dump(input int point, input int bit_n, input bit double,
                             input logic [1:0] cls = ECC_DUMP);
    ecc_inj_t inj;
    int n;
    inj.arm  = 1'b1;
    inj.cls  = cls;
    inj.mask = ECC_CODE_MAX'(1) << bit_n;
    if (double) begin
      inj.mask |= ECC_CODE_MAX'(1) << (bit_n + 1);
    end
    @(posedge i_clk);
    ecc_inj <= inj;
    n = 0;
    while (!ecc_inj_done.done && n < 400) begin
      @(posedge i_clk);
      n++;
    end
    if (cls == ECC_DUMP) begin
      check(ecc_inj_done.done, "dump injection taken");
      dump_inj.double = double;
      dump_inj.point  = point;
      dump_inj.mask   = inj.mask[HIST_W-1:0];
      dump_inj.word   = int'(ecc_inj_done.word);
      dump_inj.data   = inj_done_data;
      dump_inj.inst   = int'(ecc_inj_done.inst);
      dump_inj.hits   = 0;
    end
    repeat (2) @(posedge i_clk);
    ecc_inj <= '0;
    repeat (3) @(posedge i_clk);
  endtask

  // Angle load monitor: a start pulse for every ANGLE descriptor taken, in ring order, rows 0 to 63
  // of its image in order, and the done pulse only after all 64 rows. A descriptor that fails its
  // checks starts a load without rows, and a start while a load runs abandons it.
  typedef struct {
    logic [31:0] image[ANGLE_ROWS];
    bit good;
  } angle_exp_t;

  angle_exp_t angle_q[$];
  angle_exp_t angle_cur;
  int angle_idx = 0;
  int angle_starts = 0;
  int angle_loads = 0;
  int angle_rows_written = 0;
  bit angle_active = 0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (angle_load_start) begin
        check(!angle_wr_valid && !angle_load_done, "angle load start alone");
        check(angle_q.size() != 0, "angle load start of a posted descriptor");
        if (angle_q.size() != 0) angle_cur = angle_q.pop_front();
        angle_active = angle_cur.good;
        angle_idx = 0;
        angle_starts++;
      end else if (angle_wr_valid) begin
        check(angle_active, "angle row inside a load that passed its checks");
        check(!tbl_wr_valid, "angle row and table word never together");
        check(
            angle_wr.addr == ANGLE_ADDR_W'(angle_idx) &&
                  angle_wr.data == angle_cur.image[angle_idx % ANGLE_ROWS],
            $sformatf(
            "angle row %0d: addr %0d data %08x, expected %08x",
            angle_idx,
            angle_wr.addr,
            angle_wr.data,
            angle_cur.image[angle_idx%ANGLE_ROWS]
            ));
        check(angle_idx < ANGLE_ROWS, "at most 64 angle rows per load");
        angle_idx++;
        angle_rows_written++;
      end
      // SHADOW_READY is set in the cycle after the last row is written, so the done pulse comes
      // with that row
      if (angle_load_done) begin
        check(angle_active && angle_idx == ANGLE_ROWS, $sformatf(
              "angle load done after %0d rows, expected 64", angle_idx));
        check(angle_wr_valid && angle_wr.addr == ANGLE_ADDR_W'(ANGLE_ROWS - 1),
              "angle load done in the cycle of the last row");
        angle_active = 0;
        angle_loads++;
      end
    end
  end

  // descriptor set-up
  logic [15:0] head_model = '0;

  task automatic put_desc(input logic [31:0] daddr, input logic [31:0] desc[3]);
    mem_wr_word(daddr, desc[0]);
    mem_wr_word(daddr + 4, desc[1]);
    mem_wr_word(daddr + 8, desc[2]);
    mem_wr_word(daddr + 12, 32'hdead_beef);
  endtask

  task automatic post_desc(input logic [31:0] w0, input logic [31:0] w1, input logic [31:0] w2);
    put_desc(ring_base + 32'(16 * int'(head_model)), '{w0, w1, w2});
    head_model = 16'((int'(head_model) + 1) % int'(ring_size));
  endtask

  task automatic publish_head();
    @(posedge i_clk);
    desc_head <= head_model;
  endtask

  int desc_fetch_idx = 0;

  function automatic int take_idx();
    int idx;
    idx = desc_fetch_idx;
    desc_fetch_idx = (desc_fetch_idx + 1) % int'(ring_size);
    return idx;
  endfunction

  // record model
  typedef struct {xyz_rec_t items[$];} chan_items_t;

  // transform fields of a point as the transform hands them on
  typedef struct {
    bit on;
    bit no_angle;
    logic [ANGLE_W-1:0] alpha;
    logic [SWAPS_W-1:0] swaps;
  } xyz_point_t;

  // items of the flag and TIME cases
  int items_pass_on;
  int items_support_on;
  int items_mark_off;
  int items_coinc_drop;
  int items_flag15;
  int items_long_echo;
  int items_long_no_angle;

  // Record of one channel from its items. A long record adds four 16-byte slots: X, Y, Z and SCAN
  // (alpha in [15:0], SWAPS in [23:16], NO_ANGLE in [24]) of echo slot i at byte 64 + 16 i, with
  // zero coordinates and SWAPS under NO_ANGLE, and zero slots past ECHO_COUNT.
  function automatic void build_record(
      input chan_items_t ci, input logic [31:0] point, input logic [11:0] temp, input bit zoom,
      input int n_fine, input bit short, input bit long_rec, output logic [7:0] rec_b[128]);
    logic [15:0] flags;
    int count;
    coinc_rec_t last_item;
    flags = '0;
    count = 0;
    foreach (rec_b[b]) rec_b[b] = 8'h00;
    foreach (ci.items[k]) begin
      coinc_rec_t item;
      item = ci.items[k].item;
      // bits 0 to 14 of the items, and bit 15 only in a long record
      flags |= item.rec.flags & (long_rec ? 16'hffff : 16'h7fff);
      if (item.rec.has_echo && count < 4) begin
        int base;
        logic [31:0] time_word;
        base = 16 + 12 * count;
        // TIME: time16 in [20:0], and with the filter on the support in [30:28] and pass in [31]
        time_word = 32'(item.rec.time16);
        if (item.coinc_on) begin
          time_word = time_word | (32'(item.support) << 28) | (32'(item.pass) << 31);
        end
        for (int b = 0; b < 4; b++) rec_b[base+b] = item.rec.range16[8*b+:8];
        for (int b = 0; b < 4; b++) rec_b[base+4+b] = time_word[8*b+:8];
        for (int b = 0; b < 2; b++) rec_b[base+8+b] = item.rec.sig[8*b+:8];
        for (int b = 0; b < 2; b++) rec_b[base+10+b] = item.rec.width[8*b+:8];
        if (long_rec) begin
          logic [31:0] coord[4];
          bit no_angle;
          no_angle = item.rec.flags.no_angle;
          coord[0] = no_angle ? 32'h0 : ci.items[k].x;
          coord[1] = no_angle ? 32'h0 : ci.items[k].y;
          coord[2] = no_angle ? 32'h0 : ci.items[k].z;
          coord[3] = {7'h00, no_angle, no_angle ? 8'h00 : ci.items[k].swaps, ci.items[k].alpha};
          for (int w = 0; w < 4; w++) begin
            for (int b = 0; b < 4; b++) rec_b[64+16*count+4*w+b] = coord[w][8*b+:8];
          end
        end
        count++;
      end
    end
    last_item = ci.items[ci.items.size()-1].item;
    for (int b = 0; b < 4; b++) rec_b[b] = point[8*b+:8];
    rec_b[4]  = flags[7:0];
    rec_b[5]  = flags[15:8];
    rec_b[6]  = 8'(last_item.rec.chan);
    rec_b[7]  = 8'(count);
    rec_b[8]  = temp[7:0];
    rec_b[9]  = 8'(temp[11:8]);
    rec_b[10] = last_item.rec.bsum[13:6];
    rec_b[11] = last_item.rec.bsum[21:14];
    rec_b[12] = last_item.rec.ref_missing;
    rec_b[13] = last_item.rec.ref_double;
    // FINE_SHOTS and ZOOM_SHORT of a zoom point
    if (zoom) begin
      rec_b[5]  = rec_b[5] | (short ? 8'h20 : 8'h00);
      rec_b[14] = 8'(n_fine);
      rec_b[15] = 8'(n_fine >> 8);
    end
  endfunction

  // An item as the transform hands it on: bit 15 random while the transform is off, where it must not
  // reach FLAGS, and NO_ANGLE for every item of a point without table. Coordinates of an echo take
  // any value, and SWAPS is random, so under NO_ANGLE both must read 0 in the record.
  function automatic xyz_rec_t xyz_item(input coinc_rec_t item, input xyz_point_t xp);
    xyz_rec_t out;
    out = '0;
    out.item = item;
    out.xyz_on = xp.on;
    out.alpha = xp.alpha;
    out.swaps = xp.swaps;
    if (xp.on) begin
      out.item.rec.flags.no_angle = xp.no_angle;
      // under NO_ANGLE the coordinates must not reach the record even if they are not zero
      if (item.rec.has_echo) begin
        out.x = XYZ_W'($urandom);
        out.y = XYZ_W'($urandom);
        out.z = XYZ_W'($urandom);
        items_long_echo++;
      end
      if (xp.no_angle) items_long_no_angle++;
    end else begin
      out.item.rec.flags.no_angle = 1'($urandom);
      if (out.item.rec.flags.no_angle) items_flag15++;
    end
    return out;
  endfunction

  // One channel of record items as the filter sends them: up to four echoes or one item without echo.
  // Support and pass are random also with the filter off, where they must not reach TIME.
  function automatic chan_items_t gen_chan(input int c, input int ch, input bit coinc_on,
                                           input xyz_point_t xp);
    chan_items_t ci;
    int echoes;
    logic [BSUM_W-1:0] bsum;
    logic [7:0] missing;
    logic [7:0] dbl;
    echoes = $urandom % 5;
    bsum = BSUM_W'($urandom);
    missing = 8'($urandom);
    dbl = 8'($urandom);
    for (int k = 0; k < echoes; k++) begin
      coinc_rec_t item;
      item = '0;
      item.rec.ctx = CTX_W'(c);
      item.rec.chan = CH_W'(ch);
      item.rec.has_echo = 1'b1;
      item.rec.flags = rec_flags_t'(16'($urandom) & 16'hdfff);
      item.rec.bsum = bsum;
      item.rec.ref_missing = missing;
      item.rec.ref_double = dbl;
      item.rec.time16 = TIME_W'($urandom);
      item.rec.sig = 16'($urandom);
      item.rec.width = 16'($urandom);
      item.rec.range16 = $urandom;
      item.coinc_on = coinc_on;
      item.support = SUPPORT_W'($urandom_range(COINC_NEIGHBOURS));
      item.pass = 1'($urandom);
      if (coinc_on && item.pass) items_pass_on++;
      if (coinc_on && item.support != 0) items_support_on++;
      if (!coinc_on && (item.pass || item.support != 0)) items_mark_off++;
      if (item.rec.flags.coinc_drop) items_coinc_drop++;
      ci.items.push_back(xyz_item(item, xp));
    end
    if (ci.items.size() == 0) begin
      coinc_rec_t item;
      item = '0;
      item.rec.ctx = CTX_W'(c);
      item.rec.chan = CH_W'(ch);
      item.rec.flags = rec_flags_t'(16'($urandom) & 16'hdfff);
      item.rec.bsum = bsum;
      item.rec.ref_missing = missing;
      item.rec.ref_double = dbl;
      item.coinc_on = coinc_on;
      if (item.rec.flags.coinc_drop) items_coinc_drop++;
      ci.items.push_back(xyz_item(item, xp));
    end
    ci.items[ci.items.size()-1].item.rec.last = 1'b1;
    return ci;
  endfunction

  // set by a reset in the middle of a point, which ends the item and claim threads
  bit send_abort = 0;

  // send the 64 channels of one point under the upstream credit rule
  task automatic send_items(input int c, input chan_items_t chans[64], input bit arm_release);
    for (int ch = 0; ch < 64; ch++) begin
      while (credits == 0 && !send_abort) @(posedge i_clk);
      if (send_abort) break;
      credits--;
      foreach (chans[ch].items[k]) begin
        @(posedge i_clk);
        if (send_abort) break;
        rec_valid <= 1'b1;
        rec <= chans[ch].items[k];
        // a dropped or aborted point releases its context after this item
        if (arm_release && ch == 63 && chans[ch].items[k].item.rec.last) begin
          release_ok[c] = 1'b1;
        end
        if (ch == 63 && chans[ch].items[k].item.rec.last) begin
          last_item_cycle[c] = cycle + 1;
        end
        if ($urandom % 3 == 0) begin
          @(posedge i_clk);
          rec_valid <= 1'b0;
          repeat ($urandom % 4) @(posedge i_clk);
        end
      end
      @(posedge i_clk);
      rec_valid <= 1'b0;
    end
  endtask

  int point_number = 0;

  function automatic int free_ctx();
    for (int c = 0; c < CONTEXTS; c++) begin
      if (!ctx_used[c]) return c;
    end
    return -1;
  endfunction

  // items of claimed points not yet sent, by context
  chan_items_t pend_chans[CONTEXTS][64];
  int claimed_point[CONTEXTS];
  wb_exp_t last_exp;

  // claim of one point; expect: 0 claimed, 1 dropped
  task automatic claim_point(input bit expect_drop, input logic [31:0] desc_w[3],
                             input logic [2:0] wb_code, input bit wb_expected, output int c,
                             input bit dump = 0, input bit zoom = 0, input int n_fine = 0,
                             input bit short = 0, input bit xyz = 0, input bit no_angle = 0);
    wb_exp_t exp;
    logic [11:0] temp;
    int wait_cycles;
    bit coinc_on;
    xyz_point_t xp;
    wait_cycles = 0;
    while (free_ctx() < 0) begin
      @(posedge i_clk);
      wait_cycles++;
      if (wait_cycles > 200000) $fatal(1, "no free context");
    end
    c = free_ctx();
    ctx_used[c] = 1'b1;
    temp = 12'($urandom);
    @(posedge i_clk);
    ctx[c].point <= 32'(point_number) | 32'h5a00_0000;
    ctx[c].temp <= temp;
    ctx[c].cfg.dump <= dump;
    ctx[c].cfg.zoom <= zoom;
    ctx[c].n_fine <= SHOTS_W'(n_fine);
    ctx[c].zoom_short <= short;
    ctx[c].buf_sel <= 1'(point_number);
    ctx[c].cfg.xyz <= xyz;
    xp.on = xyz;
    xp.no_angle = no_angle;
    xp.alpha = ANGLE_W'($urandom);
    xp.swaps = SWAPS_W'($urandom);
    ctx[c].alpha <= xp.alpha;
    exp.zoom = zoom;
    exp.short = short;
    exp.long_rec = xyz;
    // the masks of the point's buffer, held from here until the next pick of that buffer
    for (int ch = 0; ch < RX_CHANNELS; ch++) begin
      if (zoom) page_mask[point_number%2][ch] = PAGES'($urandom);
      exp.masks[ch] = page_mask[point_number%2][ch];
    end
    if (dump && !expect_drop) begin
      dump_kind[desc_w[0]] = zoom ? DUMP_MASK_FIRST : DUMP_PLAIN;
      dump_closed[desc_w[0]] = 0;
      dump_rec_bytes[desc_w[0]] = xyz ? 8192 : 4096;
    end
    // a long record must overwrite every byte of its slots, so its buffer starts with garbage
    if (xyz && !expect_drop) begin
      for (int k = 0; k < 8192 / 16; k++)
      mem[desc_w[0][31:4]+28'(k)] = {$urandom, $urandom, $urandom, $urandom};
    end
    @(posedge i_clk);
    claim_req <= 1'b1;
    claim_ctx <= CTX_W'(c);
    do @(posedge i_clk); while (!claim_ack && !send_abort);
    claim_req <= 1'b0;
    // dump credit may hold the sweep from the claim on
    if (dump && !claim_drop) begin
      dump_hold_allowed = 1;
    end
    check(claim_drop == expect_drop, $sformatf(
          "point %0d claim drop %0d, expected %0d", point_number, claim_drop, expect_drop));
    if (expect_drop) begin
      exp_drops++;
    end
    exp.idx = wb_expected ? take_idx() : desc_fetch_idx;
    exp.w[0] = desc_w[0];
    exp.w[1] = desc_w[1];
    exp.w[2] = desc_w[2];
    exp.w[3] = {16'(point_number), 12'h0, wb_code, 1'b1};
    exp.is_point = !expect_drop;
    exp.ctx = c;
    exp.dump = dump && !expect_drop;
    pend_rec63_addr = desc_w[0] + (xyz ? 32'(128 * 63 + 64) : 32'(64 * 63));
    exp.point = point_number;
    claimed_point[c] = point_number;
    if (dump) begin
      hist_arr_t h;
      foreach (h[k]) begin
        h[k].cnt  = CNT_W'($urandom);
        h[k].rsum = RSUM_W'($urandom);
      end
      hists[point_number] = h;
      begin
        flag_arr_t f;
        for (int ch = 0; ch < CHANNELS; ch++) begin
          int from;
          from = $urandom % 8 == 0 ? $urandom_range(0, BINS - 1) : BINS;
          for (int b = 0; b < BINS; b++) begin
            f[ch*BINS+b] = b >= from || $urandom % 1024 == 0;
          end
        end
        hist_flags[point_number] = f;
      end
    end
    // COINC_CFG.ENABLE of the point, the same in all its records
    coinc_on = 1'($urandom);
    for (int ch = 0; ch < 64; ch++) begin
      pend_chans[c][ch] = gen_chan(c, ch, coinc_on, xp);
      if (!expect_drop) begin
        logic [7:0] rec_b[128];
        build_record(pend_chans[c][ch], 32'(point_number) | 32'h5a00_0000, temp, zoom, n_fine,
                     short, xyz, rec_b);
        foreach (rec_b[b]) exp.recs[ch][b] = rec_b[b];
      end
    end
    if (wb_expected) begin
      wb_q.push_back(exp);
    end
    last_exp = exp;
    point_number++;
  endtask

  task automatic send_point(input int c, input bit arm_release);
    send_items(c, pend_chans[c], arm_release);
  endtask

  // one point: claim, then items
  task automatic run_point(input bit expect_drop, input logic [31:0] desc_w[3],
                           input logic [2:0] wb_code, input bit wb_expected,
                           input bit no_release = 0, input bit xyz = 0, input bit no_angle = 0);
    int c;
    claim_point(expect_drop, desc_w, wb_code, wb_expected, c, 0, 0, 0, 0, xyz, no_angle);
    send_point(c, expect_drop || no_release);
  endtask

  // sweep model: a bin decided in cycle c is on the sweep outputs in cycle c + 4; a dump point's bin
  // issues only when dump_ok is high in the deciding cycle
  localparam int unsigned SWEEP_PIPE = 3;

  typedef struct {
    sweep_t pos;
    bin_t [RX_BANKS-1:0] data;
    bin_t [REF_CHANNELS-1:0] ref_bins;
    logic [RX_BANKS-1:0] ecc;
    logic [REF_CHANNELS-1:0] ref_ecc;
  } sweep_beat_t;

  sweep_beat_t sweep_pipe[SWEEP_PIPE];
  bit sweep_on = 0;
  bit sweep_dump = 0;
  int sweep_ctx = 0;
  int sweep_point = 0;
  int sweep_pos = 0;
  int bubble_pct = 20;
  bit sweep_wait_slot = 0;
  longint sweep_cycles = 0;

  always @(posedge i_clk) begin
    sweep_beat_t next;
    next.pos = '0;
    next.data = '0;
    next.ref_bins = '0;
    next.ecc = '0;
    next.ref_ecc = '0;
    if (sweep_on) begin
      bit issue;
      issue = ($urandom % 100) >= bubble_pct;
      // the channel credit of bin 0 of a slot, held now and then
      if (sweep_pos % BINS == 0 && $urandom % 8 == 0) begin
        issue = 0;
      end
      if (sweep_dump && !dump_ok) begin
        issue = 0;
      end
      if (issue) begin
        int slot;
        int b;
        slot = sweep_pos / BINS;
        b = sweep_pos % BINS;
        next.pos.valid = 1'b1;
        next.pos.ctx = CTX_W'(sweep_ctx);
        next.pos.slot = SLOT_W'(slot);
        next.pos.bin = BIN_W'(b);
        next.pos.first = b == 0;
        next.pos.last = b == BINS - 1;
        if (hists.exists(sweep_point)) begin
          for (int l = 0; l < RX_BANKS; l++) begin
            next.data[l] = hists[sweep_point][(8*slot+l)*BINS+b];
            next.ecc[l]  = hist_flags[sweep_point][(8*slot+l)*BINS+b];
          end
          if (slot == 0) begin
            for (int r = 0; r < REF_CHANNELS; r++) begin
              next.ref_bins[r] = hists[sweep_point][(RX_CHANNELS+r)*BINS+b];
              next.ref_ecc[r]  = hist_flags[sweep_point][(RX_CHANNELS+r)*BINS+b];
            end
          end
        end else begin
          for (int l = 0; l < RX_BANKS; l++) begin
            next.data[l] = bin_t'($urandom);
          end
          next.ecc = RX_BANKS'($urandom);
          next.ref_ecc = REF_CHANNELS'($urandom);
        end
        sweep_pos++;
        if (sweep_pos == SLOTS * BINS) begin
          sweep_on <= 1'b0;
        end
      end
      sweep_cycles++;
      // the pick of the other buffer may rewrite its masks meanwhile
      if (ctx[sweep_ctx].cfg.zoom) begin
        page_mask[1-sweep_point%2][$urandom%RX_CHANNELS] = PAGES'($urandom);
      end
    end
    sweep <= sweep_pipe[SWEEP_PIPE-1].pos;
    sweep_data <= sweep_pipe[SWEEP_PIPE-1].data;
    ref_data <= sweep_pipe[SWEEP_PIPE-1].ref_bins;
    sweep_ecc <= sweep_pipe[SWEEP_PIPE-1].ecc;
    ref_ecc <= sweep_pipe[SWEEP_PIPE-1].ref_ecc;
    for (int k = SWEEP_PIPE - 1; k > 0; k--) begin
      sweep_pipe[k] = sweep_pipe[k-1];
    end
    sweep_pipe[0] = next;
  end

  // one sweep of the point in context c, started after its claim
  task automatic run_sweep(input int c, input bit dump, input bit live);
    @(posedge i_clk);
    sweep_ctx = c;
    sweep_point = claimed_point[c];
    sweep_dump = dump;
    sweep_pos = 0;
    sweep_cycles = 0;
    dump_hold_allowed = live;
    sweep_on <= 1'b1;
    if (live) begin
      rec_watch[pend_rec63_addr] = c;
    end
    @(posedge i_clk);
    while (sweep_on) @(posedge i_clk);
    repeat (SWEEP_PIPE + 2) @(posedge i_clk);
    dump_hold_allowed = 0;
  endtask

  // claim, then sweep and items together
  task automatic run_dump_point(input bit expect_drop, input logic [31:0] desc_w[3],
                                input logic [2:0] wb_code, input bit wb_expected,
                                input bit dump = 1, output longint cycles, input bit zoom = 0,
                                input int n_fine = 0, input bit short = 0, input bit xyz = 0);
    int c;
    claim_point(expect_drop, desc_w, wb_code, wb_expected, c, dump, zoom, n_fine, short, xyz);
    fork
      run_sweep(c, dump, dump && !expect_drop);
      send_point(c, expect_drop);
    join
    cycles = sweep_cycles;
  endtask

  task automatic new_dump_desc(input logic [31:0] addr, output logic [31:0] desc[3]);
    desc[0] = addr;
    desc[1] = 32'(POINT_REC_BYTES + DUMP_BYTES) + ($urandom % 2) * 32'd16;
    desc[2] = 32'h0000_0001 | (32'($urandom) & 32'hffff_fff0);
    post_desc(desc[0], desc[1], desc[2]);
  endtask

  task automatic new_zoom_dump_desc(input logic [31:0] addr, output logic [31:0] desc[3]);
    desc[0] = addr;
    desc[1] = 32'(POINT_REC_BYTES + DUMP_BYTES + MASK_BLOCK_BYTES) + ($urandom % 2) * 32'd16;
    desc[2] = 32'h0000_0001 | (32'($urandom) & 32'hffff_fff0);
    post_desc(desc[0], desc[1], desc[2]);
  endtask


  task automatic wait_idle(input string what);
    int n;
    n = 0;
    do begin
      @(posedge i_clk);
      n++;
    end while ((busy || ctx_used != 0 || wb_q.size() != 0) && n < 200000);
    check(n < 200000, {"idle after ", what});
  endtask

  logic [31:0] point_desc[3];
  logic [31:0] no_desc[3] = '{0, 0, 0};
  int buf_next = 32'h0010_0000;

  task automatic point_words(output logic [31:0] desc[3]);
    desc[0] = buf_next;
    desc[1] = 32'd4096 + ($urandom % 3) * 32'd64;
    desc[2] = 32'h0000_0001 | (32'($urandom) & 32'hffff_fff0);
    buf_next += 32'h2000;
  endtask

  task automatic new_point_desc(output logic [31:0] desc[3]);
    point_words(desc);
    post_desc(desc[0], desc[1], desc[2]);
  endtask

  // a buffer for 64 long records, 8 KB, which new_point_desc also steps by
  task automatic new_long_desc(output logic [31:0] desc[3]);
    desc[0] = buf_next;
    desc[1] = 32'd8192 + ($urandom % 3) * 32'd64;
    desc[2] = 32'h0000_0001 | (32'($urandom) & 32'hffff_fff0);
    buf_next += 32'h2000;
    post_desc(desc[0], desc[1], desc[2]);
  endtask

  task automatic table_desc(input logic [31:0] addr, output logic [31:0] desc[3]);
    for (int k = 0; k < TBL_WORDS_N; k++) begin
      tbl_image[k] = $urandom;
      mem_wr_word(addr + 32'(4 * k), tbl_image[k]);
    end
    desc[0] = addr;
    desc[1] = 32'd4288;
    desc[2] = 32'h0000_0002 | 32'h1230;
    post_desc(desc[0], desc[1], desc[2]);
  endtask

  // type 3 with random kept bits in w2, written back like a table descriptor
  task automatic angle_desc(input logic [31:0] addr, input logic [31:0] len,
                            output logic [31:0] desc[3]);
    angle_exp_t exp;
    for (int k = 0; k < ANGLE_ROWS; k++) begin
      exp.image[k] = $urandom;
      mem_wr_word(addr + 32'(4 * k), exp.image[k]);
    end
    exp.good = 1;
    angle_q.push_back(exp);
    desc[0] = addr;
    desc[1] = len;
    desc[2] = 32'h0000_0003 | (32'($urandom) & 32'hffff_fff0);
    post_desc(desc[0], desc[1], desc[2]);
  endtask

  // an angle descriptor that fails its checks, with its image in memory all the same
  task automatic angle_bad_desc(input logic [31:0] w0, input logic [31:0] w1,
                                input logic [31:0] w2);
    angle_exp_t exp;
    for (int k = 0; k < ANGLE_ROWS; k++) begin
      exp.image[k] = $urandom;
      mem_wr_word({w0[31:4], 4'h0} + 32'(4 * k), exp.image[k]);
    end
    exp.good = 0;
    angle_q.push_back(exp);
    post_desc(w0, w1, w2);
  endtask

  task automatic wait_angle_start(input string what);
    int n;
    n = 0;
    while (!angle_load_start) begin
      @(posedge i_clk);
      n++;
      if (n > 100000) $fatal(1, {"no angle load start: ", what});
    end
  endtask

  task automatic expect_wb(input logic [31:0] desc[3], input logic [2:0] code);
    wb_exp_t exp;
    exp.idx = take_idx();
    exp.w[0] = desc[0];
    exp.w[1] = desc[1];
    exp.w[2] = desc[2];
    exp.w[3] = {16'h0, 12'h0, code, 1'b1};
    exp.is_point = 0;
    exp.ctx = 0;
    wb_q.push_back(exp);
  endtask

  task automatic pulse_flush();
    @(posedge i_clk);
    flush_req <= 1'b1;
    @(posedge i_clk);
    flush_req <= 1'b0;
  endtask

  task automatic pulse_clear();
    @(posedge i_clk);
    err_clear <= 1'b1;
    @(posedge i_clk);
    err_clear <= 1'b0;
  endtask

  // A write of DMA_BASE or DMA_SIZE as the register block makes it: the strobe in the cycle that
  // starts at this edge, and the new value from the next edge on. Only a race case writes while busy.
  longint strobe_cycle = -1;

  task automatic write_ring(input logic [31:0] base, input logic [15:0] size, input bit race = 0);
    ring_write <= 1'b1;
    @(posedge i_clk);
    strobe_cycle = cycle;
    check(race || !busy, "DMA_BASE and DMA_SIZE written only while the DMA is idle");
    ring_write <= 1'b0;
    ring_base  <= base;
    ring_size  <= size;
  endtask

  task automatic wait_ar(input string what);
    int n;
    n = 0;
    do begin
      @(posedge i_clk);
      n++;
      if (n > 1000) $fatal(1, {"no descriptor read: ", what});
    end while (!(arvalid && arready));
  endtask

  task automatic check_reads(input string what, input logic [31:0] want[$]);
    check(ar_log.size() == want.size(), $sformatf(
          "%s: %0d descriptor reads, expected %0d", what, ar_log.size(), want.size()));
    foreach (want[k]) begin
      if (k < ar_log.size()) begin
        check(ar_log[k].addr == want[k] && ar_log[k].len == 1, $sformatf(
              "%s: read %0d at %08x, %0d beats, expected %08x", what, k, ar_log[k].addr, ar_log[k].len,
              want[k]));
      end
    end
  endtask

  function automatic bit buffer_untouched(input logic [31:0] addr);
    for (int k = 0; k < 4096 / 16; k++) begin
      if (mem.exists(addr[31:4] + 28'(k))) return 0;
    end
    return 1;
  endfunction

  task automatic check_old_slot(input string what, input logic [31:0] daddr, input logic [31:0] desc[3]);
    check(
        mem_word(daddr) == desc[0] && mem_word(daddr + 4) == desc[1] && mem_word(daddr + 8) == desc[2] &&
          mem_word(daddr + 12) == 32'hdead_beef,
        $sformatf("%s: slot of the old ring at %08x not written back", what, daddr));
    check(buffer_untouched(desc[0]), $sformatf(
          "%s: no record in %08x, the buffer of the old ring's descriptor", what, desc[0]));
  endtask

  // Slot NEXT holds one point descriptor in the old ring and another in the new one, and the ring
  // moves while the old slot is read. A strobe_at of 0 puts the strobe in the cycle that would
  // request the read, a strobe_at of k in the k-th cycle after the AR, which is that of the R beat
  // for k = r_latency.
  task automatic ring_move(input int strobe_at);
    logic [31:0] from;
    logic [31:0] to;
    logic [31:0] d_old[3];
    logic [31:0] d_new[3];
    int slot;
    string what;
    from = ring_base;
    to = from == RING_BASE ? RING_BASE_MOVED : RING_BASE;
    slot = int'(head_model);
    what = $sformatf("ring moved from %08x to %08x, strobe at %0d", from, to, strobe_at);
    point_words(d_old);
    point_words(d_new);
    put_desc(from + 32'(16 * slot), d_old);
    put_desc(to + 32'(16 * slot), d_new);
    head_model = 16'((slot + 1) % int'(ring_size));
    ar_log.delete();
    r_fire_log.delete();

    if (strobe_at == 0) begin
      @(posedge i_clk);
      desc_head <= head_model;
      write_ring(to, ring_size, 1);
    end else begin
      publish_head();
      wait_ar(what);
      repeat (strobe_at - 1) @(posedge i_clk);
      write_ring(to, ring_size, 1);
    end

    run_point(0, d_new, DESC_OK, 1);
    wait_idle(what);

    if (strobe_at == 0) begin
      check_reads(what, '{to + 32'(16 * slot)});
      if (ar_log.size() != 0) check(ar_log[0].at > strobe_cycle, {what, ": read after the strobe"});
    end else begin
      check_reads(what, '{from + 32'(16 * slot), to + 32'(16 * slot)});
      if (ar_log.size() == 2 && r_fire_log.size() == 2) begin
        check(ar_log[0].at < strobe_cycle && ar_log[1].at > r_fire_log[0], {
              what, ": the strobe after the first AR, the second AR after the first R beat"});
        check(strobe_at == r_latency ? r_fire_log[0] == strobe_cycle : r_fire_log[0] > strobe_cycle, {
              what, ": R beat of the old slot in the cycle intended"});
      end
    end
    check_old_slot(what, from + 32'(16 * slot), d_old);
  endtask

  // a descriptor read ahead and held while the DMA is idle is dropped by the move
  task automatic ring_move_held();
    logic [31:0] from;
    logic [31:0] to;
    logic [31:0] d_old[3];
    logic [31:0] d_new[3];
    int slot;
    int n;
    string what;
    from = ring_base;
    to = from == RING_BASE ? RING_BASE_MOVED : RING_BASE;
    slot = int'(head_model);
    what = $sformatf("ring moved from %08x to %08x, descriptor held", from, to);
    point_words(d_old);
    point_words(d_new);
    put_desc(from + 32'(16 * slot), d_old);
    put_desc(to + 32'(16 * slot), d_new);
    head_model = 16'((slot + 1) % int'(ring_size));
    ar_log.delete();
    r_fire_log.delete();

    publish_head();
    n = 0;
    do begin
      @(posedge i_clk);
      n++;
    end while ((r_fire_log.size() == 0 || busy) && n < 1000);
    repeat (20) @(posedge i_clk);
    check(ar_log.size() == 1 && r_fire_log.size() == 1 && !busy, {what, ": read ahead, then idle"});
    write_ring(to, ring_size);

    run_point(0, d_new, DESC_OK, 1);
    wait_idle(what);
    check_reads(what, '{from + 32'(16 * slot), to + 32'(16 * slot)});
    if (ar_log.size() == 2) check(ar_log[1].at > strobe_cycle, {what, ": read again after the strobe"});
    check_old_slot(what, from + 32'(16 * slot), d_old);
  endtask

  // DMA_SIZE written with its own value while NEXT is read, and the descriptor at NEXT changed once
  // the R beat of that read has gone: the slot is read again from the same base
  task automatic ring_size_rewrite();
    logic [31:0] base;
    logic [31:0] d_old[3];
    logic [31:0] d_new[3];
    int slot;
    int n;
    string what;
    base = ring_base;
    slot = int'(head_model);
    what = $sformatf("DMA_SIZE rewritten with %0d during a read", ring_size);
    point_words(d_old);
    point_words(d_new);
    put_desc(base + 32'(16 * slot), d_old);
    head_model = 16'((slot + 1) % int'(ring_size));
    ar_log.delete();
    r_fire_log.delete();

    publish_head();
    wait_ar(what);
    write_ring(base, ring_size, 1);
    n = 0;
    while (!(rvalid && rready) && n < 1000) begin
      @(posedge i_clk);
      n++;
    end
    put_desc(base + 32'(16 * slot), d_new);

    run_point(0, d_new, DESC_OK, 1);
    wait_idle(what);
    check_reads(what, '{base + 32'(16 * slot), base + 32'(16 * slot)});
    if (ar_log.size() == 2 && r_fire_log.size() == 2) begin
      check(ar_log[0].at < strobe_cycle && strobe_cycle < r_fire_log[0] && ar_log[1].at > r_fire_log[0],
            {what, ": strobe between the first AR and its R beat"});
    end
    check(buffer_untouched(d_old[0]), {what, ": no record in the buffer of the descriptor read first"});
  endtask

  function automatic int load_events();
    return tbl_starts + tbl_words_written + angle_starts + angle_rows_written;
  endfunction

  // old ring: a TABLE or ANGLE descriptor at slot with a valid image, new ring: a point descriptor
  task automatic put_moved_load(input bit angle, input logic [31:0] image, input logic [31:0] from,
                                input logic [31:0] to, input int slot, output logic [31:0] d_old[3],
                                output logic [31:0] d_new[3]);
    int words;
    words = angle ? ANGLE_ROWS : TBL_WORDS_N;
    for (int k = 0; k < words; k++) mem_wr_word(image + 32'(4 * k), $urandom);
    d_old = '{image, 32'(4 * words), {28'($urandom), angle ? DESC_TYPE_ANGLE : DESC_TYPE_TABLE}};
    point_words(d_new);
    put_desc(from + 32'(16 * slot), d_old);
    put_desc(to + 32'(16 * slot), d_new);
    head_model = 16'((slot + 1) % int'(ring_size));
    ar_log.delete();
    r_fire_log.delete();
    aw_log.delete();
  endtask

  // The old descriptor is dropped without effect: no load, no read of its image, the slot read again
  // from the new ring, and one write-back, that of the point at the slot of the new ring.
  task automatic check_moved_load(input string what, input logic [31:0] from, input logic [31:0] to,
                                  input int slot, input logic [31:0] d_old[3], input int events);
    int writes;
    check(load_events() == events, $sformatf(
          "%s: %0d table or angle load starts and rows, expected none", what, load_events() - events));
    check_reads(what, '{from + 32'(16 * slot), to + 32'(16 * slot)});
    foreach (ar_log[k]) begin
      check(ar_log[k].addr < d_old[0] || ar_log[k].addr >= d_old[0] + d_old[1], $sformatf(
            "%s: read at %08x in the image of the old descriptor", what, ar_log[k].addr));
    end
    writes = 0;
    foreach (aw_log[k]) begin
      if (aw_log[k].len == 1) begin
        writes++;
        check(aw_log[k].addr == to + 32'(16 * slot), $sformatf(
              "%s: descriptor write at %08x, expected only %08x", what, aw_log[k].addr, to + 32'(16 * slot)));
      end
    end
    check(writes == 1, $sformatf("%s: %0d descriptor writes, expected 1", what, writes));
    for (int k = 0; k < 4; k++) begin
      check(mem_word(to + 32'(16 * slot + 4 * k)) == last_exp.w[k], $sformatf(
            "%s: word %0d at %08x is %08x, expected %08x of the point", what, k, to + 32'(16 * slot + 4 * k),
            mem_word(to + 32'(16 * slot + 4 * k)), last_exp.w[k]));
    end
    check(
        mem_word(from + 32'(16 * slot)) == d_old[0] && mem_word(from + 32'(16 * slot) + 4) == d_old[1] &&
          mem_word(from + 32'(16 * slot) + 8) == d_old[2] && mem_word(from + 32'(16 * slot) + 12) == 32'hdead_beef,
        $sformatf("%s: slot of the old ring at %08x not written back", what, from + 32'(16 * slot)));
  endtask

  // The ring moves in the cycle of the R beat of the old slot (strobe_at = r_latency) or one cycle
  // before it, which the engine must treat alike.
  task automatic ring_move_load(input bit angle, input int strobe_at, input logic [31:0] image);
    logic [31:0] from;
    logic [31:0] to;
    logic [31:0] d_old[3];
    logic [31:0] d_new[3];
    int slot;
    int events;
    string what;
    from = ring_base;
    to = from == RING_BASE ? RING_BASE_MOVED : RING_BASE;
    slot = int'(head_model);
    what = $sformatf("%s descriptor, ring moved from %08x to %08x, strobe at %0d", angle ? "ANGLE" : "TABLE",
                     from, to, strobe_at);
    put_moved_load(angle, image, from, to, slot, d_old, d_new);
    events = load_events();

    publish_head();
    wait_ar(what);
    repeat (strobe_at - 1) @(posedge i_clk);
    write_ring(to, ring_size, 1);

    run_point(0, d_new, DESC_OK, 1);
    wait_idle(what);

    if (ar_log.size() != 0 && r_fire_log.size() != 0) begin
      $display("%s: AR in cycle %0d, strobe in %0d, R beat in %0d", what, ar_log[0].at, strobe_cycle,
               r_fire_log[0]);
      check(ar_log[0].at < strobe_cycle && r_fire_log[0] == strobe_cycle + longint'(r_latency - strobe_at),
            {what, ": strobe in the cycle intended"});
    end else begin
      check(0, {what, ": no read of the old slot"});
    end
    if (ar_log.size() >= 2) check(ar_log[1].at > r_fire_log[0], {what, ": the second AR after the first R beat"});
    check_moved_load(what, from, to, slot, d_old, events);
  endtask

  // A TABLE descriptor of the old ring is held for the table clear, and the ring moves in the cycle
  // the clear ends, the first in which the engine would take the descriptor up (lag 0), or in the
  // cycle after, while the engine evaluates it (lag 1).
  task automatic ring_move_clear_end(input int lag, input logic [31:0] image);
    logic [31:0] from;
    logic [31:0] to;
    logic [31:0] d_old[3];
    logic [31:0] d_new[3];
    int slot;
    int events;
    int n;
    string what;
    from = ring_base;
    to = from == RING_BASE ? RING_BASE_MOVED : RING_BASE;
    slot = int'(head_model);
    what = $sformatf("TABLE descriptor held for the clear, ring moved %0d cycle(s) after its end from %08x to %08x",
                     lag, from, to);
    put_moved_load(0, image, from, to, slot, d_old, d_new);
    events = load_events();

    tbl_clear_done <= 1'b0;
    publish_head();
    n = 0;
    do begin
      @(posedge i_clk);
      n++;
    end while (r_fire_log.size() == 0 && n < 1000);
    repeat (20) @(posedge i_clk);
    check(ar_log.size() == 1 && r_fire_log.size() == 1 && u_dut.u_ring.o_tbl_wait && load_events() == events,
          {what, ": descriptor read and held"});
    tbl_clear_done <= 1'b1;
    repeat (lag) @(posedge i_clk);
    write_ring(to, ring_size, 1);

    run_point(0, d_new, DESC_OK, 1);
    wait_idle(what);

    if (ar_log.size() != 0) begin
      $display("%s: AR in cycle %0d, end of the clear in %0d, strobe in %0d", what, ar_log[0].at,
               clear_end_cycle, strobe_cycle);
    end
    check(clear_end_cycle + lag == strobe_cycle, {what, ": strobe in the cycle intended"});
    if (lag == 1) check(evaluated_at_strobe, {what, ": descriptor under evaluation at the strobe"});
    if (ar_log.size() >= 2) check(ar_log[1].at > strobe_cycle, {what, ": the second AR after the strobe"});
    check_moved_load(what, from, to, slot, d_old, events);
  endtask

  initial begin
    logic [31:0] d[3];
    logic [31:0] d_tbl[3];
    int loads_before;
    int halts;
    int accepted;
    int n;
    int c_a;
    int c_b;
    int c_e;
    bit e_acked;
    logic [31:0] pd[4][3];
    int claimed_q[$];
    int reset_in_load;
    int reset_in_records;
    logic [15:0] tail_held;

    if ($value$plusargs("stall=%d", stall_pct)) begin
      $display("stall percentage %0d", stall_pct);
    end
    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;
    repeat (5) @(posedge i_clk);

    // empty ring: dropped
    run_point(1, no_desc, 0, 0);
    wait_idle("empty ring");
    check(desc_tail == 0, "tail unchanged after drop");

    // three points, overlapped
    for (int p = 0; p < 3; p++) begin
      new_point_desc(point_desc);
    end
    publish_head();
    for (int p = 0; p < 3; p++) begin
      d[0] = 32'h0010_0000 + 32'(p) * 32'h2000;
      d[1] = mem_word(ring_base + 32'(16 * p) + 4);
      d[2] = mem_word(ring_base + 32'(16 * p) + 8);
      run_point(0, d, DESC_OK, 1);
    end
    wait_idle("three points");

    // wrong type, misaligned, short, then a good one
    post_desc(32'h0030_0000, 32'd4096, 32'h0000_0005);
    post_desc(32'h0030_0020, 32'd4096, 32'h0000_0001);
    post_desc(32'h0030_0000, 32'd4095, 32'h0000_0001);
    publish_head();
    run_point(1, '{32'h0030_0000, 32'd4096, 32'h0000_0005}, DESC_WRONG_TYPE, 1);
    run_point(1, '{32'h0030_0020, 32'd4096, 32'h0000_0001}, DESC_MISALIGNED, 1);
    run_point(1, '{32'h0030_0000, 32'd4095, 32'h0000_0001}, DESC_SHORT, 1);
    new_point_desc(d);
    publish_head();
    run_point(0, d, DESC_OK, 1);
    wait_idle("descriptor errors");

    // table at the head while idle, image across a 4 KB boundary
    loads_before = tbl_loads;
    table_desc(32'h0004_0f40, d_tbl);
    expect_wb(d_tbl, DESC_OK);
    publish_head();
    wait_idle("idle table load");
    check(tbl_loads == loads_before + 1, "table executed while idle");

    // table then point, claim right away
    table_desc(32'h0005_0000, d_tbl);
    expect_wb(d_tbl, DESC_OK);
    new_point_desc(d);
    publish_head();
    run_point(0, d, DESC_OK, 1);
    wait_idle("table before claim");
    check(tbl_loads == loads_before + 2, "table executed before the claim");

    // table clear running: an ANGLE or POINT descriptor at the head is taken as usual, a TABLE
    // descriptor is not, and a claim behind it waits; a flush hands a held TABLE back
    tbl_clear_done <= 1'b0;
    angle_desc(32'h0005_8000, 32'd256, d_tbl);
    expect_wb(d_tbl, DESC_OK);
    publish_head();
    wait_angle_start("angle descriptor during the table clear");
    wait_idle("angle load during the table clear");
    new_point_desc(d);
    publish_head();
    run_point(0, d, DESC_OK, 1);
    wait_idle("point during the table clear");
    tail_held = desc_tail;
    table_desc(32'h0005_c000, d_tbl);
    expect_wb(d_tbl, DESC_OK);
    new_point_desc(d);
    publish_head();
    n = 0;
    repeat (300) begin
      @(posedge i_clk);
      if (tbl_load_start || evt_desc_done || desc_tail != tail_held) n++;
    end
    check(n == 0, "TABLE descriptor not taken during the table clear");
    check(busy, "busy with a TABLE descriptor held");
    fork
      run_point(0, d, DESC_OK, 1);
      begin
        bit early;
        early = 0;
        repeat (400) begin
          @(posedge i_clk);
          if (claim_ack || tbl_load_start) early = 1;
        end
        check(!early, "claim behind a held TABLE descriptor waits");
        tbl_clear_done <= 1'b1;
        n = 0;
        while (!tbl_load_start) begin
          @(posedge i_clk);
          n++;
          check(!claim_ack, "table load before the claim behind it");
          if (n > 1000) $fatal(1, "held table load did not start after the clear");
        end
      end
    join
    wait_idle("TABLE descriptor held for the table clear");
    check(tbl_loads == loads_before + 3, "held table executed after the clear");
    tbl_clear_done <= 1'b0;
    running <= 1'b0;
    table_desc(32'h0005_e000, d_tbl);
    publish_head();
    repeat (100) @(posedge i_clk);
    check(!tbl_active && busy, "TABLE descriptor held, busy");
    pulse_flush();
    @(posedge i_clk);
    check(flush_done && !flush_refused, "flush accepted with a TABLE descriptor held");
    check(desc_tail == head_model, "held TABLE descriptor handed back");
    desc_fetch_idx = int'(head_model);
    tbl_clear_done <= 1'b1;
    running <= 1'b1;
    repeat (100) @(posedge i_clk);
    check(!tbl_active && !busy && tbl_loads == loads_before + 3,
          "flushed TABLE descriptor not executed");
    loads_before++;

    // short and misaligned table descriptors are not executed
    post_desc(32'h0006_0000, 32'd4287, 32'h0000_0002);
    expect_wb('{32'h0006_0000, 32'd4287, 32'h0000_0002}, DESC_SHORT);
    post_desc(32'h0006_0008, 32'd4288, 32'h0000_0002);
    expect_wb('{32'h0006_0008, 32'd4288, 32'h0000_0002}, DESC_MISALIGNED);
    publish_head();
    wait_idle("bad table descriptors");
    check(tbl_loads == loads_before + 2, "bad table descriptors not executed");

    // a factory run requested or busy: the table is written back as CAL_BUSY, after the address and length checks
    factory_active <= 1'b1;
    table_desc(32'h0006_4000, d_tbl);
    expect_wb(d_tbl, DESC_CAL_BUSY);
    post_desc(32'h0006_0008, 32'd4288, 32'h0000_0002);
    expect_wb('{32'h0006_0008, 32'd4288, 32'h0000_0002}, DESC_MISALIGNED);
    post_desc(32'h0006_0000, 32'd4000, 32'h0000_0002);
    expect_wb('{32'h0006_0000, 32'd4000, 32'h0000_0002}, DESC_SHORT);
    new_point_desc(d);
    publish_head();
    run_point(0, d, DESC_OK, 1);
    wait_idle("table descriptors during a factory run");
    check(tbl_loads == loads_before + 2, "no table executed during a factory run");
    factory_active <= 1'b0;

    // the calibration unit holds the first write of a load; the image is read only after the release
    table_desc(32'h0006_8000, d_tbl);
    expect_wb(d_tbl, DESC_OK);
    publish_head();
    n = 0;
    while (!tbl_load_start) begin
      @(posedge i_clk);
      n++;
      if (n > 100000) $fatal(1, "held table load did not start");
    end
    tbl_hold <= 1'b1;
    repeat (200 + $urandom_range(0, 300)) @(posedge i_clk);
    check(tbl_active && tbl_idx == 0, "held table load has written nothing");
    tbl_hold <= 1'b0;
    wait_idle("held table load");
    check(tbl_loads == loads_before + 3, "held table load completes after the release");

    // angle table while idle, image across a 4 KB boundary: bursts of 8 and 8 beats, rows in order
    n   = angle_loads;
    c_a = angle_starts;
    ar_log.delete();
    angle_desc(32'h0009_0f80, 32'd256, d);
    expect_wb(d, DESC_OK);
    publish_head();
    wait_idle("idle angle load");
    check(angle_loads == n + 1 && angle_starts == c_a + 1, "angle table loaded while idle");
    check(
        ar_log.size() == 3 && ar_log[1].addr == 32'h0009_0f80 && ar_log[1].len == 8 &&
          ar_log[2].addr == 32'h0009_1000 && ar_log[2].len == 8,
        "angle image in two bursts at 4 KB");

    // angle checks: MISALIGNED before SHORT, SHORT below 256 bytes, and a 16-byte aligned buffer of
    // exactly 256 bytes is loaded; a failed descriptor still pulses the load start, without rows
    n   = angle_loads;
    c_a = angle_starts;
    c_b = angle_rows_written;
    ar_log.delete();
    angle_bad_desc(32'h000a_0008, 32'd100, 32'h0000_0453);
    expect_wb('{32'h000a_0008, 32'd100, 32'h0000_0453}, DESC_MISALIGNED);
    angle_bad_desc(32'h000a_0000, 32'd255, 32'h0000_0003);
    expect_wb('{32'h000a_0000, 32'd255, 32'h0000_0003}, DESC_SHORT);
    angle_desc(32'h000a_0110, 32'd256, d);
    expect_wb(d, DESC_OK);
    publish_head();
    wait_idle("angle descriptor checks");
    check(angle_starts == c_a + 3, $sformatf("%0d angle load starts, expected 3", angle_starts - c_a
          ));
    check(angle_loads == n + 1 && angle_rows_written == c_b + 64,
          "only the good angle image loaded");
    foreach (ar_log[k]) begin
      check(ar_log[k].addr < 32'h000a_0000 || ar_log[k].addr >= 32'h000a_0110,
            "no image read for a failed angle descriptor");
    end

    // a factory run refuses a table but not an angle table, and angle rows do not wait for the
    // calibration hold
    factory_active <= 1'b1;
    tbl_hold <= 1'b1;
    n = angle_loads;
    loads_before = tbl_loads;
    angle_desc(32'h000a_4000, 32'd4096, d);
    expect_wb(d, DESC_OK);
    table_desc(32'h000a_8000, d_tbl);
    expect_wb(d_tbl, DESC_CAL_BUSY);
    angle_desc(32'h000a_5000, 32'd256, d);
    expect_wb(d, DESC_OK);
    publish_head();
    wait_idle("angle loads during a factory run and a hold");
    check(angle_loads == n + 2 && tbl_loads == loads_before,
          "angle tables loaded during a factory run and a hold");
    factory_active <= 1'b0;
    tbl_hold <= 1'b0;

    // an angle descriptor ahead of a point executes before the claim is answered
    n = angle_loads;
    angle_desc(32'h000a_6000, 32'd256, d_tbl);
    expect_wb(d_tbl, DESC_OK);
    new_point_desc(d);
    publish_head();
    run_point(0, d, DESC_OK, 1);
    wait_idle("angle table before claim");
    check(angle_loads == n + 1, "angle table executed before the claim");

    // read error on the second burst of an angle image: halt with its address, no done pulse,
    // fewer than 64 rows; after the clear the descriptor is read again and loaded
    n   = angle_loads;
    c_a = angle_starts;
    angle_desc(32'h000b_0f80, 32'd256, d);
    err_lo = 32'h000b_1000;
    err_hi = err_lo;
    publish_head();
    while (!evt_axi_err) @(posedge i_clk);
    repeat (20) @(posedge i_clk);
    check(halted && err_addr == 32'h000b_1000, $sformatf("angle read error address %08x", err_addr
          ));
    check(angle_loads == n && angle_starts == c_a + 1 && angle_idx < ANGLE_ROWS,
          "angle load ended by the read error without done");
    err_lo = 32'hffff_ffff;
    err_hi = 32'h0;
    expect_wb(d, DESC_OK);
    angle_q.push_back(angle_cur);
    pulse_clear();
    wait_idle("angle table after error clear");
    check(angle_loads == n + 1 && angle_starts == c_a + 2,
          "angle table reloaded after error clear");

    // flush while disarmed and idle
    running <= 1'b0;
    new_point_desc(d);
    new_point_desc(d);
    publish_head();
    repeat (50) @(posedge i_clk);
    pulse_flush();
    @(posedge i_clk);
    check(flush_done && !flush_refused, "flush accepted while idle");
    check(desc_tail == head_model, "flush moves tail to head");
    desc_fetch_idx = int'(head_model);

    // flush refused during a table load
    table_desc(32'h0007_0000, d_tbl);
    expect_wb(d_tbl, DESC_OK);
    publish_head();
    n = 0;
    while (tbl_idx < 100 || !tbl_active) begin
      @(posedge i_clk);
      n++;
      if (n > 100000) $fatal(1, "table load did not start");
    end
    pulse_flush();
    @(posedge i_clk);
    check(flush_refused && !flush_done, "flush refused during a table load");
    wait_idle("table after refused flush");
    pulse_flush();
    @(posedge i_clk);
    check(flush_done, "flush accepted after the load");
    running <= 1'b1;

    // axi error on a record: halt, drops while halted, clear and retry
    new_point_desc(d);
    new_point_desc(point_desc);
    publish_head();
    err_lo = d[0] + 32'd640;
    err_hi = d[0] + 32'd640;
    halts  = 0;
    fork
      begin
        run_point(0, d, DESC_OK, 0, 1);
      end
      begin
        while (!evt_axi_err) @(posedge i_clk);
        halts++;
      end
    join
    wait_idle("aborted point");
    check(halts == 1 && halted, "ring halted by the record error");
    check(err_addr == d[0] + 32'd640, $sformatf("error address %08x", err_addr));
    check(int'(desc_tail) == desc_fetch_idx, "tail does not move on error");
    run_point(1, no_desc, 0, 0);
    wait_idle("drop while halted");
    err_lo = 32'hffff_ffff;
    err_hi = 32'h0;
    pulse_clear();
    repeat (3) @(posedge i_clk);
    check(!halted, "halt cleared");
    run_point(0, d, DESC_OK, 1);
    run_point(0, point_desc, DESC_OK, 1);
    wait_idle("after error clear");

    // axi error on a descriptor fetch and on a table read
    new_point_desc(d);
    err_lo = ring_base + 32'(16 * desc_fetch_idx);
    err_hi = err_lo;
    publish_head();
    while (!evt_axi_err) @(posedge i_clk);
    @(posedge i_clk);
    check(halted && err_addr == err_lo, "fetch error halts with its address");
    err_lo = 32'hffff_ffff;
    err_hi = 32'h0;
    pulse_clear();
    run_point(0, d, DESC_OK, 1);
    wait_idle("after fetch error");
    loads_before = tbl_loads;
    table_desc(32'h0008_0000, d_tbl);
    err_lo = 32'h0008_0100;
    err_hi = err_lo;
    publish_head();
    while (!evt_axi_err) @(posedge i_clk);
    repeat (3) @(posedge i_clk);
    check(halted && err_addr == 32'h0008_0100 && tbl_loads == loads_before,
          "table read error halts without load done");
    tbl_active = 0;
    err_lo = 32'hffff_ffff;
    err_hi = 32'h0;
    expect_wb(d_tbl, DESC_OK);
    pulse_clear();
    wait_idle("table after error clear");
    check(tbl_loads == loads_before + 1, "table reloaded after error clear");

    // random stream
    for (int p = 0; p < 10; p++) begin
      if ($urandom % 4 == 0) begin
        run_point(1, no_desc, 0, 0);
      end else begin
        new_point_desc(d);
        publish_head();
        run_point(0, d, DESC_OK, 1);
      end
    end
    wait_idle("random stream");

    // axi error on a descriptor write-back: records land, the descriptor is not written, the
    // tail stays and the context is released; after the clear the descriptor is used again
    new_point_desc(d);
    publish_head();
    err_wr_lo = ring_base + 32'(16 * desc_fetch_idx);
    err_wr_hi = err_wr_lo;
    n = desc_done_count;
    claim_point(0, d, DESC_OK, 0, c_a);
    wb_err_ctx = c_a;
    send_point(c_a, 0);
    wait_idle("failed write-back");
    check(halted && err_addr == err_wr_lo, $sformatf("write-back error address %08x", err_addr));
    check(desc_done_count == n, "no descriptor done for a failed write-back");
    check(int'(desc_tail) == desc_fetch_idx, "tail stays at the failed write-back");
    check(record_mismatches(last_exp) == 0, "records written before the failed write-back");
    check(mem_word(err_wr_lo + 12) == 32'hdead_beef, "failed write-back leaves the descriptor");
    run_point(1, no_desc, 0, 0);
    wait_idle("drop after a write-back error");
    err_wr_lo = 32'hffff_ffff;
    err_wr_hi = 32'h0;
    pulse_clear();
    run_point(0, d, DESC_OK, 1);
    wait_idle("write-back after error clear");
    check(!halted, "write-back error cleared");

    // write-back queue of four: a claimed point whose items are held keeps two table loads and
    // a dropped point behind it; the next table and the next claim wait until it is written back
    loads_before = tbl_loads;
    new_point_desc(d);
    table_desc(32'h000a_0000, d_tbl);
    post_desc(d_tbl[0], d_tbl[1], d_tbl[2]);
    post_desc(32'h0030_0000, 32'd4096, 32'h0000_0007);
    post_desc(d_tbl[0], d_tbl[1], d_tbl[2]);
    new_point_desc(point_desc);
    publish_head();
    claim_point(0, d, DESC_OK, 1, c_a);
    expect_wb(d_tbl, DESC_OK);
    expect_wb(d_tbl, DESC_OK);
    claim_point(1, '{32'h0030_0000, 32'd4096, 32'h0000_0007}, DESC_WRONG_TYPE, 1, c_b);
    expect_wb(d_tbl, DESC_OK);
    e_acked = 0;
    n = desc_done_count;
    fork
      begin
        claim_point(0, point_desc, DESC_OK, 1, c_e);
        e_acked = 1;
      end
      begin
        repeat (3000) @(posedge i_clk);
        check(tbl_loads == loads_before + 2 && !tbl_active, "table waits while the queue is full");
        check(!e_acked, "claim waits while the queue is full");
        check(desc_done_count == n, "no write-back while the head entry waits");
        send_point(c_a, 0);
        send_point(c_b, 1);
        while (!e_acked) @(posedge i_clk);
        send_point(c_e, 0);
      end
    join
    wait_idle("write-back queue full");
    check(tbl_loads == loads_before + 3, "every table of the full queue loaded");
    check(desc_done_count == n + 6, "six write-backs after the full queue");

    // four points in flight, claims ahead of the items
    for (int p = 0; p < 4; p++) begin
      new_point_desc(pd[p]);
    end
    publish_head();
    in_flight_max = 0;
    fork
      begin
        for (int p = 0; p < 4; p++) begin
          int cq;
          repeat ($urandom % 40) @(posedge i_clk);
          claim_point(0, pd[p], DESC_OK, 1, cq);
          claimed_q.push_back(cq);
        end
      end
      begin
        for (int p = 0; p < 4; p++) begin
          while (claimed_q.size() == 0) @(posedge i_clk);
          send_point(claimed_q.pop_front(), 0);
        end
      end
    join
    wait_idle("four points in flight");
    check(in_flight_max == 4, $sformatf("points in flight %0d, expected 4", in_flight_max));

    // ring size 0: no descriptor is read and every claim drops
    new_point_desc(d);
    write_ring(ring_base, 16'd0);
    publish_head();
    n = ar_count;
    for (int p = 0; p < 3; p++) begin
      run_point(1, no_desc, 0, 0);
    end
    wait_idle("ring off");
    check(ar_count == n, "no read while the ring is off");
    check(int'(desc_tail) == desc_fetch_idx, "tail unchanged while the ring is off");
    write_ring(ring_base, 16'(RING_SIZE));
    run_point(0, d, DESC_OK, 1);
    wait_idle("ring on again");

    // flush refused while the look-ahead read is outstanding, accepted once it is done; the
    // descriptor read ahead is forgotten
    running <= 1'b0;
    r_hold = 1;
    new_point_desc(d);
    publish_head();
    n = 0;
    while (rd_outstanding == 0) begin
      @(posedge i_clk);
      n++;
      if (n > 10000) $fatal(1, "look-ahead read did not start");
    end
    check(busy, "busy during the look-ahead read");
    pulse_flush();
    @(posedge i_clk);
    check(flush_refused && !flush_done, "flush refused during the look-ahead read");
    check(int'(desc_tail) == desc_fetch_idx, "refused flush leaves the tail");
    r_hold = 0;
    wait_idle("look-ahead read");
    pulse_flush();
    @(posedge i_clk);
    check(flush_done && !flush_refused, "flush accepted after the look-ahead read");
    check(desc_tail == head_model, "flush after look-ahead moves tail to head");
    desc_fetch_idx = int'(head_model);

    // flush requested in every cycle of a table load, between its bursts too: all refused
    loads_before   = tbl_loads;
    table_desc(32'h000b_0f00, d_tbl);
    expect_wb(d_tbl, DESC_OK);
    publish_head();
    n = 0;
    while (!tbl_active) begin
      @(posedge i_clk);
      n++;
      if (n > 10000) $fatal(1, "table load did not start");
    end
    accepted = 0;
    while (tbl_active) begin
      flush_req <= 1'b1;
      @(posedge i_clk);
      if (flush_done) accepted++;
    end
    flush_req <= 1'b0;
    @(posedge i_clk);
    if (flush_done) accepted++;
    check(accepted == 0, $sformatf("%0d flushes accepted during a table load", accepted));
    wait_idle("table load under flush requests");
    check(tbl_loads == loads_before + 1, "table loaded under flush requests");

    running <= 1'b1;
    new_point_desc(d);
    publish_head();
    run_point(0, d, DESC_OK, 1);
    wait_idle("point after flush");

    // dump points: buffers at every 64-byte phase of a 256-byte line and at several 4 KB phases,
    // with and without sweep bubbles; the next claim comes while the last blocks still drain
    for (int p = 0; p < 4; p++) begin
      longint sc;
      new_dump_desc(32'h0100_0000 + 32'(p) * 32'h0005_0000 + 32'(p) * 32'h0340, d);
      publish_head();
      bubble_pct = (p % 2 == 0) ? 20 : 0;
      run_dump_point(0, d, DESC_OK, 1, 1, sc);
      $display("dump point at %08x: sweep %0d cycles", d[0], sc);
      dump_sweep_q.push_back(sc);
    end
    bubble_pct = 0;
    new_point_desc(d);
    publish_head();
    begin
      longint sc;
      run_dump_point(0, d, DESC_OK, 1, 0, sc);
      $display("point without dump: sweep %0d cycles", sc);
      check(sc < 8192 + 8192 / 4, "a point without dump is not held by the dump");
    end
    wait_idle("dump points");

    // dump buffer injections: a single flip is corrected and counted, a double flip is counted as
    // uncorrectable and sets bit 31 of its dump word with the data bits as read, and an arming of
    // another class is not taken
    for (int k = 0; k < 7; k++) begin
      longint sc;
      bit dbl;
      int bit_n;
      int ce_before;
      int ue_before;
      int done_before;
      dbl = k % 2 == 1;
      bit_n = k == 5 ? HIST_W : $urandom_range(0, dbl ? 29 : 30);
      ce_before = ev_ce_seen;
      ue_before = ev_ue_seen;
      done_before = inj_done_seen;
      new_dump_desc(32'h0a00_0000 + 32'(k) * 32'h0005_0000 + 32'(k % 4) * 32'h0040, d);
      publish_head();
      bubble_pct = 10;
      fork
        run_dump_point(0, d, DESC_OK, 1, 1, sc);
        begin
          wait (sweep_on && sweep_pos > 500 + 1100 * k);
          inject_dump(sweep_point, bit_n, dbl, k == 6 ? ECC_HIST : ECC_DUMP);
        end
      join
      wait_idle("dump point with an injection");
      if (k == 6) begin
        check(inj_done_seen == done_before && ev_ce_seen == ce_before && ev_ue_seen == ue_before,
              "injection of another class not taken by the dump buffer");
      end else begin
        check(inj_done_seen == done_before + 1, "one dump buffer write takes the injection");
        check(
            ev_ce_seen == ce_before + (dbl ? 0 : 1) && ev_ue_seen == ue_before + (dbl ? 1 : 0),
            $sformatf(
            "injected word read once, ce %0d ue %0d", ev_ce_seen - ce_before, ev_ue_seen - ue_before
            ));
        check(dump_inj.hits == (dbl ? 1 : 0), $sformatf(
              "dump word of the injection, bit %0d double %0d: %0d found", bit_n, dbl, dump_inj.hits
              ));
      end
      dump_inj.double = 0;
      dump_inj.point  = -1;
    end
    bubble_pct = 0;

    // dropped dump point (empty ring): nothing written and the sweep never held
    begin
      longint sc;
      n = aw_count;
      bubble_pct = 0;
      run_dump_point(1, no_desc, 0, 0, 1, sc);
      wait_idle("dropped dump point");
      check(aw_count == n, "no write for a dropped dump point");
      check(sc < 8192 + 8192 / 4, $sformatf("dropped dump point swept in %0d cycles", sc));
    end

    // dump descriptor long enough for the records only: SHORT, dropped, nothing written
    begin
      longint sc;
      logic [31:0] ds[3];
      int written;
      ds = '{32'h0200_0000, 32'(POINT_REC_BYTES + DUMP_BYTES - 64), 32'h0000_0001};
      post_desc(ds[0], ds[1], ds[2]);
      publish_head();
      n = aw_count;
      run_dump_point(1, ds, DESC_SHORT, 1, 1, sc);
      wait_idle("short dump descriptor");
      check(aw_count == n + 1, "only the write-back for a short dump descriptor");
      written = 0;
      for (int k = 0; k < (POINT_REC_BYTES + DUMP_BYTES) / 16; k++) begin
        if (mem.exists(28'(ds[0] / 16 + k))) written++;
      end
      check(written == 0, $sformatf("%0d beats written into a short dump buffer", written));
      check(sc < 8192 + 8192 / 4, $sformatf("short dump point swept in %0d cycles", sc));
    end

    // dump point aborted by an error on a dump burst: the sweep completes, nothing more written
    begin
      longint sc;
      int c_d;
      new_dump_desc(32'h0300_0040, d);
      publish_head();
      err_lo = d[0] + 32'd4096 + 32'd4096 * 10;
      err_hi = err_lo + 32'd255;
      n = evt_count_axi_err;
      bubble_pct = 10;
      claim_point(0, d, DESC_OK, 0, c_d, 1);
      fork
        run_sweep(c_d, 1, 1);
        send_point(c_d, 1);
      join
      wait_idle("aborted dump point");
      check(halted && evt_count_axi_err == n + 1, "dump burst error halts once");
      check(err_addr >= err_lo && err_addr <= err_hi, $sformatf("dump error address %08x", err_addr
            ));
      check(int'(desc_tail) == desc_fetch_idx, "tail stays after a dump error");
      check(!mem.exists(28'((d[0] + 32'd4096 * 60) / 16)), "no dump write after the halt");
      err_lo = 32'hffff_ffff;
      err_hi = 32'h0;
      pulse_clear();
      repeat (3) @(posedge i_clk);
      check(!halted, "dump error cleared");
      bubble_pct = 30;
      run_dump_point(0, d, DESC_OK, 1, 1, sc);
      wait_idle("dump point after error clear");
    end

    // dump point halted after its last item: the halt releases its context at once while the
    // rest of its last block is still discarded, and a flush is refused until that has ended
    begin
      longint sc;
      longint items_at;
      longint halt_at;
      logic [31:0] last_blk;
      int c_f;
      int refused;
      new_dump_desc(32'h0400_0000, d);
      publish_head();
      last_blk = d[0] + 32'd4096 + 32'd256 * 15;
      err_lo = last_blk + 32'd4096 * 58;
      err_hi = err_lo + 32'd255;
      n = evt_count_axi_err;
      items_at = -1;
      halt_at = -1;
      bubble_pct = 0;
      claim_point(0, d, DESC_OK, 0, c_f, 1);
      fork
        run_sweep(c_f, 1, 1);
        begin
          repeat (2) @(posedge i_clk);
          while (sweep_pos < 7 * BINS) @(posedge i_clk);
          send_point(c_f, 1);
          items_at = cycle;
        end
        begin
          int k;
          k = 0;
          while (evt_count_axi_err == n && k < 200000) begin
            @(posedge i_clk);
            k++;
          end
          halt_at = cycle;
        end
      join
      check(evt_count_axi_err == n + 1 && halted, "halt on the last block of the dump point");
      check(items_at >= 0 && items_at < halt_at, $sformatf(
            "last item in cycle %0d before the halt in cycle %0d", items_at, halt_at));
      running <= 1'b0;
      n = 0;
      while (ctx_used != 0 && n < 1000) begin
        @(posedge i_clk);
        n++;
      end
      check(ctx_used == 0 && rd_outstanding == 0, "context released and no read after the halt");
      check(busy, "busy while the halted dump is discarded");
      refused = 0;
      n = 0;
      flush_req <= 1'b1;
      do begin
        @(posedge i_clk);
        n++;
        if (flush_refused) refused++;
      end while (!flush_done && n < 20000);
      flush_req <= 1'b0;
      $display("halted dump point: %0d flushes refused after the release", refused);
      check(refused > 0, "flush refused while the halted dump is discarded");
      check(flush_done && !busy, "flush accepted once the halted dump is discarded");
      check(desc_tail == head_model, "flush after the halted dump moves tail to head");
      desc_fetch_idx = int'(head_model);
      check(!mem.exists(28'((last_blk + 32'd4096 * 63) / 16)),
            "rest of the last block not written");
      err_lo = 32'hffff_ffff;
      err_hi = 32'h0;
      pulse_clear();
      repeat (3) @(posedge i_clk);
      check(!halted, "halt cleared after the flush");
      running <= 1'b1;
      new_dump_desc(32'h0400_0000, d);
      publish_head();
      run_dump_point(0, d, DESC_OK, 1, 1, sc);
      wait_idle("dump point after the flush");
    end

    // point halted by an error on its record 61 after its last item: the halt releases its context
    // while record 63 is still on the bus, and a flush is refused while a W beat of it is held and
    // while its B response is outstanding
    begin
      logic [31:0] rec63;
      int c_w;
      int refused;
      new_point_desc(d);
      publish_head();
      rec63 = d[0] + 32'd64 * 63;
      err_lo = d[0] + 32'd64 * 61;
      err_hi = err_lo;
      b_hold_err = 1;
      halts = evt_count_axi_err;
      claim_point(0, d, DESC_OK, 0, c_w);
      fork
        send_point(c_w, 0);
        begin
          int k;
          k = 0;
          while (!(awvalid && awaddr == rec63) && k < 200000) begin
            @(posedge i_clk);
            k++;
          end
          // the last beat of record 62 may still wait in W, so hold W only once it has gone
          while (!(aw_q.size() != 0 && aw_q[0].addr == rec63) && k < 200000) begin
            @(posedge i_clk);
            k++;
          end
          w_hold = 1;
        end
      join
      check(w_hold && !halted && evt_count_axi_err == halts, "record 63 issued before the halt");
      running <= 1'b0;
      release_ok[c_w] = 1'b1;
      b_hold_err = 0;
      n = 0;
      while ((ctx_used != 0 || wr_outstanding != 1 || awvalid) && n < 1000) begin
        @(posedge i_clk);
        n++;
      end
      check(halted && evt_count_axi_err == halts + 1 && err_addr == err_lo, "halt on record 61");
      check(ctx_used == 0 && wr_outstanding == 1 && wvalid,
            "record 63 held in W after the release");
      check(busy, "busy while a W beat is held");
      pulse_flush();
      @(posedge i_clk);
      check(flush_refused && !flush_done, "flush refused while a W beat is held");
      check(int'(desc_tail) == desc_fetch_idx, "refused flush leaves the tail");

      b_hold = 1;
      w_hold = 0;
      n = 0;
      while ((wvalid || b_q.size() == 0) && n < 1000) begin
        @(posedge i_clk);
        n++;
      end
      check(!wvalid && b_q.size() == 1 && wr_outstanding == 1,
            "only the B response of record 63 outstanding");
      check(busy, "busy while a B response is outstanding");
      refused = 0;
      flush_req <= 1'b1;
      repeat (20) begin
        @(posedge i_clk);
        if (flush_refused) refused++;
        check(!flush_done, "no flush accepted while the B response is held");
      end
      $display("halted record point: %0d flushes refused while its B response was held", refused);
      check(refused >= 19, "flush refused while the B response is outstanding");
      b_hold = 0;
      n = 0;
      do begin
        @(posedge i_clk);
        n++;
        if (flush_done) check(wr_outstanding == 0, "flush accepted only after the B response");
      end while (!flush_done && n < 2000);
      flush_req <= 1'b0;
      check(flush_done && !busy, "flush accepted once the B response has arrived");
      check(desc_tail == head_model, "flush after the B response moves tail to head");
      desc_fetch_idx = int'(head_model);
      err_lo = 32'hffff_ffff;
      err_hi = 32'h0;
      pulse_clear();
      repeat (3) @(posedge i_clk);
      check(!halted, "halt cleared after the flush of the record point");
      running <= 1'b1;
      new_point_desc(d);
      publish_head();
      run_point(0, d, DESC_OK, 1);
      wait_idle("point after the record flush");
    end

    // zoom points: FINE_SHOTS and ZOOM_SHORT in the records; a point without zoom writes neither,
    // whatever its context holds
    for (int p = 0; p < 4; p++) begin
      new_point_desc(d);
      publish_head();
      case (p)
        0: claim_point(0, d, DESC_OK, 1, c_a, 0, 1, 23, 0);
        1: claim_point(0, d, DESC_OK, 1, c_a, 0, 1, 0, 1);
        2: claim_point(0, d, DESC_OK, 1, c_a, 0, 1, 200 + $urandom % 56, 0);
        default: claim_point(0, d, DESC_OK, 1, c_a, 0, 0, 1 + $urandom % 255, 1);
      endcase
      send_point(c_a, 0);
    end
    wait_idle("zoom records");

    // a zoom dump point needs 128 more bytes for its mask block
    begin
      longint sc;
      logic [31:0] ds[3];
      ds = '{
          32'h0500_0000,
          32'(POINT_REC_BYTES + DUMP_BYTES + MASK_BLOCK_BYTES - 16),
          32'h0000_0001
      };
      post_desc(ds[0], ds[1], ds[2]);
      publish_head();
      n = aw_count;
      run_dump_point(1, ds, DESC_SHORT, 1, 1, sc, 1, 20, 0);
      wait_idle("short zoom dump descriptor");
      check(aw_count == n + 1, "only the write-back for a short zoom dump descriptor");
      ds = '{32'h0500_0000, 32'(POINT_REC_BYTES + DUMP_BYTES), 32'h0000_0001};
      post_desc(ds[0], ds[1], ds[2]);
      publish_head();
      run_dump_point(0, ds, DESC_OK, 1, 1, sc, 0);
      wait_idle("dump point without zoom in a buffer without room for masks");
    end

    // zoom dump points at several 64-byte phases of a 4 KB page, the last of which splits the
    // mask block, back to back with points without zoom, and one without fine shots
    begin
      int bursts_before;
      bursts_before = mask_bursts;
      for (int p = 0; p < 7; p++) begin
        longint sc;
        logic [31:0] phase;
        case (p)
          0: phase = 32'h0000;
          1: phase = 32'h0fc0;
          2: phase = 32'h0040;
          3: phase = 32'h07c0;
          4: phase = 32'h0fc0;
          5: phase = 32'h00c0;
          default: phase = 32'h0f80;
        endcase
        bubble_pct = (p % 3 == 0) ? 0 : 15;
        if (p == 3) begin
          new_dump_desc(32'h0600_0000 + 32'(p) * 32'h0005_0000 + phase, d);
          publish_head();
          run_dump_point(0, d, DESC_OK, 1, 1, sc, 0);
        end else begin
          new_zoom_dump_desc(32'h0600_0000 + 32'(p) * 32'h0005_0000 + phase, d);
          publish_head();
          run_dump_point(0, d, DESC_OK, 1, 1, sc, 1, p == 5 ? 0 : 1 + $urandom % 250, p == 5);
        end
        $display("zoom dump point %0d at %08x: sweep %0d cycles", p, d[0], sc);
      end
      wait_idle("zoom dump points");
      check(mask_bursts == bursts_before + 6, $sformatf(
            "%0d mask blocks written, expected 6", mask_bursts - bursts_before));
    end

    // zoom dump point halted by an error on its mask block: nothing more of it is written, the
    // sweep completes, and after the clear the point is dumped again
    begin
      longint sc;
      int c_m;
      new_zoom_dump_desc(32'h0700_0fc0, d);
      publish_head();
      err_lo = d[0] + 32'd274432;
      err_hi = err_lo + 32'd63;
      n = evt_count_axi_err;
      bubble_pct = 0;
      claim_point(0, d, DESC_OK, 0, c_m, 1, 1, 30, 0);
      fork
        run_sweep(c_m, 1, 1);
        send_point(c_m, 1);
      join
      wait_idle("zoom dump point halted on its mask block");
      check(halted && evt_count_axi_err == n + 1 && err_addr == err_lo,
            "mask block error halts with its address");
      check(!mem.exists(28'((d[0] + 32'd4096 * 65 + 32'd256 * 15) / 16)),
            "no histogram of the halted zoom dump point written at its end");
      err_lo = 32'hffff_ffff;
      err_hi = 32'h0;
      pulse_clear();
      repeat (3) @(posedge i_clk);
      check(!halted, "mask block error cleared");
      bubble_pct = 20;
      run_dump_point(0, d, DESC_OK, 1, 1, sc, 1, 30, 0);
      wait_idle("zoom dump point after the error clear");
    end
    bubble_pct = 0;

    // long records: 128 bytes at w0 + 128 c in two bursts, coordinates and SCAN in bytes 64 to 127,
    // NO_ANGLE in FLAGS; mixed with points of 64-byte records
    n = long_points_checked;
    for (int p = 0; p < 6; p++) begin
      bit long_rec;
      long_rec = p != 2;
      if (long_rec) new_long_desc(d);
      else new_point_desc(d);
      publish_head();
      run_point(0, d, DESC_OK, 1, 0, long_rec, p == 3);
    end
    wait_idle("long records");
    check(long_points_checked == n + 5, "long record points checked");

    // size check with long records: R = 8192
    post_desc(32'h0031_0000, 32'd8191, 32'h0000_0001);
    post_desc(32'h0031_0000, 32'd4096, 32'h0000_0001);
    publish_head();
    run_point(1, '{32'h0031_0000, 32'd8191, 32'h0000_0001}, DESC_SHORT, 1, 0, 1);
    run_point(1, '{32'h0031_0000, 32'd4096, 32'h0000_0001}, DESC_SHORT, 1, 0, 1);
    post_desc(32'h0031_0040, 32'd8192, 32'h0000_0001);
    publish_head();
    run_point(0, '{32'h0031_0040, 32'd8192, 32'h0000_0001}, DESC_OK, 1, 0, 1);
    wait_idle("long record size check");

    // four long points in flight: the record buffer holds the four credits of long records
    claimed_q.delete();
    for (int p = 0; p < 4; p++) begin
      new_long_desc(pd[p]);
    end
    publish_head();
    in_flight_max = 0;
    fork
      begin
        for (int p = 0; p < 4; p++) begin
          int cq;
          repeat ($urandom % 40) @(posedge i_clk);
          claim_point(0, pd[p], DESC_OK, 1, cq, 0, 0, 0, 0, 1, p == 1);
          claimed_q.push_back(cq);
        end
      end
      begin
        for (int p = 0; p < 4; p++) begin
          while (claimed_q.size() == 0) @(posedge i_clk);
          send_point(claimed_q.pop_front(), 0);
        end
      end
    join
    wait_idle("four long points in flight");
    check(in_flight_max == 4, $sformatf("long points in flight %0d, expected 4", in_flight_max));

    // error on the upper half of record 20 of a long point: halt with that address, then the point
    // is written again after the clear
    new_long_desc(d);
    publish_head();
    err_lo = d[0] + 32'd128 * 20 + 32'd64;
    err_hi = err_lo;
    halts  = evt_count_axi_err;
    run_point(0, d, DESC_OK, 0, 1, 1);
    wait_idle("long point aborted on an upper half");
    check(halted && evt_count_axi_err == halts + 1 && err_addr == err_lo, $sformatf(
          "upper half error address %08x, expected %08x", err_addr, err_lo));
    check(int'(desc_tail) == desc_fetch_idx, "tail stays after the upper half error");
    err_lo = 32'hffff_ffff;
    err_hi = 32'h0;
    pulse_clear();
    repeat (3) @(posedge i_clk);
    check(!halted, "upper half error cleared");
    run_point(0, d, DESC_OK, 1, 0, 1);
    wait_idle("long point after the upper half error");

    // dump points with long records: R + 270336 bytes, R + 270464 with zoom, histograms at
    // w0 + 8192 + 4096 ch and the mask block at w0 + 278528, split at 4 KB when w0[11:6] = 63
    begin
      longint sc;
      logic [31:0] ds[3];
      n  = aw_count;
      ds = '{32'h0800_0000, 32'd278527, 32'h0000_0001};
      post_desc(ds[0], ds[1], ds[2]);
      publish_head();
      run_dump_point(1, ds, DESC_SHORT, 1, 1, sc, 0, 0, 0, 1);
      ds = '{32'h0800_0000, 32'(POINT_REC_BYTES + DUMP_BYTES), 32'h0000_0001};
      post_desc(ds[0], ds[1], ds[2]);
      publish_head();
      run_dump_point(1, ds, DESC_SHORT, 1, 1, sc, 0, 0, 0, 1);
      ds = '{32'h0810_0000, 32'd278655, 32'h0000_0001};
      post_desc(ds[0], ds[1], ds[2]);
      publish_head();
      run_dump_point(1, ds, DESC_SHORT, 1, 1, sc, 1, 20, 0, 1);
      wait_idle("short long-record dump descriptors");
      check(aw_count == n + 3, "only write-backs for short long-record dump descriptors");
      n  = long_points_checked;
      ds = '{32'h0800_0040, 32'd278528, 32'h0000_0001};
      post_desc(ds[0], ds[1], ds[2]);
      publish_head();
      bubble_pct = 10;
      run_dump_point(0, ds, DESC_OK, 1, 1, sc, 0, 0, 0, 1);
      ds = '{32'h0810_0fc0, 32'd278656, 32'h0000_0001};
      post_desc(ds[0], ds[1], ds[2]);
      publish_head();
      run_dump_point(0, ds, DESC_OK, 1, 1, sc, 1, 40, 0, 1);
      ds = '{32'h0820_0080, 32'd278656, 32'h0000_0001};
      post_desc(ds[0], ds[1], ds[2]);
      publish_head();
      run_dump_point(0, ds, DESC_OK, 1, 1, sc, 1, 0, 1, 1);
      wait_idle("long-record dump points");
      bubble_pct = 0;
      check(long_points_checked == n + 3, "long-record dump points checked");
    end

    // Reset at a random cycle of an angle load and a long point: the DMA forgets every
    // descriptor, DESC_TAIL is 0 and nothing is halted or busy; a load and a long point then work
    // from ring index 0. Write-backs before the reset are checked, the rest are forgotten, and
    // the assertions of the design stay on across the reset.
    for (int r = 0; r < 4; r++) begin
      int c_r;
      int at;
      angle_desc(32'h0c00_0000 + 32'(r) * 32'h1000, 32'd256, d_tbl);
      expect_wb(d_tbl, DESC_OK);
      new_long_desc(d);
      publish_head();
      at = $urandom_range(1, r < 2 ? 150 : 2500);
      send_abort = 0;
      fork
        begin
          claim_point(0, d, DESC_OK, 1, c_r, 0, 0, 0, 0, 1, r == 3);
          send_point(c_r, 0);
        end
        begin
          int k;
          k = 0;
          // the first reset lands inside the rows of the angle load, the third after an upper
          // half of a long record has been issued
          if (r == 0) begin
            while (!(angle_active && angle_idx > 0) && k < 100000) begin
              @(posedge i_clk);
              k++;
            end
            at = k + int'($urandom % 30);
          end else if (r == 2) begin
            while (!(awvalid && awaddr >= d[0] && awaddr < d[0] + 32'd8192 && awaddr[6]) &&
                   k < 100000) begin
              @(posedge i_clk);
              k++;
            end
            at = k + int'($urandom % 30);
          end
          repeat (at - k) @(posedge i_clk);
          reset_in_load += int'(angle_active && angle_idx > 0 && angle_idx < ANGLE_ROWS);
          reset_in_records += int'(wr_outstanding > 0);
          send_abort = 1;
          i_rst_n   <= 1'b0;
          rec_valid <= 1'b0;
          claim_req <= 1'b0;
          // DESC_HEAD is reset with the block
          desc_head <= '0;
          repeat (1 + $urandom % 3) @(posedge i_clk);
          i_rst_n <= 1'b1;
        end
      join
      $display("reset %0d cycles after the angle load and long point were posted", at);
      repeat (RESET_LATENCY + 2) @(posedge i_clk);
      wb_q.delete();
      angle_q.delete();
      angle_active = 0;
      tbl_active = 0;
      ctx_used = '0;
      release_ok = '0;
      in_flight = '0;
      credits = 4;
      wb_err_ctx = -1;
      send_abort = 0;
      head_model = '0;
      desc_fetch_idx = 0;
      @(posedge i_clk);
      check(desc_tail == 0 && !halted && !busy, "DMA idle at ring index 0 after the reset");
      n = angle_loads;
      angle_desc(32'h0c10_0000, 32'd256, d_tbl);
      expect_wb(d_tbl, DESC_OK);
      new_long_desc(d);
      publish_head();
      run_point(0, d, DESC_OK, 1, 0, 1);
      wait_idle("angle load and long point after a reset");
      check(angle_loads == n + 1, "angle table loaded after the reset");
    end

    check(reset_in_load >= 1 && reset_in_records >= 1, $sformatf(
          "resets inside an angle load %0d, with writes in flight %0d",
          reset_in_load,
          reset_in_records
          ));

    // ring moves against a descriptor read, with reads of fixed latency
    begin
      int stall_saved;
      stall_saved = stall_pct;
      stall_pct = 0;
      r_latency = 4;
      for (int k = 0; k <= r_latency; k++) ring_move(k);
      ring_move_held();
      ring_size_rewrite();
      for (int k = 0; k < 4; k++) begin
        ring_move_load(k >= 2, r_latency - k % 2, 32'h0d00_0000 + 32'(k) * 32'h2000);
      end
      ring_move_clear_end(0, 32'h0d00_8000);
      ring_move_clear_end(1, 32'h0d00_a000);
      r_latency = 1;
      stall_pct = stall_saved;
    end

    check(drop_count == exp_drops, $sformatf("drops %0d, expected %0d", drop_count, exp_drops));
    check(wb_q.size() == 0, "every write-back seen");
    check(credits == 4, "every credit returned");
    check(!halted, "not halted at the end");

    check(dump_words_checked >= 5 * CHANNELS * BINS, "dump words checked");
    $display(
        "dump words with the bank flag %0d, dump buffer reads %0d, ce %0d, ue %0d, injections %0d",
        flagged_words_checked, dump_reads, ev_ce_seen, ev_ue_seen, inj_done_seen);
    check(flagged_words_checked > 1000 && inj_done_seen == 6 && ev_ce_seen == 3 && ev_ue_seen == 3,
          "bank flags and dump buffer injections");
    begin
      longint lat_max;
      lat_max = 0;
      foreach (wb_latency_q[k]) if (wb_latency_q[k] > lat_max) lat_max = wb_latency_q[k];
      $display("last item to write-back, points without dump: max %0d cycles over %0d points",
               lat_max, wb_latency_q.size());
      lat_max = 0;
      foreach (rec_latency_q[k]) if (rec_latency_q[k] > lat_max) lat_max = rec_latency_q[k];
      $display("last item to last record in memory, dump points: max %0d cycles over %0d points",
               lat_max, rec_latency_q.size());
    end
    $display(
        "checks %0d, errors %0d, write-backs %0d, drops %0d, table loads %0d, claims %0d, cycles %0d",
        checks, errors, desc_done_count, drop_count, tbl_loads, claim_acks, cycle);
    $display("dump words checked %0d, dump_ok low cycles %0d", dump_words_checked,
             dump_ok_low_cycles);
    $display("mask blocks %0d, split %0d, mask words checked %0d", mask_bursts, mask_splits,
             mask_reads);
    check(mask_splits >= 2 && mask_reads >= 7 * RX_CHANNELS, "mask blocks written and checked");
    $display(
        "record items: pass with the filter on %0d, support %0d, marks with the filter off %0d",
        items_pass_on, items_support_on, items_mark_off);
    $display("record items: COINC_DROP %0d, flag bit 15 %0d", items_coinc_drop, items_flag15);
    check(
        items_pass_on > 100 && items_support_on > 100 && items_mark_off > 100 && items_coinc_drop > 100
          && items_flag15 > 100,
        "flag and TIME cases of the record items");
    $display(
        "angle loads %0d of %0d starts, %0d rows; long points %0d, echoes with coordinates %0d, items under NO_ANGLE %0d",
        angle_loads, angle_starts, angle_rows_written, long_points_checked, items_long_echo,
        items_long_no_angle);
    check(long_points_checked >= 14 && items_long_echo > 500 && items_long_no_angle > 100,
          "long record cases");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED");
    end
    $finish;
  end

endmodule
