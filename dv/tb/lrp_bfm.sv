package lrp_bfm_pkg;
  import lrp_pkg::*;
  import lrp_tb_common_pkg::*;
  import lrp_plant_pkg::*;
  import lrp_model_pkg::lrp_model;

  // shot code port

  class code_ask;
    bit [7:0] tag;
    // a held request waits for the slot of its shot, so its answer comes late
    bit hold;
    bit sent;
    bit answered;
    longint sent_cycle;
    bit [31:0] cfg;
    int expected;
    int delay;
  endclass

  class code_driver;
    virtual lrp_tb_if vif;
    lrp_model model;
    code_ask todo[$];
    code_ask flight[$];
    // percentage of cycles in which no request is presented
    int unsigned gap_pct = 0;
    bit pres_valid;
    longint unsigned sent = 0;
    longint unsigned answered = 0;
    longint unsigned lost = 0;
    longint first_sent_cycle = -1;
    longint last_sent_cycle = -1;
    bit sent_at[longint];
    lrp_rng rng;

    function new(virtual lrp_tb_if vif, lrp_model model);
      this.vif = vif;
      this.model = model;
      rng = new("code_driver");
    endfunction

    function code_ask ask(bit [7:0] tag, bit hold = 0);
      code_ask a = new();
      a.tag = tag;
      a.hold = hold;
      todo.push_back(a);
      return a;
    endfunction

    function bit idle();
      return todo.size() == 0 && flight.size() == 0;
    endfunction

    // o_code_req_ready is a register, so its value at the falling edge is the one the rising edge samples
    function void drive(bit live);
      pres_valid = live && todo.size() > 0 && !todo[0].hold && vif.code_req_ready === 1'b1 &&
          (gap_pct == 0 || rng.range(99, 0) >= gap_pct);
      vif.code_req_valid <= pres_valid;
      vif.code_req_tag <= pres_valid ? todo[0].tag : 8'h0;
    endfunction

    // called before the model takes the register writes of this cycle, so it holds CODE_CFG as it stands
    function void sample();
      if (!vif.rst_n) begin
        lost += flight.size();
        flight.delete();
        pres_valid = 0;
        return;
      end
      if (vif.code_rsp_valid === 1'b1) begin
        if (flight.size() == 0) begin
          fail($sformatf("code answer for tag %0d in cycle %0d without a request", vif.code_rsp_tag, vif.cycle));
        end else begin
          code_ask a = flight.pop_front();
          check(vif.code_rsp_tag == a.tag && vif.cycle == a.sent_cycle + CODE_LATENCY,
                $sformatf("code answer in cycle %0d for tag %0d, expected tag %0d requested in cycle %0d",
                          vif.cycle, vif.code_rsp_tag, a.tag, a.sent_cycle));
          check(vif.code_rsp_delay == a.expected,
                $sformatf("code answer for tag %0d with CODE_CFG %08h: delay %0d, expected %0d", a.tag, a.cfg,
                          vif.code_rsp_delay, a.expected));
          a.answered = 1;
          a.delay = vif.code_rsp_delay;
          answered++;
        end
      end
      if (flight.size() > 0 && flight[0].sent_cycle + CODE_LATENCY < vif.cycle) begin
        fail($sformatf("no code answer for tag %0d requested in cycle %0d", flight[0].tag, flight[0].sent_cycle));
        void'(flight.pop_front());
      end
      if (pres_valid && vif.code_req_ready) begin
        code_ask a = todo.pop_front();
        a.sent = 1;
        a.sent_cycle = vif.cycle;
        a.cfg = model.regs[REG_CODE_CFG];
        a.expected = model.code_delay_now(a.tag);
        flight.push_back(a);
        sent++;
        if (first_sent_cycle < 0) first_sent_cycle = vif.cycle;
        last_sent_cycle = vif.cycle;
        sent_at[vif.cycle] = 1;
      end
      pres_valid = 0;
    endfunction
  endclass

  // a shot whose words are drawn from the plant at its slot, with the delay answered for it
  class coded_shot extends tb_shot;
    code_ask ask;
    bit fired = 0;
    int delay = 0;
  endclass

  // events and markers

  class stream_driver;
    virtual lrp_tb_if vif;
    tb_shot shots[$];
    int unsigned idx0;
    int unsigned idx1;
    longint gap_left;
    bit gap_loaded;

    // knobs
    int unsigned idle_pct = 20;
    int unsigned max_lanes = 4;
    bit sparse_lanes = 1;
    int unsigned share_pct = 50;
    // shot starts at least this many cycles apart (1,332 is 400 kHz), 0 for back to back
    int unsigned shot_period = 1332;
    longint shot_start = -100000;

    // what is presented now
    bit [3:0] pres_lanes;
    bit [3:0][31:0] pres_words;
    bit [3:0] pres_from_next;
    bit pres_mrk;

    // statistics over cycles with something to send
    longint unsigned busy_cycles;
    longint unsigned ready_cycles;
    longint unsigned sent_events;
    longint unsigned sent_markers;
    longint last_marker_cycle;

    // coded shots
    lrp_plant plant;
    longint unsigned coded_fired;
    longint unsigned late_fired;

    lrp_rng rng;

    function new(virtual lrp_tb_if vif);
      this.vif = vif;
      rng = new("stream");
      clear();
    endfunction

    function void clear();
      shots.delete();
      idx0 = 0;
      idx1 = 0;
      gap_loaded = 0;
      pres_lanes = 0;
      pres_mrk = 0;
      pres_from_next = 0;
      busy_cycles = 0;
      ready_cycles = 0;
      sent_events = 0;
      sent_markers = 0;
      coded_fired = 0;
      late_fired = 0;
    endfunction

    // draw the words of a coded shot at its slot, with delay 0 when its answer is not in
    function void fire(tb_shot s);
      coded_shot c;
      if (!$cast(c, s) || c.fired) return;
      c.fired = 1;
      coded_fired++;
      if (c.ask.answered) begin
        c.delay = c.ask.delay;
      end else begin
        c.delay = 0;
        c.ask.hold = 0;
        late_fired++;
        vif.code_late_fires++;
      end
      plant.gen_shot(c.tag, c.words, c.delay);
      // the marker closes the shot no earlier than its delayed fire
      c.marker_at = vif.cycle + longint'($ceil(CODE_BIN_NS * c.delay / CLK_NS));
    endfunction

    function bit idle();
      return shots.size() == 0;
    endfunction

    function void sample();
      bit rdy = vif.tdc_ready[0];
      if (!vif.rst_n) return;
      if (pres_lanes != 0 || pres_mrk) begin
        busy_cycles++;
        if (rdy) ready_cycles++;
      end
      if (!rdy) return;
      if (pres_mrk && vif.mrk_ready) begin
        sent_markers++;
        last_marker_cycle = vif.cycle;
      end
      for (int l = 0; l < 4; l++) begin
        if (!pres_lanes[l]) continue;
        sent_events++;
        if (pres_from_next[l]) idx1++;
        else idx0++;
      end
      if (pres_mrk) begin
        void'(shots.pop_front());
        idx0 = idx1;
        idx1 = 0;
        gap_loaded = (idx0 > 0);
        gap_left = 0;
      end
      pres_lanes = 0;
      pres_mrk = 0;
      pres_from_next = 0;
    endfunction

    // pick k lanes, ascending
    function bit [3:0] pick_lanes(int k);
      bit [3:0] m = 0;
      if (!sparse_lanes) return 4'((1 << k) - 1);
      while ($countones(m) < k) m[rng.range(3, 0)] = 1;
      return m;
    endfunction

    function void fill(tb_shot s, int unsigned idx, bit from_next, int budget);
      int n = s.words.size() - idx;
      int k;
      bit [3:0] m;
      int used = 0;
      if (n <= 0 || budget <= 0) return;
      k = (max_lanes < budget) ? max_lanes : budget;
      k = rng.range(k, 1);
      if (max_lanes == 4 && idle_pct == 0) k = budget;
      if (k > n) k = n;
      m = pick_lanes(k) & ~pres_lanes;
      for (int l = 0; l < 4; l++) begin
        if (!m[l]) continue;
        pres_lanes[l] = 1;
        pres_words[l] = s.words[idx+used];
        pres_from_next[l] = from_next;
        used++;
      end
    endfunction

    function void drive(bit live);
      if (!live) begin
        pres_lanes = 0;
        pres_mrk = 0;
      end else if (pres_lanes == 0 && !pres_mrk && shots.size() > 0) begin
        tb_shot s = shots[0];
        if (!gap_loaded) begin
          longint due = shot_start + shot_period - vif.cycle;
          gap_loaded = 1;
          gap_left = s.gap_before;
          if (shot_period > 0 && due > gap_left) gap_left = due;
          if (gap_left == 0) shot_start = vif.cycle;
        end
        if (gap_left > 0) begin
          gap_left--;
          if (gap_left == 0) shot_start = vif.cycle + 1;
        end else begin
          fire(s);
          if (idx0 < s.words.size()) begin
            if (rng.range(99, 0) >= idle_pct) fill(s, idx0, 0, 4);
          end else if (s.send_marker) begin
            if (vif.cycle >= s.marker_at) begin
              pres_mrk = 1;
              if (shots.size() > 1 && shots[1].gap_before == 0 && shot_period == 0 &&
                  rng.range(99, 0) < share_pct)
                fill(shots[1], idx1, 1, 4);
            end
          end else begin
            void'(shots.pop_front());
            idx0 = 0;
            gap_loaded = 0;
          end
        end
      end
      vif.tdc_valid <= pres_lanes;
      for (int l = 0; l < 4; l++) vif.tdc_data[l] <= pres_lanes[l] ? pres_words[l] : 32'h0;
      vif.mrk_valid <= pres_mrk;
      vif.mrk_tag <= pres_mrk ? shots[0].tag : 8'h0;
    endfunction
  endclass

  // temperature sensor

  class temp_sensor;
    virtual lrp_tb_if vif;
    int code = 2048;

    function new(virtual lrp_tb_if vif);
      this.vif = vif;
    endfunction

    function void drive();
      vif.temp_code <= 12'(code);
    endfunction
  endclass

  // apb master

  // at_cycle: the earliest setup cycle, 0 for at once
  typedef struct {
    int id;
    bit write;
    bit [11:0] addr;
    bit [31:0] data;
    longint at_cycle;
  } apb_req_t;

  typedef struct {
    int id;
    bit write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [31:0] rdata;
    bit err;
    longint cycle;
  } apb_done_t;

  class apb_master;
    virtual lrp_tb_if vif;
    apb_req_t q[$];
    apb_done_t results[int];
    apb_done_t completed[$];
    int next_id = 0;
    int state = 0;
    apb_req_t cur;
    int wait_cycles;
    int unsigned max_wait = 64;
    int unsigned worst_wait = 0;
    lrp_rng rng;

    function new(virtual lrp_tb_if vif);
      this.vif = vif;
      rng = new("apb");
    endfunction

    function void clear();
      q.delete();
      state = 0;
    endfunction

    function void sample();
      if (!vif.rst_n) begin
        state = 0;
        return;
      end
      if (state == 2) begin
        if (vif.pready) begin
          apb_done_t d;
          d.id = cur.id;
          d.write = cur.write;
          d.addr = cur.addr;
          d.wdata = cur.data;
          d.rdata = vif.prdata;
          d.err = vif.pslverr;
          d.cycle = vif.cycle;
          results[cur.id] = d;
          completed.push_back(d);
          if (wait_cycles > worst_wait) worst_wait = wait_cycles;
          state = 0;
        end else begin
          wait_cycles++;
          if (wait_cycles > max_wait)
            $fatal(1, "apb: no PREADY for %0d cycles at address 0x%03h", wait_cycles, cur.addr);
        end
      end
    endfunction

    function void drive(bit live);
      if (!live) begin
        state = 0;
        vif.psel <= 0;
        vif.penable <= 0;
      end else if (state == 0 && q.size() > 0 && q[0].at_cycle > vif.cycle) begin
        vif.psel <= 0;
        vif.penable <= 0;
      end else if (state == 0 && q.size() > 0) begin
        cur = q.pop_front();
        state = 1;
        vif.psel <= 1;
        vif.penable <= 0;
        vif.pwrite <= cur.write;
        vif.paddr <= cur.addr;
        vif.pwdata <= cur.write ? cur.data : 32'h0;
        vif.pstrb <= cur.write ? 4'(rng.range(15, 0)) : 4'h0;
        vif.pprot <= 3'(rng.range(7, 0));
      end else if (state == 1) begin
        state = 2;
        wait_cycles = 0;
        vif.penable <= 1;
      end else if (state == 0) begin
        vif.psel <= 0;
        vif.penable <= 0;
      end
    endfunction

    task transfer(bit write, bit [11:0] addr, bit [31:0] data, output apb_done_t d);
      apb_req_t r;
      r.id = next_id++;
      r.write = write;
      r.addr = addr;
      r.data = data;
      q.push_back(r);
      while (!results.exists(r.id)) @(posedge vif.clk);
      d = results[r.id];
      results.delete(r.id);
    endtask

    task write(bit [11:0] addr, bit [31:0] data);
      apb_done_t d;
      transfer(1, addr, data, d);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      apb_done_t d;
      transfer(0, addr, 0, d);
      data = d.rdata;
    endtask
  endclass

  // axi slave memory

  typedef struct {
    bit [31:0] addr;
    int len;
    longint cycle;
  } axi_addr_t;

  typedef struct {
    bit [31:0] addr;
    int len;
    bit [1:0] resp;
    longint aw_cycle;
    longint last_cycle;
    bit [127:0] data[$];
  } axi_wburst_t;

  typedef struct {
    bit [1:0] resp;
    longint due;
    bit [31:0] addr;
  } axi_b_t;

  typedef struct {
    bit [31:0] addr;
    int len;
    bit [1:0] resp;
    longint ar_cycle;
    longint last_cycle;
  } axi_rburst_t;

  class axi_slave;
    virtual lrp_tb_if vif;
    tb_memory mem;

    // Stalls in percent per channel and response latency. The first R beat of a burst is presented r_lat + 1
    // cycles after its AR handshake at the earliest, r_lat drawn from r_lat_min to r_lat_max.
    int unsigned aw_stall = 0;
    int unsigned w_stall = 0;
    int unsigned b_stall = 0;
    int unsigned ar_stall = 0;
    int unsigned r_stall = 0;
    int unsigned b_lat_max = 4;
    int unsigned r_lat_min = 1;
    int unsigned r_lat_max = 8;
    // long stall windows: every period cycles all readies drop for len cycles
    int unsigned freeze_period = 0;
    int unsigned freeze_len = 0;
    // readies low and no new B or R beat before this cycle, so a test can place handshakes
    longint hold_until = 0;
    // With r_data_at_ar set, the data of a read burst is taken from memory at its AR handshake, as a memory that
    // serves the read at once would, and a later write to memory does not reach its beats.
    bit r_data_at_ar = 0;

    // error ranges
    bit [31:0] err_lo[$];
    bit [31:0] err_hi[$];
    bit [1:0] err_resp = 2'b10;

    // read beats held back while their address lies in a range, so a test can place a load's end
    bit [31:0] hold_lo[$];
    bit [31:0] hold_hi[$];
    bit hold_hit;

    // the B response of the burst at b_hold_addr is given no earlier than cycle b_at
    bit b_hold = 0;
    bit [31:0] b_hold_addr = 0;
    longint b_at = 0;
    axi_b_t bdone[$];

    axi_addr_t awq[$];
    bit [127:0] wq_data[$];
    bit [15:0] wq_strb[$];
    bit wq_last[$];
    axi_b_t bq[$];
    int b_outstanding;
    axi_addr_t arq[$];
    int r_outstanding;
    int r_beat;
    longint r_due;
    bit r_first;
    bit [127:0] r_data[$];

    axi_wburst_t wdone[$];
    axi_rburst_t rdone[$];
    axi_rburst_t rstart[$];

    // presented this cycle
    bit p_b;
    bit [1:0] p_bresp;
    bit p_r;

    int unsigned max_w_outstanding = 0;
    lrp_rng rng;

    function new(virtual lrp_tb_if vif, tb_memory mem);
      this.vif = vif;
      this.mem = mem;
      rng = new("axi");
      clear();
    endfunction

    function void clear();
      awq.delete();
      wq_data.delete();
      wq_strb.delete();
      wq_last.delete();
      bq.delete();
      arq.delete();
      b_outstanding = 0;
      r_outstanding = 0;
      r_beat = 0;
      r_first = 1;
      r_data.delete();
      p_b = 0;
      p_r = 0;
      wdone.delete();
      rdone.delete();
      rstart.delete();
      bdone.delete();
    endfunction

    function bit is_err(bit [31:0] a, int beats);
      foreach (err_lo[i]) if (a + 16 * beats > err_lo[i] && a <= err_hi[i]) return 1;
      return 0;
    endfunction

    function bit held(bit [31:0] a);
      foreach (hold_lo[i]) if (a >= hold_lo[i] && a <= hold_hi[i]) return 1;
      return 0;
    endfunction

    function bit frozen();
      if (vif.cycle < hold_until) return 1;
      if (freeze_period == 0) return 0;
      return (vif.cycle % freeze_period) < freeze_len;
    endfunction

    function void check_attr(string ch, bit [3:0] id, bit [31:0] a, bit [7:0] len, bit [2:0] size,
                             bit [1:0] burst, bit [3:0] cache, bit [2:0] prot);
      check(id == 0, $sformatf("axi %s: id %0d, expected 0", ch, id));
      check(size == 3'd4, $sformatf("axi %s: size %0d, expected 4", ch, size));
      check(burst == 2'b01, $sformatf("axi %s: burst %0d, expected INCR", ch, burst));
      check(cache == 4'b0011, $sformatf("axi %s: cache 0x%0h, expected 0x3", ch, cache));
      check(prot == 0, $sformatf("axi %s: prot %0d, expected 0", ch, prot));
      check(a[3:0] == 0, $sformatf("axi %s: address 0x%08h not 16-byte aligned", ch, a));
      check(len <= 15, $sformatf("axi %s: burst of %0d beats", ch, len + 1));
      check((a & 32'hfff) + 16 * (len + 1) <= 4096,
            $sformatf("axi %s: burst at 0x%08h of %0d beats crosses 4 KB", ch, a, len + 1));
    endfunction

    function void sample();
      if (!vif.rst_n) begin
        clear();
        return;
      end
      if (vif.awvalid && vif.awready) begin
        axi_addr_t x;
        x.addr = vif.awaddr;
        x.len = vif.awlen + 1;
        x.cycle = vif.cycle;
        check_attr("aw", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache,
                   vif.awprot);
        awq.push_back(x);
        b_outstanding++;
        if (b_outstanding > max_w_outstanding) max_w_outstanding = b_outstanding;
        check(b_outstanding <= 4, $sformatf("axi: %0d write bursts outstanding", b_outstanding));
      end
      if (vif.wvalid && vif.wready) begin
        wq_data.push_back(vif.wdata);
        wq_strb.push_back(vif.wstrb);
        wq_last.push_back(vif.wlast);
      end
      if (p_b && vif.bready) begin
        axi_b_t b = bq[0];
        b.due = vif.cycle;
        bdone.push_back(b);
        void'(bq.pop_front());
        b_outstanding--;
        p_b = 0;
      end
      if (vif.arvalid && vif.arready) begin
        axi_addr_t x;
        axi_rburst_t s;
        x.addr = vif.araddr;
        x.len = vif.arlen + 1;
        x.cycle = vif.cycle;
        check_attr("ar", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache,
                   vif.arprot);
        arq.push_back(x);
        if (r_data_at_ar)
          for (int i = 0; i < x.len; i++) r_data.push_back(mem.read16(x.addr + 16 * i));
        r_outstanding++;
        check(r_outstanding <= 1, $sformatf("axi: %0d read bursts outstanding", r_outstanding));
        s.addr = x.addr;
        s.len = x.len;
        s.ar_cycle = x.cycle;
        rstart.push_back(s);
      end
      if (p_r && vif.rready) begin
        r_beat++;
        p_r = 0;
        if (r_beat == arq[0].len) begin
          axi_rburst_t d;
          d.addr = arq[0].addr;
          d.len = arq[0].len;
          d.resp = is_err(arq[0].addr, arq[0].len) ? err_resp : 2'b00;
          d.ar_cycle = arq[0].cycle;
          d.last_cycle = vif.cycle;
          rdone.push_back(d);
          void'(arq.pop_front());
          r_outstanding--;
          r_beat = 0;
          r_first = 1;
          r_data.delete();
        end
      end
      // complete write bursts whose beats are all in
      while (awq.size() > 0 && wq_data.size() >= awq[0].len) begin
        axi_wburst_t d;
        axi_b_t b;
        d.addr = awq[0].addr;
        d.len = awq[0].len;
        d.aw_cycle = awq[0].cycle;
        d.last_cycle = vif.cycle;
        d.resp = is_err(d.addr, d.len) ? err_resp : 2'b00;
        for (int i = 0; i < d.len; i++) begin
          bit [127:0] data = wq_data.pop_front();
          bit [15:0] strb = wq_strb.pop_front();
          bit last = wq_last.pop_front();
          check(last == (i == d.len - 1), $sformatf("axi w: WLAST %0d on beat %0d of %0d at 0x%08h",
                                                    last, i, d.len, d.addr));
          check(strb == 16'hffff, $sformatf("axi w: strobes 0x%04h at 0x%08h", strb, d.addr));
          if (d.resp == 0) mem.write16(d.addr + 16 * i, data, strb);
          d.data.push_back(data);
        end
        b.resp = d.resp;
        b.addr = d.addr;
        b.due = vif.cycle + rng.range(b_lat_max, 1);
        bq.push_back(b);
        wdone.push_back(d);
        void'(awq.pop_front());
      end
    endfunction

    // first R beat of every burst exactly cycles (1 or more) after its AR handshake, while no freeze or hold is set
    function void fixed_read_latency(int unsigned cycles);
      r_stall = 0;
      r_lat_min = cycles - 1;
      r_lat_max = cycles - 1;
    endfunction

    function bit roll(int unsigned pct);
      return rng.range(99, 0) >= pct;
    endfunction

    function void drive(bit live);
      bit fz = frozen();
      if (!live) begin
        vif.awready <= 0;
        vif.wready <= 0;
        vif.bvalid <= 0;
        vif.arready <= 0;
        vif.rvalid <= 0;
        vif.bid <= 0;
        vif.bresp <= 0;
        vif.rid <= 0;
        vif.rdata <= 0;
        vif.rresp <= 0;
        vif.rlast <= 0;
        return;
      end
      vif.awready <= !fz && roll(aw_stall);
      vif.wready <= !fz && roll(w_stall);
      vif.arready <= !fz && roll(ar_stall) && (arq.size() == 0);
      if (!p_b && bq.size() > 0 && bq[0].due <= vif.cycle && !fz && roll(b_stall) &&
          !(b_hold && bq[0].addr == b_hold_addr && vif.cycle < b_at))
        p_b = 1;
      vif.bvalid <= p_b;
      vif.bid <= 0;
      vif.bresp <= p_b ? bq[0].resp : 2'b00;
      if (!p_r && arq.size() > 0) begin
        if (r_first) begin
          r_due = vif.cycle + rng.range(r_lat_max, r_lat_min);
          r_first = 0;
        end
        if (held(arq[0].addr + 16 * r_beat)) hold_hit = 1;
        else if (vif.cycle >= r_due && !fz && roll(r_stall)) p_r = 1;
      end
      vif.rvalid <= p_r;
      vif.rid <= 0;
      if (p_r) begin
        bit [31:0] a = arq[0].addr + 16 * r_beat;
        vif.rdata <= r_data_at_ar ? r_data[r_beat] : mem.read16(a);
        vif.rresp <= is_err(arq[0].addr, arq[0].len) ? err_resp : 2'b00;
        vif.rlast <= (r_beat == arq[0].len - 1);
      end else begin
        vif.rdata <= 0;
        vif.rresp <= 0;
        vif.rlast <= 0;
      end
    endfunction
  endclass

endpackage
