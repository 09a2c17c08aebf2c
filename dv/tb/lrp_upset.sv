package lrp_upset_pkg;
  import lrp_pkg::*;
  import lrp_tb_common_pkg::*;

  // API for tests
  //
  //   upset.upset_flip(cls, inst, word, mask)
  //   upset.upset_random(cls_mask, rate, double_flip)
  //   upset.upset_stop()
  //   upset.ce[cls], upset.ue[cls]
  //   upset.flips[cls]
  //   upset.ue_reads, upset.counted
  //   upset.all_hist_read_cycle
  //   upset.word_state(cls, inst, word, state, write_cycle)
  //   upset.last_write(cls, inst, word, cycle)
  //   upset.inj_take_cycle, upset.inj_acted
  //   upset.check_map()
  //   upset.read_count(cls, ce, ue)
  //   upset.expect_status(must, may)
  //   upset.expect_log(log, known)
  //
  // cls is ECC_HIST, ECC_TABLE, ECC_COEF or ECC_DUMP. A mask holds code word bits. rate is the chance of a flip
  // per cycle. The counts, flips and uncorrectable reads run from the start of the simulation.

  localparam int UPSET_DATA_BITS[ECC_CLASSES] = '{25, 32, 21, 25};
  localparam int UPSET_CODE_BITS[ECC_CLASSES] = '{31, 39, 27, 31};
  localparam int UPSET_INSTANCES[ECC_CLASSES] = '{80, 2, 8, 8};
  localparam int UPSET_WORDS_USED[ECC_CLASSES] = '{2048, 1072, 64, 256};
  localparam int UPSET_RECENT = 512;
  localparam int UPSET_ROWS_MAX = 7;
  localparam string UPSET_CLASS_NAMES[ECC_CLASSES] = '{"HIST", "TABLE", "COEF", "DUMP"};

  // data masks and inversion bits of the check bits (doc/spec/ecc_codes.rst)
  localparam bit [31:0] ROWS_25[6] = '{
      32'h1f55555, 32'h0faaa55, 32'h17a95a9, 32'h1b969a6, 32'h1d6669a, 32'h1e59a6a
  };
  localparam bit [6:0] INV_25 = 7'b0011110;
  localparam bit [31:0] ROWS_21[6] = '{
      32'h155555, 32'h1aaa55, 32'h1a95a9, 32'h1969a6, 32'h16669a, 32'h059a6a
  };
  localparam bit [6:0] INV_21 = 7'b0001111;
  localparam bit [31:0] ROWS_32[7] = '{
      32'h8ca53295, 32'h53294ca5, 32'h64ca5329, 32'h995294aa, 32'ha62ca54a, 32'h49932952, 32'h3254ca54
  };
  localparam bit [6:0] INV_32 = 7'b0100001;

  typedef enum int {
    WORD_CLEAN,
    WORD_CORRECTED,
    WORD_UNCORRECTABLE
  } upset_decode_e;

  // a counted read at the port of the macro, with the cycle its word was last written
  typedef struct {
    longint cycle;
    int cls;
    int inst;
    int word;
    bit ue;
    longint write_cycle;
  } upset_read_t;

  // register state of the ECC registers as far as the reads decide it
  typedef struct {
    longint unsigned ce_lo[ECC_CLASSES];
    longint unsigned ce_hi[ECC_CLASSES];
    longint unsigned ue_lo[ECC_CLASSES];
    longint unsigned ue_hi[ECC_CLASSES];
    bit [7:0] status_must;
    bit [7:0] status_may;
    bit [31:0] log;
    bit log_known;
    bit [1:0] irq_must;
    bit [1:0] irq_may;
  } upset_regs_t;

  class upset_macro;
    string path;
    int id;
    int cls = -1;
    int inst = -1;
    int words;
    int width;
    // flipped bits of a word since its last write
    bit [38:0] state[int];
    longint written[int];
    int flip_word[$];
    bit [38:0] flip_mask[$];
    // write of the cycle, waiting for its stored word
    bit write_open;
    int write_word;
    bit [38:0] write_value;
  endclass

  class lrp_upset;
    upset_macro macros[$];
    upset_macro by_inst[ECC_CLASSES][int];
    bit mapped;
    longint now;

    longint unsigned ce[ECC_CLASSES];
    longint unsigned ue[ECC_CLASSES];
    longint unsigned flips[ECC_CLASSES];
    longint unsigned writes[ECC_CLASSES];
    upset_read_t ue_reads[$];
    upset_read_t counted[$];
    int unsigned errors;
    // the latest cycle in which every histogram sub-array was read, as the histogram scrubber does
    longint all_hist_read_cycle = -1;
    longint hist_read_cycle = -1;
    int hist_reads;

    // random flips
    lrp_rng rng;
    bit [ECC_CLASSES-1:0] random_classes;
    real random_rate;
    bit random_double;
    int recent_macro[ECC_CLASSES][$];
    int recent_word[ECC_CLASSES][$];

    // register prediction
    upset_regs_t regs;
    upset_read_t pending[$];
    longint fuzz_cycle = -1;
    bit [ECC_CLASSES-1:0] fuzz_count;
    bit [7:0] fuzz_status;
    bit [1:0] fuzz_irq;

    // injection
    bit [9:0] inj_reg;
    bit inj_armed;
    longint inj_arm_cycle;
    longint inj_take_cycle = -1;
    bit [31:0] inj_old_acted;
    bit [31:0] inj_acted;

    function new();
      rng = new("upset");
      reset_regs();
    endfunction

    // taps

    function int attach(string path, int words, int width);
      upset_macro m = new();
      m.path = path;
      m.id = macros.size();
      m.words = words;
      m.width = width;
      macros.push_back(m);
      mapped = 0;
      return m.id;
    endfunction

    static function int index_after(string path, string scope);
      int n = scope.len();
      for (int i = 0; i + n < path.len(); i++) begin
        if (path.substr(i, i + n - 1) == scope && path[i+n] == "[") begin
          int v = 0;
          for (int j = i + n + 1; j < path.len() && path[j] != "]"; j++) v = 10 * v + (path[j] - "0");
          return v;
        end
      end
      return -1;
    endfunction

    static function bit has(string path, string part);
      int n = part.len();
      for (int i = 0; i + n <= path.len(); i++) if (path.substr(i, i + n - 1) == part) return 1;
      return 0;
    endfunction

    // class and instance from the hierarchy names of the units
    function void map();
      if (mapped) return;
      foreach (by_inst[q]) by_inst[q].delete();
      foreach (macros[i]) begin
        upset_macro m = macros[i];
        string p = m.path;
        m.cls = -1;
        m.inst = -1;
        if (has(p, ".u_hist.")) begin
          m.cls = ECC_HIST;
          m.inst = 8 * index_after(p, "g_bank") + 4 * index_after(p, "g_buf") + index_after(p, "g_sub");
        end else if (has(p, ".u_table.")) begin
          m.cls = ECC_TABLE;
          m.inst = index_after(p, "g_copy");
        end else if (has(p, ".u_coef.")) begin
          m.cls = ECC_COEF;
          m.inst = 2 * index_after(p, "g_set") + (has(p, ".u_gain.") ? 1 : 0);
        end else if (has(p, ".u_dump.")) begin
          m.cls = ECC_DUMP;
          m.inst = 4 * index_after(p, "g_half") + index_after(p, "g_word");
        end
        if (m.cls < 0 || m.inst < 0 || m.inst >= UPSET_INSTANCES[m.cls] || by_inst[m.cls].exists(m.inst)) begin
          fail($sformatf("upset: no class and instance for the macro %s", p));
          continue;
        end
        by_inst[m.cls][m.inst] = m;
      end
      mapped = 1;
    endfunction

    // every macro found once, printed
    function void check_map();
      map();
      foreach (by_inst[q]) begin
        for (int i = 0; i < UPSET_INSTANCES[q]; i++)
          if (by_inst[q].exists(i))
            $display("upset: %s %0d is %s", UPSET_CLASS_NAMES[q], i, by_inst[q][i].path);
        check(by_inst[q].size() == UPSET_INSTANCES[q], $sformatf("upset: %0d macros of class %s, expected %0d",
                                                                  by_inst[q].size(), UPSET_CLASS_NAMES[q],
                                                                  UPSET_INSTANCES[q]));
      end
      check(macros.size() == 98, $sformatf("upset: %0d macros found, expected 98", macros.size()));
    endfunction

    // the code

    static function bit [6:0] syndrome(int cls, bit [38:0] code);
      bit [6:0] s = 0;
      int k = UPSET_DATA_BITS[cls];
      bit [31:0] d = 32'(code & ((39'b1 << k) - 1));
      bit [6:0] c = 7'(code >> k);
      case (k)
        25: for (int i = 0; i < 6; i++) s[i] = ^(d & ROWS_25[i]) ^ c[i] ^ INV_25[i];
        21: for (int i = 0; i < 6; i++) s[i] = ^(d & ROWS_21[i]) ^ c[i] ^ INV_21[i];
        default: for (int i = 0; i < 7; i++) s[i] = ^(d & ROWS_32[i]) ^ c[i] ^ INV_32[i];
      endcase
      return s;
    endfunction

    static function bit [6:0] column(int cls, int j);
      bit [6:0] col = 0;
      int k = UPSET_DATA_BITS[cls];
      for (int i = 0; i < ((k == 32) ? 7 : 6); i++)
        col[i] = (k == 25) ? ROWS_25[i][j] : (k == 21) ? ROWS_21[i][j] : ROWS_32[i][j];
      return col;
    endfunction

    static function upset_decode_e decode(int cls, bit [38:0] code);
      bit [6:0] s = syndrome(cls, code);
      if (s == 0) return WORD_CLEAN;
      if ($countones(s) == 1) return WORD_CORRECTED;
      for (int j = 0; j < UPSET_DATA_BITS[cls]; j++) if (column(cls, j) == s) return WORD_CORRECTED;
      return WORD_UNCORRECTABLE;
    endfunction

    static function bit [38:0] encode(int cls, bit [31:0] data);
      int k = UPSET_DATA_BITS[cls];
      bit [38:0] code = 39'(data) & ((39'b1 << k) - 1);
      bit [6:0] s = syndrome(cls, code);
      return code | (39'(s) << k);
    endfunction

    // macro events, from the taps

    function void on_read(int id, int word, bit [38:0] value, longint cycle);
      upset_macro m = macros[id];
      upset_decode_e got;
      upset_decode_e want;
      bit [38:0] code;
      map();
      if (m.cls < 0) return;
      // up to the cycle in which the first reset reaches the logic a unit may read from its power-up state, and
      // the reset cuts that read off
      if (cycle <= longint'(RESET_LATENCY)) return;
      code = value & ((39'b1 << UPSET_CODE_BITS[m.cls]) - 1);
      got = decode(m.cls, code);
      if (m.cls == ECC_HIST) begin
        if (cycle != hist_read_cycle) hist_reads = 0;
        hist_read_cycle = cycle;
        hist_reads++;
        if (hist_reads == UPSET_INSTANCES[ECC_HIST]) all_hist_read_cycle = cycle;
      end
      if (!m.written.exists(word)) begin
        fail($sformatf("upset: %s %0d word %0d read in cycle %0d before any write", UPSET_CLASS_NAMES[m.cls],
                       m.inst, word, cycle));
      end else begin
        int flipped = m.state.exists(word) ? $countones(m.state[word]) : 0;
        want = (flipped == 0) ? WORD_CLEAN : (flipped == 1) ? WORD_CORRECTED : WORD_UNCORRECTABLE;
        if (got != want) begin
          errors++;
          fail($sformatf("upset: %s %0d word %0d read in cycle %0d decodes as %s, expected %s (flipped %h)",
                         UPSET_CLASS_NAMES[m.cls], m.inst, word, cycle, got.name(), want.name(),
                         m.state.exists(word) ? m.state[word] : 39'h0));
        end
      end
      if (got == WORD_CLEAN) return;
      begin
        upset_read_t r;
        r.cycle = cycle;
        r.cls = m.cls;
        r.inst = m.inst;
        r.word = word;
        r.ue = (got == WORD_UNCORRECTABLE);
        r.write_cycle = m.written.exists(word) ? m.written[word] : -1;
        if (r.ue) begin
          ue[m.cls]++;
          ue_reads.push_back(r);
        end else ce[m.cls]++;
        counted.push_back(r);
        pending.push_back(r);
      end
    endfunction

    function void on_write(int id, int word, longint cycle);
      upset_macro m = macros[id];
      map();
      if (m.cls < 0) return;
      m.written[word] = cycle;
      m.state.delete(word);
      m.write_open = 1;
      m.write_word = word;
      writes[m.cls]++;
      recent_macro[m.cls].push_back(id);
      recent_word[m.cls].push_back(word);
      if (recent_macro[m.cls].size() > UPSET_RECENT) begin
        void'(recent_macro[m.cls].pop_front());
        void'(recent_word[m.cls].pop_front());
      end
    endfunction

    function void on_stored(int id, bit [38:0] value);
      macros[id].write_value = value;
    endfunction

    // Writes of a cycle are settled in the middle of the next: the injection goes to the lowest instance of its
    // class written in cycle arm + 2 or later, and every other stored word must be a clean code word.
    function void settle(longint cycle);
      bit [1:0] cls = inj_reg[3:2];
      bit [38:0] mask = inj_mask();
      now = cycle + 1;
      map();
      for (int q = 0; q < ECC_CLASSES; q++) begin
        for (int i = 0; i < UPSET_INSTANCES[q]; i++) begin
          upset_macro m;
          bit [38:0] spare;
          bit take;
          if (!by_inst[q].exists(i)) continue;
          m = by_inst[q][i];
          if (!m.write_open) continue;
          m.write_open = 0;
          // a write from the power-up state, up to the cycle the first reset reaches the logic, stores no known word
          if (cycle <= longint'(RESET_LATENCY)) begin
            m.written.delete(m.write_word);
            m.state.delete(m.write_word);
            continue;
          end
          take = inj_armed && q == cls && cycle >= inj_arm_cycle + 2;
          spare = m.write_value >> UPSET_CODE_BITS[q];
          check(spare == 0, $sformatf("upset: %s %0d word %0d written in cycle %0d with spare bits %h",
                                      UPSET_CLASS_NAMES[q], i, m.write_word, cycle, spare));
          if (take) begin
            bit [38:0] code = m.write_value ^ mask;
            check(decode(q, code) == WORD_CLEAN && syndrome(q, m.write_value) != 0,
                  $sformatf("upset: injected write of %s %0d word %0d in cycle %0d stores %h, not a code word with bits %h flipped",
                            UPSET_CLASS_NAMES[q], i, m.write_word, cycle, m.write_value, mask));
            m.state[m.write_word] = mask;
            inj_armed = 0;
            inj_take_cycle = cycle;
            inj_old_acted = inj_acted;
            inj_acted = (32'(m.write_word) << 18) | (32'(i) << 11) | (32'b1 << 10);
            $display("upset: injection taken by %s %0d word %0d in cycle %0d", UPSET_CLASS_NAMES[q], i,
                     m.write_word, cycle);
          end else begin
            check(syndrome(q, m.write_value) == 0, $sformatf(
                  "upset: %s %0d word %0d written in cycle %0d stores %h, not a clean code word",
                  UPSET_CLASS_NAMES[q], i, m.write_word, cycle, m.write_value));
          end
        end
      end
      random_step();
    endfunction

    // the next flip a tap applies, recorded as applied
    function bit next_flip(int id, output int word, output bit [38:0] mask);
      upset_macro m = macros[id];
      bit [38:0] s;
      if (m.flip_word.size() == 0) return 0;
      word = m.flip_word.pop_front();
      mask = m.flip_mask.pop_front();
      s = m.state.exists(word) ? m.state[word] : 39'h0;
      m.state[word] = s ^ mask;
      flips[m.cls]++;
      return 1;
    endfunction

    // test API

    function void upset_flip(int cls, int inst, int word, bit [38:0] mask);
      upset_macro m;
      map();
      if (!by_inst[cls].exists(inst)) begin
        fail($sformatf("upset: no macro %s %0d", UPSET_CLASS_NAMES[cls], inst));
        return;
      end
      m = by_inst[cls][inst];
      m.flip_word.push_back(word);
      m.flip_mask.push_back(mask);
    endfunction

    function void upset_random(bit [ECC_CLASSES-1:0] cls_mask, real rate, bit double_flip);
      random_classes = cls_mask;
      random_rate = rate;
      random_double = double_flip;
    endfunction

    function void upset_stop();
      random_classes = 0;
    endfunction

    function bit [38:0] random_mask(int cls, bit double_flip);
      int n = UPSET_CODE_BITS[cls];
      int a = rng.range(n - 1, 0);
      int b;
      if (!double_flip) return 39'b1 << a;
      b = rng.range(n - 2, 0);
      if (b >= a) b++;
      return (39'b1 << a) | (39'b1 << b);
    endfunction

    // one flip now and then, in a word of the class written lately that holds no flip yet
    function void random_step();
      int q;
      int k;
      upset_macro m;
      int word;
      if (random_classes == 0) return;
      if (rng.range(999_999, 0) >= int'(random_rate * 1_000_000.0)) return;
      do q = rng.range(ECC_CLASSES - 1, 0); while (!random_classes[q]);
      if (recent_macro[q].size() == 0) return;
      k = rng.range(recent_macro[q].size() - 1, 0);
      m = macros[recent_macro[q][k]];
      word = recent_word[q][k];
      if (m.state.exists(word) || m.flip_word.size() > 0) return;
      m.flip_word.push_back(word);
      m.flip_mask.push_back(random_mask(q, random_double));
    endfunction

    // flipped bits of a word and the cycle of its last write, 0 when it was never written
    function bit word_state(int cls, int inst, int word, output bit [38:0] state, output longint write_cycle);
      upset_macro m;
      map();
      m = by_inst[cls][inst];
      state = m.state.exists(word) ? m.state[word] : 39'h0;
      write_cycle = m.written.exists(word) ? m.written[word] : -1;
      return m.written.exists(word);
    endfunction

    function bit last_write(int cls, output int inst, output int word, output longint cycle);
      if (recent_macro[cls].size() == 0) return 0;
      inst = macros[recent_macro[cls][$]].inst;
      word = recent_word[cls][$];
      cycle = macros[recent_macro[cls][$]].written[word];
      return 1;
    endfunction

    // registers

    function void reset_regs();
      foreach (regs.ce_lo[q]) begin
        regs.ce_lo[q] = 0;
        regs.ce_hi[q] = 0;
        regs.ue_lo[q] = 0;
        regs.ue_hi[q] = 0;
      end
      regs.status_must = 0;
      regs.status_may = 0;
      regs.log = 0;
      regs.log_known = 1;
      regs.irq_must = 0;
      regs.irq_may = 0;
      pending.delete();
      fuzz_cycle = -1;
      inj_reg = 0;
      inj_armed = 0;
      inj_take_cycle = -1;
      inj_old_acted = 0;
      inj_acted = 0;
    endfunction

    function bit [38:0] inj_mask();
      bit [38:0] mask = 39'b1 << inj_reg[9:4];
      if (inj_reg[1]) mask |= 39'b1 << (inj_reg[9:4] + 1);
      return mask;
    endfunction

    // the reads of one cycle, landing at the end of cycle + ECC_EV_LAT
    function void apply(inout upset_regs_t r, input upset_read_t group[$], input bit fuzz,
                        input bit [ECC_CLASSES-1:0] fuzz_count,
                        input bit [7:0] fuzz_status, input bit [1:0] fuzz_irq);
      bit [7:0] status_must = r.status_must;
      bit [7:0] status_may = r.status_may;
      bit log_done = 0;
      for (int q = 0; q < ECC_CLASSES; q++) begin
        int first = -1;
        foreach (group[i])
        if (group[i].cls == q && group[i].ue && (first < 0 || group[i].inst < group[first].inst)) first = i;
        if (first < 0 || log_done) continue;
        if (status_may[2*q+1]) begin
          r.log_known = 0;
          log_done = 1;
        end else if (!status_must[2*q+1]) begin
          r.log = (32'b1 << 31) | (32'(q) << 24) | (32'(group[first].inst) << 16) | 32'(group[first].word);
          r.log_known = 1;
          log_done = 1;
        end
      end
      foreach (group[i]) begin
        int q = group[i].cls;
        int b = 2 * q + group[i].ue;
        bit loose = fuzz && fuzz_count[q];
        if (group[i].ue) begin
          if (!loose) r.ue_lo[q]++;
          r.ue_hi[q]++;
        end else begin
          if (!loose) r.ce_lo[q]++;
          r.ce_hi[q]++;
        end
        if (fuzz && fuzz_status[b]) r.status_may[b] = 1;
        else r.status_must[b] = 1;
        if (fuzz && fuzz_irq[group[i].ue]) r.irq_may[group[i].ue] = 1;
        else r.irq_must[group[i].ue] = 1;
      end
    endfunction

    function void take_group(ref upset_read_t group[$], input longint upto);
      group.delete();
      if (pending.size() == 0 || pending[0].cycle + ECC_EV_LAT > upto) return;
      group.push_back(pending.pop_front());
      while (pending.size() > 0 && pending[0].cycle == group[0].cycle) group.push_back(pending.pop_front());
    endfunction

    // every read landing by the end of cycle upto
    function void advance(longint upto);
      upset_read_t group[$];
      forever begin
        take_group(group, upto);
        if (group.size() == 0) break;
        apply(regs, group, group[0].cycle + ECC_EV_LAT == fuzz_cycle, fuzz_count, fuzz_status, fuzz_irq);
      end
    endfunction

    // the state a read with access cycle a may see: the reads landing by a - 2 surely, those landing in a - 1
    // perhaps
    function void read_window(longint a, output upset_regs_t early, output upset_regs_t late);
      upset_read_t group[$];
      advance(a - 2);
      early = regs;
      late = regs;
      foreach (pending[i]) if (pending[i].cycle + ECC_EV_LAT == a - 1) group.push_back(pending[i]);
      if (group.size() > 0) apply(late, group, a - 1 == fuzz_cycle, fuzz_count, fuzz_status, fuzz_irq);
    endfunction

    // a write with access cycle a: reads landing in a - 1 may come before or after it
    function void write_edge(longint a);
      advance(a - 2);
      fuzz_cycle = a - 1;
      fuzz_count = 0;
      fuzz_status = 0;
      fuzz_irq = 0;
    endfunction

    function void clear_count(int q, longint a);
      write_edge(a);
      fuzz_count[q] = 1;
      regs.ce_lo[q] = 0;
      regs.ce_hi[q] = 0;
      regs.ue_lo[q] = 0;
      regs.ue_hi[q] = 0;
    endfunction

    function void clear_status(bit [7:0] bits, longint a);
      write_edge(a);
      fuzz_status = bits;
      regs.status_must &= ~bits;
      regs.status_may &= ~bits;
    endfunction

    // INT_STATUS bits 10 and 11 that the reads set by the end of cycle upto, and those they may have set
    function void irq_take(longint upto, output bit [1:0] must, output bit [1:0] may);
      advance(upto);
      must = regs.irq_must;
      may = regs.irq_may;
      regs.irq_must = 0;
      regs.irq_may = 0;
    endfunction

    function void clear_irq(bit [1:0] bits, longint a);
      write_edge(a);
      fuzz_irq = bits;
    endfunction

    function void inject_write(bit [31:0] d, longint a);
      inj_reg = d[9:0];
      inj_armed = d[0];
      inj_arm_cycle = a;
    endfunction

    static function bit [31:0] sat16(longint unsigned x);
      return (x > 16'hffff) ? 32'hffff : 32'(x);
    endfunction

    // "" when a read of an ECC register with access cycle a may return d
    function string read_error(bit [11:0] addr, bit [31:0] d, longint a);
      upset_regs_t early;
      upset_regs_t late;
      read_window(a, early, late);
      case (addr)
        REG_ECC_COUNT_HIST, REG_ECC_COUNT_TABLE, REG_ECC_COUNT_COEF, REG_ECC_COUNT_DUMP: begin
          int q = (addr - REG_ECC_COUNT_HIST) / 4;
          bit [31:0] ce_lo = sat16(early.ce_lo[q]);
          bit [31:0] ce_hi = sat16(late.ce_hi[q]);
          bit [31:0] ue_lo = sat16(early.ue_lo[q]);
          bit [31:0] ue_hi = sat16(late.ue_hi[q]);
          if (d[15:0] < ce_lo || d[15:0] > ce_hi || d[31:16] < ue_lo || d[31:16] > ue_hi)
            return $sformatf("ECC_COUNT_%s %08h, expected corrected %0d to %0d, uncorrectable %0d to %0d",
                             UPSET_CLASS_NAMES[q], d, ce_lo, ce_hi, ue_lo, ue_hi);
        end
        REG_ECC_STATUS:
        if ((d & early.status_must) != early.status_must || (d & ~(late.status_must | late.status_may)) != 0)
          return $sformatf("ECC_STATUS %02h, expected %02h (may %02h)", d, early.status_must,
                           late.status_must | late.status_may);
        REG_ECC_LOG:
        if (early.log_known && late.log_known && d != early.log && d != late.log)
          return $sformatf("ECC_LOG %08h, expected %08h", d, early.log);
        REG_ECC_INJECT: begin
          bit [31:0] low = {22'b0, inj_reg[9:1], inj_armed};
          if (inj_armed) begin
            if (d[9:0] != low[9:0]) return $sformatf("ECC_INJECT %08h, expected %03h in [9:0] while armed", d, low);
          end else if (inj_take_cycle >= 0 && a >= inj_take_cycle + 5) begin
            if (d != (inj_acted | low)) return $sformatf("ECC_INJECT %08h, expected %08h", d, inj_acted | low);
          end else if (inj_take_cycle >= 0) begin
            if (d[9:1] != low[9:1] || (d != (inj_acted | low) && d[31:10] != inj_old_acted[31:10]))
              return $sformatf("ECC_INJECT %08h around the taking write, expected %08h", d, inj_acted | low);
          end else if (d[9:0] != low[9:0]) return $sformatf("ECC_INJECT %08h, expected %03h in [9:0]", d, low);
        end
        default: ;
      endcase
      return "";
    endfunction

    // settled values for tests, as a read long after the last read would see them
    function void read_count(int q, output longint unsigned ce_count, output longint unsigned ue_count);
      advance(now);
      ce_count = regs.ce_hi[q];
      ue_count = regs.ue_hi[q];
    endfunction

    function void expect_status(output bit [7:0] must, output bit [7:0] may);
      advance(now);
      must = regs.status_must;
      may = regs.status_may;
    endfunction

    function void expect_log(output bit [31:0] log, output bit known);
      advance(now);
      log = regs.log;
      known = regs.log_known;
    endfunction
  endclass

  lrp_upset upset = new();
endpackage
