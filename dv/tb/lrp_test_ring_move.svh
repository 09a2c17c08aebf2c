    // descriptor read against a ring move

    int ring_move_shots = 8;

    // read handshakes at the ports, and buffers that no write burst may reach
    longint ring_move_ar_cycle[$];
    bit [31:0] ring_move_ar_addr[$];
    longint ring_move_r_shown[$];
    longint ring_move_r_taken[$];
    bit [31:0] ring_move_keep_lo[$];
    bit [31:0] ring_move_keep_hi[$];
    bit [31:0] ring_move_keep_for[$];

    task ring_move_watch();
      bit held = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          held = 0;
          continue;
        end
        if (vif.arvalid && vif.arready) begin
          ring_move_ar_cycle.push_back(vif.cycle);
          ring_move_ar_addr.push_back(vif.araddr);
        end
        if (vif.rvalid && !held) ring_move_r_shown.push_back(vif.cycle);
        if (vif.rvalid && vif.rready) ring_move_r_taken.push_back(vif.cycle);
        held = vif.rvalid && !vif.rready;
        if (vif.awvalid && vif.awready)
          foreach (ring_move_keep_lo[i])
          if (vif.awaddr >= ring_move_keep_lo[i] && vif.awaddr <= ring_move_keep_hi[i])
            fail($sformatf("ring_move_fetch: burst at 0x%08h into buffer P 0x%08h, the point's buffer is Q 0x%08h",
                           vif.awaddr, ring_move_keep_lo[i], ring_move_keep_for[i]));
      end
    endtask

    function bit [31:0] ring_move_type();
      return {4'h0, 24'(rng.range(32'hff_ffff, 0)), 4'(DESC_TYPE_POINT)};
    endfunction

    function void ring_move_put(bit [31:0] a, bit [31:0] w[4]);
      for (int k = 0; k < 4; k++) mem.write32(a + 4 * k, w[k]);
    endfunction

    // One race on the empty ring at index h. The DESC_HEAD write posts the descriptor of buffer P, and the setup
    // cycle of the DMA_BASE or DMA_SIZE write follows gap cycles after the access cycle of the DESC_HEAD write.
    // The descriptor of buffer Q is placed at the new base beforehand, or for DMA_SIZE over that of P in the cycle
    // after the access cycle of the first DMA_SIZE write. A refused write is repeated once DMA_BUSY reads 0.
    task ring_move_case(bit size_write, int latency, int gap, bit [31:0] other_base, output bit overlap);
      string what = size_write ? "DMA_SIZE" : "DMA_BASE";
      bit [31:0] old_base = model.regs[REG_DMA_BASE];
      int size = model.regs[REG_DMA_SIZE][15:0];
      int h = model.tail;
      bit [31:0] new_base = size_write ? old_base : other_base;
      bit [11:0] ring_reg = size_write ? REG_DMA_SIZE : REG_DMA_BASE;
      bit [31:0] value = size_write ? 32'(size + 1) : other_base;
      int len = LONG_POINT_REC_BYTES;
      int points0 = sb.points_checked;
      bit [31:0] p_buf;
      bit [31:0] q_buf;
      bit [31:0] p_desc[4];
      bit [31:0] q_desc[4];
      bit [31:0] pattern[$];
      bit [31:0] old_at;
      bit [31:0] new_at;
      bit [31:0] w3;
      bit [31:0] st;
      longint head_access;
      longint ring_access;
      longint taken_at;
      longint ar = -1;
      longint shown = -1;
      longint taken = -1;
      int head_id;
      int ring_id;
      int bad = 0;
      int first_bad = -1;
      bit refused;
      apb_done_t head_done;
      apb_done_t ring_done;
      string retry = "";

      axi.fixed_read_latency(latency);
      expect_reg(REG_DESC_TAIL, h, '1, "before the race");
      check(model.regs[REG_DESC_HEAD][15:0] == h && (!size_write || h + 1 < size), $sformatf(
            "ring_move_fetch: ring not empty, or index %0d at the end of the ring of %0d before the race", h, size));

      // buffers and descriptors
      p_buf = fw.alloc(len);
      q_buf = fw.alloc(len);
      for (int i = 0; i < len; i += 4) begin
        pattern.push_back(rng.u32());
        mem.write32(p_buf + i, pattern[$]);
      end
      for (int i = 0; i < len; i += 16) mem.write16(q_buf + i, {4{32'hcccc_cccc}}, '1);
      ring_move_keep_lo.push_back(p_buf);
      ring_move_keep_hi.push_back(p_buf + len - 1);
      ring_move_keep_for.push_back(q_buf);
      p_desc = '{p_buf, len, ring_move_type(), 32'hdead_0000 | h};
      q_desc = '{q_buf, len, ring_move_type(), 32'hbeef_0000 | h};
      old_at = old_base + 16 * h;
      new_at = new_base + 16 * h;
      ring_move_put(old_at, p_desc);
      if (!size_write) ring_move_put(new_at, q_desc);

      // the race
      ring_move_ar_cycle.delete();
      ring_move_ar_addr.delete();
      ring_move_r_shown.delete();
      ring_move_r_taken.delete();
      head_access = vif.cycle + 8;
      ring_access = head_access + gap + 1;
      head_id = apb_at(1, REG_DESC_HEAD, (h + 1) % size, head_access - 1);
      ring_id = apb_at(1, ring_reg, value, ring_access - 1);
      if (size_write) begin
        while (vif.cycle < ring_access + 1) @(negedge vif.clk);
        ring_move_put(old_at, q_desc);
      end
      apb_wait(head_id, head_done);
      apb_wait(ring_id, ring_done);
      check(!head_done.err && head_done.cycle == head_access && ring_done.cycle == ring_access, $sformatf(
            "ring_move_fetch: DESC_HEAD access in cycle %0d with PSLVERR %0d, %s access in %0d, planned %0d and %0d",
            head_done.cycle, head_done.err, what, ring_done.cycle, head_access, ring_access));
      taken_at = ring_done.cycle;
      refused = ring_done.err;
      if (refused) begin
        int polls = 0;
        do begin
          apb.read(REG_STATUS, st);
          polls++;
        end while (st[6] && polls < 1000);
        check(!st[6], $sformatf("ring_move_fetch: DMA_BUSY still set after %0d reads", polls));
        apb.transfer(1, ring_reg, value, ring_done);
        check(!ring_done.err, $sformatf("ring_move_fetch: %s write refused after DMA_BUSY read 0", what));
        taken_at = ring_done.cycle;
        retry = $sformatf(", written again with access in %0d", taken_at);
      end

      // read of the old descriptor against the write
      cycles(40);
      foreach (ring_move_ar_cycle[i])
      if (ar < 0 && ring_move_ar_cycle[i] >= head_access && ring_move_ar_addr[i] == old_at)
        ar = ring_move_ar_cycle[i];
      foreach (ring_move_r_shown[i])
      if (ar >= 0 && shown < 0 && ring_move_r_shown[i] > ar) shown = ring_move_r_shown[i];
      foreach (ring_move_r_taken[i])
      if (ar >= 0 && taken < 0 && ring_move_r_taken[i] > ar) taken = ring_move_r_taken[i];
      if (ar >= 0)
        check(shown == ar + latency, $sformatf(
              "ring_move_fetch: R beat shown in cycle %0d for the AR of cycle %0d, expected in %0d", shown, ar,
              ar + latency));
      overlap = ar >= 0 && ar <= taken_at && taken > taken_at;
      $display("%s", $sformatf({"ring_move_fetch: %s, R %0d after AR, setup t+%0d: DESC_HEAD access t = %0d, ",
                                "PSLVERR %0d%s, AR 0x%08h in %0d, R shown in %0d and taken in %0d, overlap %0d"},
                               what, latency, gap, head_access, refused, retry, old_at, ar, shown, taken, overlap));

      // the point
      run_points(1, ring_move_shots, 100);
      quiesce();
      check_counters();
      check(sb.points_checked == points0 + 1, $sformatf("ring_move_fetch: %0d points delivered after the %s race",
                                                        sb.points_checked - points0, what));

      // descriptors and buffer P in memory
      for (int k = 0; k < 3; k++)
      check(mem.read32(new_at + 4 * k) == q_desc[k], $sformatf(
            "ring_move_fetch: write-back at 0x%08h word %0d %08h, expected %08h of the descriptor of buffer Q",
            new_at, k, mem.read32(new_at + 4 * k), q_desc[k]));
      w3 = mem.read32(new_at + 12);
      check(w3[0] && w3[3:1] == DESC_OK, $sformatf(
            "ring_move_fetch: descriptor at 0x%08h has w3 %08h, not DONE with code OK", new_at, w3));
      if (!size_write)
        for (int k = 0; k < 4; k++)
        check(mem.read32(old_at + 4 * k) == p_desc[k], $sformatf(
              "ring_move_fetch: descriptor at 0x%08h of the old ring word %0d %08h, written as %08h", old_at, k,
              mem.read32(old_at + 4 * k), p_desc[k]));
      foreach (pattern[i])
      if (mem.read32(p_buf + 4 * i) != pattern[i]) begin
        bad++;
        if (first_bad < 0) first_bad = i;
      end
      check(bad == 0, $sformatf("ring_move_fetch: %0d words of buffer P 0x%08h changed, the first at 0x%08h", bad,
                                p_buf, p_buf + 4 * first_bad));

      fw.ring_base = model.regs[REG_DMA_BASE];
      fw.ring_size = model.regs[REG_DMA_SIZE][15:0];
      fw.head = model.regs[REG_DESC_HEAD][15:0];
    endtask

    // Both registers at every R latency and gap. A DMA_SIZE write grows the ring by one so that index h stays
    // valid, and a DMA_BASE write moves the ring between two bases. Reads are served at their AR handshake,
    // because a stale copy of P can only show when its data was taken before the DMA_SIZE write.
    task t_ring_move_fetch();
      bit [31:0] base_a;
      bit [31:0] base_b;
      int overlaps[2] = '{0, 0};
      max_cycles = 1500000;
      reset();
      scene_surfaces(1, 3, 3.0, 15.0);
      bring_up(frame(ring_move_shots, 4), gate_reg(24, 1023), 8);
      quiesce();
      base_a = fw.ring_base;
      base_b = 32'h0004_0000 + 32'(16 * rng.range(255, 0));
      axi.r_data_at_ar = 1;
      fork
        ring_move_watch();
      join_none
      for (int kind = 0; kind < 2; kind++)
      for (int latency = 2; latency <= 4; latency++)
      for (int gap = 1; gap <= 3; gap++) begin
        bit overlap;
        ring_move_case(kind, latency, gap, model.regs[REG_DMA_BASE] == base_a ? base_b : base_a, overlap);
        overlaps[kind] += overlap;
      end
      check(overlaps[0] > 0, "ring_move_fetch: no DMA_BASE write took effect between the AR and R of the old read");
      check(overlaps[1] > 0, "ring_move_fetch: no DMA_SIZE write took effect between the AR and R of the old read");
      check(model.drop_count == 0, $sformatf("ring_move_fetch: %0d points dropped", model.drop_count));
      check(sb.points_checked == 18, $sformatf("ring_move_fetch: %0d points delivered, expected 18",
                                               sb.points_checked));
    endtask
