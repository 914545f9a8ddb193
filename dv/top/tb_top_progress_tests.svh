  // WALK MONITOR
  tb_walk_monitor  walks;
  longint unsigned walk_monitor_cycle;

  function automatic tb_walk_monitor walk_monitor();
    if (walks == null) walks = new(sb);
    return walks;
  endfunction

  // Tracker intake, walk requests, answers leaving the tracker, fill reports
  // and broadcasts. Within one cycle the answers and walks are taken before
  // the misses, because a miss is compared in the cycle after its intake.
`ifndef GATE_NETLIST
  always @(posedge clk) begin
    tb_walk_monitor monitor;
    monitor = walk_monitor();
    walk_monitor_cycle++;
    if (!rst_n) begin
      monitor.abandon();
    end else begin
      for (int b = 0; b < NUM_BANKS; b++)
        if (dut.fill_report_valid[b])
          monitor.fill_report(int'(dut.fill_report[b].entry), dut.fill_report[b].dropped);
      if (dut.walk_ans_valid && dut.walk_ans_ready)
        monitor.answer(int'(dut.walk_ans.entry), walk_monitor_cycle);
      if (dut.walk_req_valid && dut.walk_req_ready)
        monitor.walk(int'(dut.walk_req.entry), dut.walk_req.ctx, dut.walk_req.vpn, walk_monitor_cycle);
      for (int b = 0; b < NUM_BANKS; b++)
        if (dut.bank_miss_valid[b] && dut.bank_miss_ready[b])
          monitor.miss(int'(dut.bank_miss[b].port), dut.bank_miss[b].miss.ctx, dut.bank_miss[b].miss.vpn,
                       walk_monitor_cycle);
      if (dut.inv_valid) monitor.broadcast(dut.inv.fence);
    end
  end
`endif

  // Enforced walk rules and the least number of coalesced misses they must see
  function automatic void enforce_walks();
    tb_walk_monitor monitor;
    monitor = walk_monitor();
    monitor.enforce = 1;
  endfunction

  function automatic void check_walks(string name, int min_joins);
    tb_walk_monitor monitor;
    monitor = walk_monitor();
    $display("%s walks: %s", name, monitor.summary());
    sb.check(monitor.joins >= min_joins,
             $sformatf("%s: %0d misses joined a walk in flight, at least %0d needed to check coalescing",
                       name, monitor.joins, min_joins));
  endfunction
