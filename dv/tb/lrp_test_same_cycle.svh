    // same-cycle outcomes and reset values

    // reads queued so that the first setup cycle is cycle 0 after the reset
    task reads_at_reset(bit [11:0] a, int n, int len, output apb_done_t d[$], output longint first_cycle);
      int ids[$];
      for (int i = 0; i < n; i++) begin
        apb_req_t r;
        r.id = apb.next_id++;
        r.write = 0;
        r.addr = a;
        r.data = 0;
        ids.push_back(r.id);
        apb.q.push_back(r);
      end
      rst_count = len;
      while (vif.rst_n) @(posedge vif.clk);
      while (!vif.rst_n) @(posedge vif.clk);
      first_cycle = vif.cycle;
      foreach (ids[i]) begin
        while (!apb.results.exists(ids[i])) @(posedge vif.clk);
        d.push_back(apb.results[ids[i]]);
        apb.results.delete(ids[i]);
      end
    endtask

    task t_temp_status_reset();
      apb_done_t d[$];
      longint c0;
      bit [31:0] v;
      max_cycles = 20000;
      for (int round = 0; round < 2; round++) begin
        int code = round ? 12'h0a7 : 12'h5a3;
        temp.code = code;
        d.delete();
        reads_at_reset(REG_TEMP_STATUS, 3, round ? 7 : 20, d, c0);
        check(d[0].cycle == c0 + 1, $sformatf("TEMP_STATUS read completed in cycle %0d after the reset, not 1",
                                              d[0].cycle - c0));
        check(!d[0].err && d[0].rdata == 0, $sformatf(
              "TEMP_STATUS in cycle 0 after reset %0d: %08h PSLVERR %0d, expected 0", round, d[0].rdata, d[0].err));
        check(!d[1].err && d[1].rdata == code, $sformatf(
              "TEMP_STATUS in cycle 2 after reset %0d: %08h, expected %08h", round, d[1].rdata, code));
        check(d[2].rdata == code, $sformatf("TEMP_STATUS in cycle 4: %08h, expected %08h", d[2].rdata, code));
        // a later code is followed one cycle behind
        temp.code = code ^ 12'hfff;
        cycles(3);
        expect_reg(REG_TEMP_STATUS, code ^ 12'hfff, '1, "after a change of the code");
        cycles(50);
      end
      apb.read(REG_ID, v);
      check(v == LRP_ID, "ID after the resets");
    endtask
