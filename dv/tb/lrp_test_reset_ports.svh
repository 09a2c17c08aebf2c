    // reset on every port

    typedef enum int {
      TRAFFIC_NONE,
      TRAFFIC_TABLE_AR,
      TRAFFIC_TABLE_R,
      TRAFFIC_RECORDS
    } reset_traffic_t;

    typedef enum int {
      PORT_EVENT,
      PORT_MARKER,
      PORT_APB,
      PORT_AW,
      PORT_W,
      PORT_B,
      PORT_AR,
      PORT_R
    } reset_port_t;

    string port_names[8] = '{"event", "marker", "apb", "aw", "w", "b", "ar", "r"};

    // seen around one reset, with cycle a in bit 0 of window_seen and a + 1 in bit 1
    bit [1:0] window_seen[8];
    int unsigned watch_id = 0;
    longint pin_low_first;
    int unsigned pin_low_cycles;
    bit [EV_LANES-1:0] valid_at_zero;
    bit marker_at_zero;
    bit axi_ready_at_zero;
    longint first_event_after;
    int unsigned axi_valid_after;
    bit bready_at_zero;

    function bit [7:0] handshakes();
      bit [7:0] h;
      h[PORT_EVENT] = |(vif.tdc_valid & vif.tdc_ready);
      h[PORT_MARKER] = vif.mrk_valid && vif.mrk_ready;
      h[PORT_APB] = vif.psel && vif.penable && vif.pready;
      h[PORT_AW] = vif.awvalid && vif.awready;
      h[PORT_W] = vif.wvalid && vif.wready;
      h[PORT_B] = vif.bvalid && vif.bready;
      h[PORT_AR] = vif.arvalid && vif.arready;
      h[PORT_R] = vif.rvalid && vif.rready;
      return h;
    endfunction

    // the pin is planned low from cycle a, and cycle 0 is c0
    task reset_watch(longint a, longint c0);
      watch_id++;
      foreach (window_seen[i]) window_seen[i] = 0;
      pin_low_first = -1;
      pin_low_cycles = 0;
      valid_at_zero = 0;
      marker_at_zero = 0;
      axi_ready_at_zero = 0;
      first_event_after = -1;
      axi_valid_after = 0;
      bready_at_zero = 0;
      fork
        for (int unsigned id = watch_id; id == watch_id;) begin
          bit [7:0] h;
          longint c;
          @(posedge vif.clk);
          c = vif.cycle;
          h = handshakes();
          if (!vif.rst_pin_n) begin
            if (pin_low_first < 0) pin_low_first = c;
            pin_low_cycles++;
          end
          if (c == a || c == a + 1) foreach (window_seen[i]) window_seen[i][c-a] = h[i];
          if (c == c0) begin
            valid_at_zero = vif.tdc_valid;
            marker_at_zero = vif.mrk_valid;
            axi_ready_at_zero = vif.awready && vif.wready && vif.arready;
            bready_at_zero = vif.bready;
          end
          if (c >= c0) begin
            if (first_event_after < 0 && (h[PORT_EVENT] || h[PORT_MARKER])) first_event_after = c;
            if (vif.awvalid || vif.wvalid || vif.arvalid) axi_valid_after++;
          end
        end
      join_none
    endtask

    function string window_text();
      string s = "";
      foreach (window_seen[i]) s = {s, $sformatf(" %s %b", port_names[i], window_seen[i])};
      return s;
    endfunction

    // ring, table and configuration after a reset
    task reset_bring_up();
      fw.setup_ring(16);
      load_table(fw.make_table(plant, 0, 8));
      write(REG_FRAME_CFG, frame(8, 4));
      write(REG_FRAME_GATE, gate_reg(24, 1023));
      write(REG_REF_WIN, gate_reg(0, 400));
    endtask

    // Stops the AXI slave during a table load, either after the last beat of
    // the second image burst, so that the next AR waits, or after the AR of
    // the third, so that its data waits.
    task hold_table_load(bit data, output bit waiting);
      int bursts = 0;
      int len = 0;
      fw.post_table(fw.random_table());
      while (bursts < 2 && vif.cycle < max_cycles) begin
        @(posedge vif.clk);
        if (vif.arvalid && vif.arready) len = vif.arlen + 1;
        if (vif.rvalid && vif.rready && vif.rlast && len == 16) bursts++;
      end
      if (data) begin
        while (!(vif.arvalid && vif.arready) && vif.cycle < max_cycles) @(posedge vif.clk);
        axi.hold_until = 64'h7fff_ffff_ffff_ffff;
        repeat (4) @(posedge vif.clk);
        waiting = axi.arq.size() == 1 && axi.r_beat == 0 && !axi.p_r && vif.rready;
        return;
      end
      axi.hold_until = 64'h7fff_ffff_ffff_ffff;
      waiting = 0;
      repeat (64) begin
        @(posedge vif.clk);
        if (vif.arvalid) begin
          waiting = 1;
          break;
        end
      end
    endtask

    // Stops the AXI slave while records are written, right after the last
    // beat of a record burst, so that its B response and the data of the
    // next burst wait.
    task hold_records(output bit aw_waiting, output bit ready);
      int records = 0;
      scene_surfaces(1, 2, 3.0, 10.0);
      post_points(2);
      run_points(1, 8);
      ready = 0;
      for (int attempt = 0; attempt < 20 && !ready && vif.cycle < max_cycles; attempt++) begin
        while (records < 6 + attempt && vif.cycle < max_cycles) begin
          @(posedge vif.clk);
          if (vif.wvalid && vif.wready && vif.wlast) records++;
        end
        // The filter hands records over one by one as their next channels arrive, so the bus is held
        // for a while first to let records wait in the DMA, and the hold below then falls between two
        // of them.
        axi.hold_until = vif.cycle + 300;
        while (vif.cycle < axi.hold_until && vif.cycle < max_cycles) @(posedge vif.clk);
        while (records < 7 + attempt && vif.cycle < max_cycles) begin
          @(posedge vif.clk);
          if (vif.wvalid && vif.wready && vif.wlast) records++;
        end
        axi.hold_until = 64'h7fff_ffff_ffff_ffff;
        repeat (4) @(posedge vif.clk);
        ready = axi.bq.size() > 0 && !axi.p_b && vif.wvalid;
        if (!ready) axi.hold_until = 0;
      end
      aw_waiting = vif.awvalid;
    endtask

    // One reset of len cycles with the pin low from cycle a. Traffic of the
    // round runs into cycles a and a + 1, an APB access completes in one of
    // them, and a register read and events or a marker wait for cycle 0.
    task reset_round(int len, reset_traffic_t traffic, bit apb_write, bit marker_waits);
      longint a;
      longint c0;
      int window_id;
      int zero_id;
      apb_done_t d;
      bit [31:0] gate_before;
      bit [31:0] none[$];
      bit [31:0] words[$];
      bit aw_waiting = 0;
      bit table_waiting = 0;
      bit records_ready = 0;
      string what = $sformatf("reset of %0d cycles (%s)", len, traffic.name());
      int events = marker_waits ? 2 * EV_LANES : 3 * EV_LANES;

      stream.shot_period = 0;
      stream.idle_pct = 0;
      stream.sparse_lanes = 0;
      stream.share_pct = 100;
      axi.b_lat_max = 1;
      axi.r_lat_min = 0;
      axi.r_lat_max = 0;

      // traffic held just before the reset
      case (traffic)
        TRAFFIC_TABLE_AR: begin
          hold_table_load(0, table_waiting);
          check(table_waiting, {what, ": no AR waiting after the second burst of the table load"});
        end
        TRAFFIC_TABLE_R: begin
          hold_table_load(1, table_waiting);
          check(table_waiting, {what, ": no R data waiting after the third AR of the table load"});
        end
        TRAFFIC_RECORDS: begin
          hold_records(aw_waiting, records_ready);
          check(records_ready, {what, ": never found W data and a B response waiting during the records"});
        end
        default: ;
      endcase

      // plan: a marker in cycle a, events of the next shot in a and a + 1, and the rest after the reset
      a = vif.cycle + 3;
      c0 = a + len + RESET_LATENCY;
      axi.hold_until = a;
      new_shot(none, 0, 1);
      stream.shots[$].marker_at = a;
      for (int i = 0; i < events; i++) words.push_back(ev_word(0, tag, 7'(i), 15'(4000 + 32 * i)));
      new_shot(words, 0, 1);
      gate_before = model.regs[REG_FRAME_GATE];
      if (apb_write) window_id = apb_at(1, REG_FRAME_GATE, gate_reg(100, 900), a);
      else window_id = apb_at(0, REG_FRAME_GATE, 0, a - 1);
      zero_id = apb_at(0, REG_FRAME_GATE, 0, c0);
      reset_watch(a, c0);

      // the pin falls in cycle a
      while (vif.cycle < a - 1) @(posedge vif.clk);
      reset_begin(len);
      reset_end();

      check(pin_low_first == a && pin_low_cycles == len, $sformatf(
            "%s: pin low for %0d cycles from cycle a + %0d", what, pin_low_cycles, pin_low_first - a));
      check(out_of_reset_cycle == c0, $sformatf("%s: out of reset in cycle a + %0d, expected a + %0d", what,
                                               out_of_reset_cycle - a, c0 - a));

      // cycles a and a + 1
      apb_wait(window_id, d);
      check(d.cycle == (apb_write ? a + 1 : a) && !d.err, $sformatf(
            "%s: APB %s completed in cycle a + %0d (PSLVERR %0d), planned a + %0d", what, apb_write ? "write" :
            "read", d.cycle - a, d.err, apb_write));
      if (!apb_write)
        check(d.rdata == gate_before, $sformatf("%s: FRAME_GATE %08h in cycle a, expected %08h", what, d.rdata,
                                                gate_before));
      check(window_seen[PORT_EVENT] == 2'b11 && window_seen[PORT_MARKER][0], {
            what, ": events in cycles a and a + 1 and the marker in a not all taken:", window_text()});
      case (traffic)
        TRAFFIC_TABLE_AR:
          check(window_seen[PORT_AR][0] && window_seen[PORT_R][1], {
                what, ": the waiting AR in cycle a and its first R beat in a + 1 not both taken:", window_text()});
        TRAFFIC_TABLE_R:
          check(window_seen[PORT_R][0], {what, ": the waiting R beat not taken in cycle a:", window_text()});
        TRAFFIC_RECORDS:
          check(window_seen[PORT_W][0] && window_seen[PORT_B][0] && (!aw_waiting || window_seen[PORT_AW][0]), {
                what, $sformatf(": waiting W, B and AW (%0d) not all taken in cycle a:", aw_waiting),
                window_text()});
        default:
          check(window_seen[PORT_AW] == 0 && window_seen[PORT_W] == 0 && window_seen[PORT_B] == 0 &&
                window_seen[PORT_AR] == 0 && window_seen[PORT_R] == 0, {what, ": AXI transfer without traffic:",
                window_text()});
      endcase

      // cycle 0: the access sees the reset value, so the write of cycle a + 1 is lost
      apb_wait(zero_id, d);
      check(d.cycle == c0 + 1 && !d.err && d.rdata == model.regs[REG_FRAME_GATE], $sformatf(
            "%s: FRAME_GATE set up in cycle 0: access in cycle %0d, %08h PSLVERR %0d, expected cycle 1, %08h", what,
            d.cycle - c0, d.rdata, d.err, model.regs[REG_FRAME_GATE]));
      check(marker_waits ? marker_at_zero && valid_at_zero == 0 : valid_at_zero != 0 && !marker_at_zero, $sformatf(
            "%s: %s presented in cycle 0, events %b and marker %0d seen", what, marker_waits ? "marker" : "events",
            valid_at_zero, marker_at_zero));
      check(axi_ready_at_zero, {what, ": AXI readies not all high in cycle 0"});

      // events and markers are taken after the initial clear, and the DMA stays quiet without descriptors
      wait_init();
      wait_stream_idle();
      cycles(20);
      watch_id++;
      axi.r_lat_min = 1;
      axi.r_lat_max = 8;
      check(first_event_after > c0 + CLEAR_CYCLES, $sformatf(
            "%s: first event or marker after the reset taken in cycle %0d", what, first_event_after - c0));
      check(axi_valid_after == 0, $sformatf("%s: %0d cycles with an AXI valid after the reset without descriptors",
                                           what, axi_valid_after));
      check_counters();
      $display("reset_ports: %s, window%s, bready in cycle 0: %0d", what, window_text(), bready_at_zero);
    endtask

    // reset from power-up of len cycles, with a read and events waiting for cycle 0
    task reset_power_up(int len);
      int zero_id;
      apb_done_t d;
      bit [31:0] words[$];
      longint c0 = len + RESET_LATENCY;
      string what = $sformatf("power-up reset of %0d cycles", len);
      stream.shot_period = 0;
      stream.idle_pct = 0;
      stream.sparse_lanes = 0;
      for (int i = 0; i < 2 * EV_LANES; i++) words.push_back(ev_word(0, tag, 7'(i), 15'(4000 + 32 * i)));
      new_shot(words, 0, 1);
      zero_id = apb_at(0, REG_ID, 0, 0);
      reset_watch(0, c0);
      reset(len);
      check(pin_low_first == 0 && pin_low_cycles == len, $sformatf("%s: pin low for %0d cycles from cycle %0d", what,
                                                                   pin_low_cycles, pin_low_first));
      check(out_of_reset_cycle == c0, $sformatf("%s: out of reset in cycle %0d, expected %0d", what,
                                                out_of_reset_cycle, c0));
      apb_wait(zero_id, d);
      check(d.cycle == c0 + 1 && !d.err && d.rdata == SPEC_ID, $sformatf(
            "%s: ID set up in cycle 0: access in cycle %0d, %08h PSLVERR %0d", what, d.cycle - c0, d.rdata, d.err));
      check(valid_at_zero != 0, {what, ": no event presented in cycle 0"});
      check(axi_ready_at_zero, {what, ": AXI readies not all high in cycle 0"});
      wait_init();
      wait_stream_idle();
      cycles(20);
      watch_id++;
      check(first_event_after > c0 + CLEAR_CYCLES, $sformatf("%s: first event or marker taken in cycle %0d", what,
                                                            first_event_after - c0));
      check(axi_valid_after == 0, {what, ": AXI valid without descriptors"});
      check_counters();
    endtask

    task t_reset_ports();
      max_cycles = 600000;
      // two cycles, because a single cycle from power-up trips the design's own assertions (reset_pulse_power_up)
      reset_power_up(2);

      // resets of 1, 2, 3 and more cycles, with traffic in the latency
      reset_bring_up();
      reset_round(1, TRAFFIC_TABLE_AR, 1, 0);
      reset_bring_up();
      reset_round(2, TRAFFIC_RECORDS, 0, 1);
      reset_round(3, TRAFFIC_NONE, 1, 1);
      reset_bring_up();
      reset_round(3, TRAFFIC_TABLE_R, 0, 0);
      reset_bring_up();
      reset_round(5, TRAFFIC_RECORDS, 1, 0);
      reset_round(20, TRAFFIC_NONE, 0, 1);

      // and the block works again
      scene_surfaces(1, 3, 3.0, 15.0);
      reset_bring_up();
      post_points(3);
      run_points(2, 8);
      quiesce();
      check_counters();
      check(sb.points_checked == 2, $sformatf("%0d points delivered after the resets, expected 2", sb.points_checked));
    endtask

    // a pulse of one cycle from power-up, and then a point
    task t_reset_pulse_power_up();
      max_cycles = 100000;
      reset_power_up(1);
      scene_surfaces(1, 3, 3.0, 15.0);
      reset_bring_up();
      post_points(2);
      run_points(1, 8);
      quiesce();
      check_counters();
      check(sb.points_checked == 1, $sformatf("%0d points delivered, expected 1", sb.points_checked));
    endtask

    // o_bready in cycle 0 after resets of several lengths
    task t_reset_bready();
      int lengths[] = '{2, 1, 2, 3, 20};
      max_cycles = 20000;
      foreach (lengths[i]) begin
        longint a;
        if (i > 0) cycles(10);
        a = (i == 0) ? 0 : vif.cycle + 1;
        reset_watch(a, a + lengths[i] + RESET_LATENCY);
        reset_begin(lengths[i]);
        reset_end();
        watch_id++;
        check(out_of_reset_cycle == a + lengths[i] + RESET_LATENCY, $sformatf(
              "reset of %0d cycles: out of reset in cycle a + %0d", lengths[i], out_of_reset_cycle - a));
        check(bready_at_zero, $sformatf("o_bready low in cycle 0 after a reset of %0d cycles%s", lengths[i],
                                        (i == 0) ? " from power-up" : ""));
      end
    endtask
