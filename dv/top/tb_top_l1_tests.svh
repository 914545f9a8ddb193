  // L1 DROPPED INSTALL
  localparam int L1_DROP_PORT = 0;
  localparam int L1_DROP_CORE = 3;
  localparam int L1_DROP_PAGES = L1D_ENTRIES;
  localparam int L1_DROP_FIRST_OFFSET = 2;
  localparam int L1_DROP_OFFSETS = 24;
  localparam bit [63:0] L1_DROP_BASE = 64'h0000_0000_3000_0000;
  localparam bit [43:0] L1_DROP_FRAME = 44'h00_0600_0000;
  localparam bit [43:0] L1_DROP_MOVED = 44'h00_0700_0000;

  bit              l1_drop_watch;
  longint unsigned l1_drop_fills[$];       // cycles a fill reached the port's L1
  longint unsigned l1_drop_broadcasts[$];  // cycles a broadcast reached it
  int              l1_drop_misses;         // misses the port sent

  // The nets are read between edges, so a value seen while cycle is c is
  // the one that the testbench samples as cycle c + 1.
`ifndef GATE_NETLIST
  always @(negedge clk) begin
    if (rst_n && l1_drop_watch) begin
      if (dut.u_resp_net.o_fill_valid[L1_DROP_PORT]) l1_drop_fills.push_back(cycle + 1);
      if (dut.g_l1[L1_DROP_PORT].u_l1_tlb.i_inv_valid) l1_drop_broadcasts.push_back(cycle + 1);
      if (dut.u_sched.i_miss_valid[L1_DROP_PORT]) l1_drop_misses++;
    end
  end
`endif

  function automatic string l1_drop_cycles(longint unsigned cycles[$]);
    string text;
    text = "";
    foreach (cycles[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%0d", cycles[i])};
    return (text == "") ? "none" : text;
  endfunction

  function automatic bit [63:0] l1_drop_page(int round, int page);
    return L1_DROP_BASE + (64'(round * (L1_DROP_PAGES + 1) + page) << 12);
  endfunction

  // A fill that meets the broadcast of a fence of its page at a full L1, with
  // the fence swept over the cycles after the walk's leaf read
  task automatic test_l1_dropped_install();
    ctx_t ctx;
    bit [55:0] target_leaf[L1_DROP_OFFSETS];
    scope_t target_scope[L1_DROP_OFFSETS];
    int aligned;
    int exposed;
    ctx = world.new_ctx(0, MODE_SV39, 16'h0151, null);
    for (int round = 0; round < L1_DROP_OFFSETS; round++) begin
      for (int page = 0; page <= L1_DROP_PAGES; page++) begin
        bit [55:0] leaf;
        leaf = world.map_leaf(ctx, null, l1_drop_page(round, page), 0,
                              make_pte(L1_DROP_FRAME + 44'(round * (L1_DROP_PAGES + 1) + page), PTE_LEAF_ALL));
        if (leaf == 0) $fatal(1, "l1_dropped_install: page %h not mapped", l1_drop_page(round, page));
        if (page == L1_DROP_PAGES) begin
          target_leaf[round] = leaf;
          target_scope[round] = world.leaves[world.leaves.size() - 1].scope;
        end
      end
    end
    axi.latency = 20;
    axi.jitter = 0;
    reset_block(5);
    aligned = 0;
    exposed = 0;
    for (int round = 0; round < L1_DROP_OFFSETS; round++) begin
      int offset;
      int waited;
      int misses;
      bit together;
      bit [63:0] target;
      bit [52:0] leaf_word;
      longint unsigned leaf_read;
      longint unsigned meet;
      offset = L1_DROP_FIRST_OFFSET + round;
      target = l1_drop_page(round, L1_DROP_PAGES);
      leaf_word = target_leaf[round][55:3];

      // A full array of pages that this port has not seen
      for (int page = 0; page < L1_DROP_PAGES; page++)
        send(L1_DROP_PORT, make_req(ctx, l1_drop_page(round, page) + 64'h10, ACCESS_LOAD));
      drain(20000);

      // One lookup waits on the new page, so no held answer sends the miss again
      axi.delivered.delete();
      l1_drop_fills.delete();
      l1_drop_broadcasts.delete();
      l1_drop_misses = 0;
      l1_drop_watch = 1;
      send(L1_DROP_PORT, make_req(ctx, target + 64'h20, ACCESS_LOAD));
      waited = 0;
      while (!axi.delivered.exists(leaf_word) && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (!axi.delivered.exists(leaf_word)) begin
        sb.fail($sformatf("l1_dropped_install round %0d: the walk never read the leaf at %h", round,
                          target_leaf[round]));
        l1_drop_watch = 0;
        drain(5000);
        continue;
      end
      leaf_read = axi.delivered[leaf_word];
      mem.write(target_leaf[round], make_pte(L1_DROP_MOVED + 44'(round), PTE_LEAF_ALL), target_scope[round]);

      // The fence is first valid offset cycles after the leaf read
      wait_until_cycle(leaf_read + longint'(offset) - 2);
      void'(fencers[L1_DROP_CORE].items.try_put(make_fence(FENCE_SFENCE_VMA, 1, target, 1, ctx.asid, 0, 0)));
      wait_fences(1000);
      drain(5000);
      l1_drop_watch = 0;
      misses = l1_drop_misses;

      together = 0;
      meet = 0;
      foreach (l1_drop_fills[i])
        if (l1_drop_fills[i] inside {l1_drop_broadcasts}) begin
          together = 1;
          meet = l1_drop_fills[i];
        end
      if (together) begin
        aligned++;
        if (misses == 1) exposed++;
      end
      if (together)
        $display("l1_dropped_install: fence %0d cycles after the leaf read, fill and broadcast at the L1 in cycle %0d, %0d misses",
                 int'(fencers[L1_DROP_CORE].issue_cycle) - int'(leaf_read), meet, misses);
      else
        $display("l1_dropped_install: fence %0d cycles after the leaf read, fills in cycles %s, broadcasts in %s, %0d misses",
                 int'(fencers[L1_DROP_CORE].issue_cycle) - int'(leaf_read), l1_drop_cycles(l1_drop_fills),
                 l1_drop_cycles(l1_drop_broadcasts), misses);

      // The new page first, then every page of the array, the victim's among them
      send(L1_DROP_PORT, make_req(ctx, target + 64'h28, ACCESS_LOAD));
      for (int page = 0; page < L1_DROP_PAGES; page++)
        send(L1_DROP_PORT, make_req(ctx, l1_drop_page(round, page) + 64'h30, ACCESS_LOAD));
      drain(20000);
    end
    sb.check(aligned != 0,
             $sformatf("l1_dropped_install: no fill met its fence's broadcast at the L1 over offsets %0d to %0d",
                       L1_DROP_FIRST_OFFSET, L1_DROP_FIRST_OFFSET + L1_DROP_OFFSETS - 1));
    // A miss sent again installs the new mapping over a stale entry before the page is looked up
    sb.check(exposed != 0, "l1_dropped_install: every aligned round sent the miss again, so no stale entry could be hit");
    $display("l1_dropped_install: %0d of %0d rounds met the broadcast, %0d of them with no miss sent again",
             aligned, L1_DROP_OFFSETS, exposed);
  endtask
