  // EPOCH LIMIT TESTS

  // Lookup lifetimes, for the stimulus checks
  typedef struct {
    int              port;
    longint unsigned accept;
    longint unsigned answer;
    bit [15:0]       asid;
  } epoch_life_t;

  longint unsigned epoch_accept[NUM_PORTS][TAGS];
  bit [15:0]       epoch_asid[NUM_PORTS][TAGS];
  epoch_life_t     epoch_lives[$];
  bit              epoch_record;

  always @(posedge clk) begin
    if (rst_n && epoch_record) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (lookup_valid[p] && lookup_ready[p]) begin
          epoch_accept[p][lookup[p].tag] = cycle;
          epoch_asid[p][lookup[p].tag] = lookup[p].ctx.asid;
        end
        if (answer_valid[p]) begin
          epoch_life_t life;
          life.port = p;
          life.accept = epoch_accept[p][answer[p].tag];
          life.answer = cycle;
          life.asid = epoch_asid[p][answer[p].tag];
          epoch_lives.push_back(life);
        end
      end
    end
  end

  // Local fences raised and done inside a window, so broadcast inside it
  function automatic int fences_inside(longint unsigned first, longint unsigned last);
    int count;
    count = 0;
    foreach (fencers[c])
      foreach (fencers[c].done_cycles[f])
        if (fencers[c].done_cycles[f] - fencers[c].latencies[f] >= first &&
            fencers[c].done_cycles[f] <= last)
          count++;
    return count;
  endfunction

  function automatic int most_fences_in_a_lifetime();
    int most;
    most = 0;
    foreach (epoch_lives[i]) begin
      int count;
      count = fences_inside(epoch_lives[i].accept, epoch_lives[i].answer);
      if (count > most) most = count;
    end
    return most;
  endfunction

  function automatic longint unsigned longest_lifetime(bit [15:0] asid);
    longint unsigned longest;
    longest = 0;
    foreach (epoch_lives[i])
      if (epoch_lives[i].asid == asid && epoch_lives[i].answer - epoch_lives[i].accept > longest)
        longest = epoch_lives[i].answer - epoch_lives[i].accept;
    return longest;
  endfunction

  function automatic int fences_completed();
    int count;
    count = 0;
    foreach (fencers[c]) count += fencers[c].completed;
    return count;
  endfunction

  // 4 KiB leaves of one V=0 context, 64 to each 2 MiB region
  function automatic void map_pages(ctx_t ctx, bit [63:0] base, int pages, bit [43:0] frame,
                                    ref leaf_rec_t leaves[$], ref bit [63:0] vaddrs[$]);
    for (int i = 0; i < pages; i++) begin
      bit [63:0] vaddr;
      vaddr = base + (64'(i / 64) << 21) + (64'(i % 64) << 12);
      if (world.map_leaf(ctx, null, vaddr, 0, make_pte(frame + 44'(i), PTE_LEAF_ALL)) != 0) begin
        leaves.push_back(world.leaves[world.leaves.size() - 1]);
        vaddrs.push_back(vaddr);
      end
    end
  endfunction

  // A new frame for a leaf, recorded as a write that its fences cover
  bit [43:0] moved_frame = 44'h00_0700_0000;

  function automatic void move_leaf(leaf_rec_t leaf);
    moved_frame++;
    mem.write(leaf.addr, make_pte(moved_frame, PTE_LEAF_ALL), leaf.scope);
  endfunction

  function automatic bit port_free(int port);
    return agents[port].idle() && agents[port].busy == 0;
  endfunction

  // AGE STORM
  // Cores 0 to 5 change a leaf of the walked context and fence its address,
  // over and over. Cores 6 and 7 in turn change a leaf of another context
  // and fence its ASID, so that sweeps alternate with dense address fences.
  localparam int AGE_BURSTS = 10;
  localparam int AGE_COLD_PER_PORT = 3;
  localparam int AGE_WIDE_REST = 600;

  ctx_t        age_walked;
  ctx_t        age_swept;
  leaf_rec_t   age_walked_leaves[$];
  bit [63:0]   age_walked_pages[$];
  leaf_rec_t   age_swept_leaves[$];
  bit [63:0]   age_swept_pages[$];
  int          age_used;
  bit          age_fencing;
  longint unsigned age_next_wide;
  bit          age_wide_pending;
  int          age_wide_core;
  int          age_address_fences;
  int          age_wide_fences;

  function automatic void age_feed_fences();
    if (!age_fencing) return;

    // One ASID-wide fence at a time, from cores 6 and 7 in turn, with a rest
    // after each so that walks of the swept context can finish between them
    if (age_wide_pending && fencers[age_wide_core].idle()) begin
      age_wide_pending = 0;
      age_wide_core = age_wide_core == 6 ? 7 : 6;
      age_next_wide = cycle + longint'(AGE_WIDE_REST) + longint'($urandom_range(AGE_WIDE_REST));
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      if (!fencers[c].idle()) continue;
      if (c >= 6) begin
        int pick;
        if (c != age_wide_core || cycle < age_next_wide) continue;
        pick = $urandom_range(age_swept_leaves.size() - 1);
        move_leaf(age_swept_leaves[pick]);
        void'(fencers[c].items.try_put(make_fence(FENCE_SFENCE_VMA, 0, 0, 1, age_swept.asid, 0, 0)));
        age_wide_pending = 1;
        age_next_wide = NEVER;
        age_wide_fences++;
      end else if (age_used > 0) begin
        int pick;
        pick = $urandom_range(age_used - 1);
        move_leaf(age_walked_leaves[pick]);
        void'(fencers[c].items.try_put(make_fence(FENCE_SFENCE_VMA, 1,
                                                  age_walked_pages[pick] + 64'($urandom_range(4095)),
                                                  1, age_walked.asid, 0, 0)));
        age_address_fences++;
      end
    end
  endfunction

  task automatic age_wait_idle(int limit);
    int waited;
    waited = 0;
    while (!all_idle() && waited < limit) begin
      age_feed_fences();
      @(negedge clk);
      waited++;
    end
    if (!all_idle()) begin
      sb.report_missing(cycle);
      sb.fail($sformatf("age storm: lookups not answered within %0d cycles", limit));
    end
  endtask

  task automatic test_epoch_age_storm();
    int most;
    age_walked = world.new_ctx(0, MODE_SV39, 16'h00E1, null);
    age_swept = world.new_ctx(0, MODE_SV39, 16'h00E2, null);
    map_pages(age_walked, 64'h0000_0000_4000_0000, AGE_BURSTS * NUM_PORTS * AGE_COLD_PER_PORT,
              44'h00_0600_0000, age_walked_leaves, age_walked_pages);
    map_pages(age_swept, 64'h0000_0000_4800_0000, 128, 44'h00_0680_0000, age_swept_leaves,
              age_swept_pages);
    axi.latency = 120;
    axi.jitter = 0;
    reset_block(5);

    // The swept context in the banks, so that its sweeps find entries
    foreach (age_swept_pages[i])
      send(2 * (i % NUM_CORES), make_req(age_swept, age_swept_pages[i], ACCESS_LOAD));
    drain(20000);

    epoch_record = 1;
    age_fencing = 1;
    age_used = 0;
    age_wide_core = 6;
    age_wide_pending = 0;
    age_next_wide = cycle;
    for (int burst = 0; burst < AGE_BURSTS; burst++) begin
      // Every port misses on fresh pages together, so that answers queue
      @(negedge clk);
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < AGE_COLD_PER_PORT; k++) begin
          int page;
          page = age_used + p * AGE_COLD_PER_PORT + k;
          send(p, make_req(age_walked, age_walked_pages[page] + 64'($urandom_range(4095)),
                           p % 2 ? ACCESS_FETCH : ACCESS_LOAD));
        end
        // A page changed earlier, and a page of the swept context
        if (age_used > 0)
          send(p, make_req(age_walked, age_walked_pages[$urandom_range(age_used - 1)],
                           p % 2 ? ACCESS_FETCH : ACCESS_LOAD));
        send(p, make_req(age_swept, age_swept_pages[$urandom_range(age_swept_pages.size() - 1)],
                         p % 2 ? ACCESS_FETCH : ACCESS_LOAD));
      end
      age_used += NUM_PORTS * AGE_COLD_PER_PORT;
      age_wait_idle(20000);
    end

    // Every changed page from every port once the fences are done
    age_fencing = 0;
    wait_fences(5000);
    for (int i = 0; i < age_used; i += 4) begin
      send(2 * ((i / 4) % NUM_CORES), make_req(age_walked, age_walked_pages[i], ACCESS_LOAD));
      send(2 * ((i / 4) % NUM_CORES) + 1, make_req(age_walked, age_walked_pages[i + 1], ACCESS_FETCH));
    end
    foreach (age_swept_pages[i])
      send(2 * (i % NUM_CORES) + 1, make_req(age_swept, age_swept_pages[i], ACCESS_FETCH));
    drain(20000);
    epoch_record = 0;

    most = most_fences_in_a_lifetime();
    $display("epoch_age_storm: %0d address fences, %0d ASID-wide fences, %0d lookups, at most %0d fences inside one lookup, longest lookup %0d cycles (%0d in the swept context), %0d reads",
             age_address_fences, age_wide_fences, epoch_lives.size(), most, longest_lifetime(age_walked.asid),
             longest_lifetime(age_swept.asid), axi.ar_count);
    sb.check(most >= 16, $sformatf("no lookup outlived 16 fences (at most %0d)", most));
    sb.check(age_wide_fences >= 4, $sformatf("only %0d ASID-wide fences", age_wide_fences));
  endtask

  // L1 STORM
  // Core 0 looks up one page at a time on each of its ports, alternating L2
  // hits and cold walks, while cores 1 to 7 fence single addresses that no
  // lookup uses. Such fences send no lookup again, replay no walk and drop no
  // fill, so each only takes one cleanup slot in one bank.
  //
  // L2 hit: 10 cycles uncontended. While it waits for its bank, the other
  // port's request takes at most one slot, that port's fill two and a cleanup
  // read at most every other slot, so the wait W satisfies W <= 4 + W / 2
  // and adds at most 7 cycles.
  //
  // Walk: the L2 miss after at most 17 cycles, at most 3 PTE reads of the
  // memory latency plus 24 cycles each (pipeline passes and eight beats of
  // a line), and at most 33 cycles from the walk's end to the answer.
  localparam int STORM_MEMORY = 100;
  localparam int STORM_L2_BOUND = 17;
  localparam int STORM_WALK_READS = 3;
  localparam int STORM_WALK_BOUND = 50 + STORM_WALK_READS * (STORM_MEMORY + 24);
  localparam int STORM_HITS = 20;   // per port
  localparam int STORM_WALKS = 15;  // per port
  localparam bit [63:0] STORM_HIT_VA = 64'h0000_0000_2000_0000;
  localparam bit [63:0] STORM_FENCE_VA = 64'h0000_0000_6000_0000;

  bit storm_fencing;
  bit storm_dense;  // fences that clean up in one cycle, so broadcasts come two or three cycles apart

  function automatic void storm_feed_fences();
    if (!storm_fencing) return;
    for (int c = 1; c < NUM_CORES; c++) begin
      bit [63:0] vaddr;
      if (!fencers[c].idle()) continue;
      if (storm_dense) begin
        void'(fencers[c].items.try_put(make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 0, 0)));
        continue;
      end
      vaddr = STORM_FENCE_VA + (64'($urandom_range(16383)) << 12) + 64'($urandom_range(4095));
      case ($urandom_range(2))
        0: void'(fencers[c].items.try_put(make_fence(FENCE_SFENCE_VMA, 1, vaddr, 0, 0, 0, 0)));
        1: void'(fencers[c].items.try_put(make_fence(FENCE_SFENCE_VMA, 1, vaddr, 1, 16'h00F9, 0, 0)));
        default: void'(fencers[c].items.try_put(make_fence(FENCE_HFENCE_VVMA, 1, vaddr, 1, 16'h00F9, 1,
                                                           14'h0F9)));
      endcase
    end
  endfunction

  task automatic epoch_l1_storm(bit cross_cluster, bit dense, bit [ASID_W-1:0] asid);
    ctx_t ctx;
    int walks;
    bit [63:0] hit_pages[$];
    bit [63:0] walk_pages[$];
    int next_hit[2];
    int next_walk[2];
    bit sent_walk[2];
    bit busy[2];
    int worst[2];
    longint unsigned sent[2];
    int late;
    int reads_before;
    int fences_before;
    longint unsigned start;
    ctx = world.new_ctx(0, MODE_SV39, asid, null);
    // Dense broadcasts leave walk answers to the answer age limit, so that
    // run has L2 hits only
    walks = dense ? 0 : STORM_WALKS;
    storm_dense = dense;
    for (int i = 0; i < 2 * STORM_HITS; i++) begin
      hit_pages.push_back(STORM_HIT_VA + (64'(i) << 12));
      void'(world.map_leaf(ctx, null, hit_pages[i], 0, make_pte(44'h00_0620_0000 + 44'(i), PTE_LEAF_ALL)));
    end
    // Each cold page under its own root line, so its walk reads three PTEs
    for (int i = 0; i < 2 * STORM_WALKS; i++) begin
      walk_pages.push_back((64'(8 * i + 1) << 30) | (64'($urandom_range(511)) << 21) |
                           (64'($urandom_range(511)) << 12));
      void'(world.map_leaf(ctx, null, walk_pages[i], 0, make_pte(44'h00_0640_0000 + 44'(i), PTE_LEAF_ALL)));
    end
    xc_enable = cross_cluster;
    far.ack_delay = 16;
    axi.latency = STORM_MEMORY;
    axi.jitter = 0;
    reset_block(5);
    wait_fences(1000);

    // Hit pages into the banks from core 1, so core 0's L1s miss on them
    foreach (hit_pages[i]) send(2, make_req(ctx, hit_pages[i], ACCESS_LOAD));
    drain(20000);

    storm_fencing = 1;
    wait_cycles(100);
    reads_before = axi.ar_count;
    fences_before = fences_completed();
    start = cycle;
    next_hit = '{0, 0};
    next_walk = '{0, 0};
    sent_walk = '{0, 0};
    busy = '{0, 0};
    worst = '{0, 0};
    late = 0;
    while (next_hit[0] < STORM_HITS || next_hit[1] < STORM_HITS || next_walk[0] < walks ||
           next_walk[1] < walks || busy[0] || busy[1]) begin
      for (int port = 0; port < 2; port++) begin
        if (busy[port] && port_free(port)) begin
          int latency;
          int bound;
          latency = int'(last_latency[port]);
          bound = sent_walk[port] ? STORM_WALK_BOUND : STORM_L2_BOUND;
          busy[port] = 0;
          if (!sent_walk[port] && latency > worst[0]) worst[0] = latency;
          if (sent_walk[port] && latency > worst[1]) worst[1] = latency;
          if (latency > bound) begin
            late++;
            sb.fail($sformatf("port %0d: %s answered after %0d cycles, bound %0d", port,
                              sent_walk[port] ? "walk" : "L2 hit", latency, bound));
          end
        end
        if (!busy[port] && port_free(port)) begin
          access_e access;
          access = port ? ACCESS_FETCH : ACCESS_LOAD;
          if (next_walk[port] < walks &&
              (next_hit[port] >= STORM_HITS || next_hit[port] > next_walk[port])) begin
            send(port, make_req(ctx, walk_pages[2 * next_walk[port] + port] + 64'h40, access));
            sent[port] = cycle;
            next_walk[port]++;
            sent_walk[port] = 1;
            busy[port] = 1;
          end else if (next_hit[port] < STORM_HITS) begin
            send(port, make_req(ctx, hit_pages[2 * next_hit[port] + port] + 64'h80, access));
            sent[port] = cycle;
            next_hit[port]++;
            sent_walk[port] = 0;
            busy[port] = 1;
          end
        end
      end

      // A lookup stuck far past its bound ends the fences, to show whether it finishes without them
      for (int port = 0; port < 2; port++) begin
        if (storm_fencing && busy[port] && cycle - sent[port] > 10 * STORM_WALK_BOUND) begin
          sb.fail($sformatf("port %0d: lookup unanswered %0d cycles after it was sent, fences stopped",
                            port, 10 * STORM_WALK_BOUND));
          storm_fencing = 0;
        end
      end
      storm_feed_fences();
      @(negedge clk);
      if (cycle - start > 60000) begin
        sb.fail("L1 storm did not finish within 60000 cycles");
        break;
      end
    end
    storm_fencing = 0;
    wait_fences(3000);
    drain(5000);

    sb.check(axi.ar_count - reads_before <= STORM_WALK_READS * 2 * walks,
             $sformatf("%0d reads for %0d walks", axi.ar_count - reads_before, 2 * walks));
    sb.check(fences_completed() - fences_before >= 50,
             $sformatf("only %0d fences during the storm", fences_completed() - fences_before));
    $display("epoch_l1_storm%s%s: %0d fences in %0d cycles, longest L2 hit %0d (bound %0d), longest walk %0d (bound %0d), %0d reads, %0d late",
             cross_cluster ? "_xc" : "", dense ? "_dense" : "", fences_completed() - fences_before, int'(cycle - start),
             worst[0], STORM_L2_BOUND, worst[1], STORM_WALK_BOUND, axi.ar_count - reads_before, late);
  endtask

  task automatic test_epoch_l1_storm();
    epoch_l1_storm(0, 0, 16'h00F1);
  endtask

  task automatic test_epoch_l1_storm_xc();
    epoch_l1_storm(1, 0, 16'h00F2);
  endtask

  task automatic test_epoch_l1_storm_dense();
    epoch_l1_storm(0, 1, 16'h00F3);
  endtask

  // TWO RESETS, LATE RESYNC
  // The far end holds every acknowledge from before the first reset until
  // after the second, so the first resync is answered while the second is
  // outstanding. Cores 0 to 3 hold fences across both resets and cores 4 to
  // 7 raise theirs right after the second.
  task automatic test_reset_twice_late_resync();
    ctx_t ctx;
    leaf_rec_t leaves[$];
    bit [63:0] pages[$];
    int releases[6];
    releases = '{0, 3, 8, 17, 40, 90};
    build_mixed_world(10);
    ctx = world.new_ctx(0, MODE_SV39, 16'h00D7, null);
    map_pages(ctx, 64'h0000_0000_5400_0000, 64, 44'h00_0660_0000, leaves, pages);
    xc_enable = 1'b1;
    far.ack_delay = 16;
    axi.latency = 20;
    axi.jitter = 10;
    reset_block(5);
    wait_fences(1000);

    for (int round = 0; round < 6; round++) begin
      int done_before[NUM_CORES];
      int incoming_before;
      int resyncs_before;
      int launched;
      int gap;
      foreach (done_before[c]) done_before[c] = fencers[c].completed;
      incoming_before = far.incoming_done;

      // Old mappings everywhere, then new ones in memory
      for (int i = 0; i < 8; i++) touch(ctx, pages[8 * round + i]);
      drain(5000);
      for (int i = 0; i < 8; i++) move_leaf(leaves[8 * round + i]);
      start_traffic(100000, 40);

      for (int c = 0; c < 4; c++)
        void'(fencers[c].items.try_put(make_fence(FENCE_SFENCE_VMA, 1, pages[8 * round + c], 1, ctx.asid,
                                                  0, 0)));
      void'(far.to_send.try_put(make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 1, 14'h005)));
      wait_cycles(2 + round);

      // First reset, with every acknowledge held from here on
      far.hold = 1'b1;
      launched = far.acks_launched;
      resyncs_before = far.resyncs_seen;
      reset_block(2 + round % 3);
      gap = 8 + 2 * round;
      wait_cycles(gap);
      reset_block(2);
      for (int c = 4; c < NUM_CORES; c++)
        void'(fencers[c].items.try_put(make_fence(FENCE_SFENCE_VMA, 1, pages[8 * round + c], 1, ctx.asid,
                                                  0, 0)));
      wait_cycles(4 + releases[round]);
      sb.check(far.resyncs_seen - resyncs_before == 2 && far.acks_launched == launched,
               $sformatf("round %0d: %0d resyncs taken and %0d acknowledges sent before the release", round,
                         far.resyncs_seen - resyncs_before, far.acks_launched - launched));
      far.hold = 1'b0;
      wait_fences(4000);

      foreach (fencers[c])
        sb.check(fencers[c].completed == done_before[c] + 1,
                 $sformatf("round %0d: core %0d completed %0d fences of 1", round, c,
                           fencers[c].completed - done_before[c]));
      sb.check(far.incoming_done == incoming_before + 1,
               $sformatf("round %0d: %0d incoming fences acknowledged of 1", round,
                         far.incoming_done - incoming_before));
      foreach (agents[p]) agents[p].budget = 0;
      drain(20000);

      // Only the new mappings now
      for (int i = 0; i < 8; i++) touch(ctx, pages[8 * round + i]);
      drain(5000);
      $display("reset_twice_late_resync round %0d: resets %0d cycles apart, acknowledges released %0d cycles after the second",
               round, gap + 2 + round % 3, 4 + releases[round]);
    end
  endtask

  // FILL WRITTEN IN THE BROADCAST CYCLE
  // A walk's fill is checked in its first bank slot and written in the
  // second. The fence is moved one cycle at a time across the fill, so that
  // in one round it lands in the write slot. The fences clean up in one
  // cycle: every V=0 entry through the V copy, every V=1 entry through the V
  // copy, and every splintered entry for a V=1 address fence.
  localparam int WRITE_OFFSETS = 30;
  localparam bit [63:0] WRITE_VA = 64'h0000_0000_5800_0000;

  task automatic fill_write_round(int kind, int round, ctx_t ctx, bit [63:0] vaddr, leaf_rec_t leaf,
                                  bit [52:0] last_word, ref int outcome[2]);
    int core;
    int waited;
    int rewalk;
    longint unsigned last_read;
    longint unsigned answered;
    fence_t item;
    core = 1 + round % (NUM_CORES - 1);
    axi.issued.delete();
    axi.delivered.delete();
    send(0, make_req(ctx, vaddr + 64'h18, ACCESS_LOAD));
    waited = 0;
    while (!axi.delivered.exists(last_word) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!axi.delivered.exists(last_word)) begin
      sb.fail($sformatf("kind %0d round %0d: the walk never read %h", kind, round, {last_word, 3'b000}));
      drain(5000);
      return;
    end
    last_read = axi.delivered[last_word];

    // The walk has its last PTE, so it returns the old mapping
    if (kind == 2) splinter_move();
    else move_leaf(leaf);
    case (kind)
      0: item = make_fence(FENCE_SFENCE_VMA, 0, 0, 0, 0, 0, 0);
      1: item = make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 0, 0);
      default: item = make_fence(FENCE_HFENCE_VVMA, 1, SPLINTER_VA + 64'(((round * 8 + 3) % 512 + 1) % 512) * 4096,
                                 0, 0, 1, splinter_ctx.vmid);
    endcase
    wait_until_cycle(last_read + longint'(round) - 1);
    void'(fencers[core].items.try_put(item));
    wait_fences(1000);
    drain(5000);
    answered = last_accept[0] + last_latency[0];
    rewalk = 0;
    foreach (axi.finished[i])
      if (axi.finished[i].issue_cycle > last_read && axi.finished[i].issue_cycle < answered) rewalk++;
    outcome[rewalk != 0]++;
    $display("fill_write_broadcast kind %0d: fence %0d cycles after the last read, answered %0d cycles after it, %0d reads after it",
             kind, int'(fencers[core].issue_cycle) - int'(last_read), int'(answered) - int'(last_read), rewalk);

    // Every port, port 0 included, after the fence
    touch(ctx, vaddr);
    drain(5000);
  endtask

  task automatic test_fill_write_broadcast();
    ctx_t flat;
    leaf_rec_t flat_leaves[$];
    bit [63:0] flat_pages[$];
    leaf_rec_t none;
    int outcome[2];
    flat = world.new_ctx(0, MODE_SV39, 16'h00C7, null);
    map_pages(flat, WRITE_VA, 2 * WRITE_OFFSETS, 44'h00_0680_0000, flat_leaves, flat_pages);
    splinter_world(14'h1C7, 16'h01C7);
    axi.latency = 20;
    axi.jitter = 0;
    reset_block(5);
    for (int kind = 0; kind < 3; kind++) begin
      outcome = '{0, 0};
      for (int round = 0; round < WRITE_OFFSETS; round++) begin
        int piece;
        bit [63:0] vaddr;
        leaf_rec_t leaf;
        if (kind == 0) begin
          leaf = flat_leaves[round];
          fill_write_round(kind, round, flat, flat_pages[round], leaf, leaf.addr[55:3], outcome);
        end else begin
          // A fresh piece of the guest page, whose G-stage leaf is the walk's last read
          piece = (kind * 256 + round * 8 + 3) % 512;
          vaddr = SPLINTER_VA + 64'(piece) * 4096;
          leaf = none;
          foreach (world.leaves[i])
            if (world.leaves[i].addr == splinter_g_leaf[splinter_half][piece]) leaf = world.leaves[i];
          fill_write_round(kind, round, splinter_ctx, vaddr, leaf, splinter_g_leaf[splinter_half][piece][55:3],
                           outcome);
        end
      end
      sb.check(outcome[0] != 0 && outcome[1] != 0,
               $sformatf("kind %0d: offsets did not span the fill: %0d rounds with a walk again, %0d without",
                         kind, outcome[1], outcome[0]));
    end
  endtask

  // FILLS DURING A SWEEP
  // Every set of every bank holds an entry of the swept context, whose
  // leaves all change before its ASID fence. Fills of another context keep
  // arriving during the sweep. Every old entry must be gone afterwards.
  localparam int SWEEP_ROUNDS = 3;
  localparam int SWEEP_PAGES = 512;  // one per set and bank
  localparam int SWEEP_COLD = 600;   // per round

  task automatic test_sweep_fill_collision();
    ctx_t swept;
    ctx_t filler;
    leaf_rec_t swept_leaves[$];
    bit [63:0] swept_pages[$];
    leaf_rec_t filler_leaves[$];
    bit [63:0] filler_pages[$];
    int next_cold;
    swept = world.new_ctx(0, MODE_SV39, 16'h00B1, null);
    filler = world.new_ctx(0, MODE_SV39, 16'h00B2, null);
    // Consecutive pages, so every bank and set gets one
    for (int i = 0; i < SWEEP_PAGES; i++) begin
      bit [63:0] vaddr;
      vaddr = 64'h0000_0000_6800_0000 + (64'(i) << 12);
      if (world.map_leaf(swept, null, vaddr, 0, make_pte(44'h00_06A0_0000 + 44'(i), PTE_LEAF_ALL)) != 0) begin
        swept_leaves.push_back(world.leaves[world.leaves.size() - 1]);
        swept_pages.push_back(vaddr);
      end
    end
    map_pages(filler, 64'h0000_0000_7000_0000, SWEEP_ROUNDS * SWEEP_COLD, 44'h00_06C0_0000, filler_leaves,
              filler_pages);
    axi.latency = 10;
    axi.jitter = 0;
    reset_block(5);
    next_cold = 0;
    for (int round = 0; round < SWEEP_ROUNDS; round++) begin
      int done_before;
      done_before = fencers[0].completed;
      foreach (swept_pages[i]) send(2 * (i % NUM_CORES), make_req(swept, swept_pages[i], ACCESS_LOAD));
      drain(40000);
      foreach (swept_leaves[i]) move_leaf(swept_leaves[i]);

      // Fills of the other context from fourteen ports, then the ASID fence
      for (int i = 0; i < SWEEP_COLD; i++)
        send(2 + i % (NUM_PORTS - 2), make_req(filler, filler_pages[next_cold + i], ACCESS_LOAD));
      next_cold += SWEEP_COLD;
      wait_cycles(150 + 40 * round);
      void'(fencers[0].items.try_put(make_fence(FENCE_SFENCE_VMA, 0, 0, 1, swept.asid, 0, 0)));
      wait_fences(3000);
      sb.check(fencers[0].completed == done_before + 1, $sformatf("round %0d: the ASID fence did not complete", round));
      sb.check(!all_idle(), $sformatf("round %0d: fills stopped before the sweep ended", round));
      drain(40000);

      // Only the new mappings now, from ports whose L1s never held them
      foreach (swept_pages[i]) send(2 * (i % NUM_CORES) + 1, make_req(swept, swept_pages[i], ACCESS_FETCH));
      drain(40000);
    end
  endtask

  // WALK ANSWERS UNDER DENSE UNRELATED BROADCASTS
  // Cores 1 to 7 loop HFENCE.GVMA without operands, which covers no V=0
  // translation and cleans up in one cycle, so broadcasts come a few cycles
  // apart. Every port misses on cold V=0 pages together, so that walks end
  // in groups and their answers queue at the tracker. No walk is overtaken
  // and no fill is covered, so every lookup must be answered in about one
  // walk time.
  localparam int DENSE_BURSTS = 6;
  localparam int DENSE_MEMORY = 50;
  localparam int DENSE_BOUND = 2000;

  task automatic test_age_dense_broadcasts();
    ctx_t ctx;
    leaf_rec_t leaves[$];
    bit [63:0] pages[$];
    int used;
    int fences_before;
    longint unsigned longest;
    ctx = world.new_ctx(0, MODE_SV39, 16'h00A9, null);
    map_pages(ctx, 64'h0000_0000_4C00_0000, DENSE_BURSTS * NUM_PORTS * L1_MSHRS, 44'h00_06E0_0000, leaves,
              pages);
    axi.latency = DENSE_MEMORY;
    axi.jitter = 0;
    no_answer_cycles = 2 * DENSE_BOUND;
    reset_block(5);
    epoch_record = 1;
    fences_before = fences_completed();
    used = 0;
    for (int burst = 0; burst < DENSE_BURSTS; burst++) begin
      int waited;
      @(negedge clk);
      for (int p = 0; p < NUM_PORTS; p++)
        for (int k = 0; k < L1_MSHRS; k++)
          send(p, make_req(ctx, pages[used + p * L1_MSHRS + k] + 64'h8, p % 2 ? ACCESS_FETCH : ACCESS_LOAD));
      used += NUM_PORTS * L1_MSHRS;
      waited = 0;
      while (!all_idle() && waited < DENSE_BOUND) begin
        for (int c = 1; c < NUM_CORES; c++)
          if (fencers[c].idle())
            void'(fencers[c].items.try_put(make_fence(FENCE_HFENCE_GVMA, 0, 0, 0, 0, 0, 0)));
        @(negedge clk);
        waited++;
      end
      sb.check(all_idle(), $sformatf("burst %0d: lookups not answered within %0d cycles under unrelated fences",
                                     burst, DENSE_BOUND));
      wait_fences(1000);
      drain(DENSE_BOUND);
    end
    epoch_record = 0;
    longest = longest_lifetime(ctx.asid);
    $display("age_dense_broadcasts: %0d fences, %0d lookups, longest %0d cycles, %0d reads",
             fences_completed() - fences_before, epoch_lives.size(), longest, axi.ar_count);
  endtask

  // ENGINE TURN AFTER RESET
  // Every core holds an ASID-wide fence and the far end a single-address
  // fence, queued behind a core's sweep. Resets come every 100 cycles, less
  // than one sweep. The turn starts at the cross-cluster port after reset,
  // so the incoming fence is taken first and is acknowledged within the
  // single-address bound of 40 cycles after the first reset.
  localparam int TURN_ROUNDS = 4;
  localparam int TURN_RESETS = 3;
  localparam int TURN_PERIOD = 100;
  localparam int TURN_BOUND = 40;

  task automatic test_reset_turn_incoming();
    build_mixed_world(10);
    xc_enable = 1'b1;
    far.ack_delay = 16;
    axi.latency = 20;
    axi.jitter = 0;
    reset_block(5);
    wait_fences(1000);
    for (int round = 0; round < TURN_ROUNDS; round++) begin
      int done_before[NUM_CORES];
      int incoming_before;
      int resets;
      longint unsigned acknowledged;
      foreach (done_before[c]) done_before[c] = fencers[c].completed;
      incoming_before = far.incoming_done;
      foreach (fencers[c])
        void'(fencers[c].items.try_put(make_fence(FENCE_SFENCE_VMA, 0, 0, 1, 16'h0E00 + 16'(c), 0, 0)));
      wait_cycles(3);
      void'(far.to_send.try_put(make_fence(FENCE_SFENCE_VMA, 1, 64'h0000_0000_0001_0000 + (64'(round) << 12),
                                           0, 0, 0, 0)));
      wait_cycles(10 + round);

      // Resets closer together than one sweep
      acknowledged = 0;
      resets = 0;
      while (resets < TURN_RESETS) begin
        int waited;
        reset_block(2);
        resets++;
        waited = 0;
        while (far.incoming_done == incoming_before && waited < TURN_PERIOD) begin
          @(negedge clk);
          waited++;
        end
        if (far.incoming_done != incoming_before && acknowledged == 0) begin
          acknowledged = cycle - last_reset_cycle;
          break;
        end
      end
      sb.check(resets == 1 && acknowledged != 0 && acknowledged <= TURN_BOUND + 2,
               $sformatf("round %0d: incoming fence acknowledged %0d cycles after reset %0d of %0d (0 is never)",
                         round, acknowledged, resets, TURN_RESETS));

      // Every core's fence once the resets stop
      if (acknowledged == 0) begin
        int waited;
        int cores_done;
        waited = 0;
        while (far.incoming_done == incoming_before && waited < 6000) begin
          @(negedge clk);
          waited++;
        end
        cores_done = 0;
        foreach (fencers[c]) cores_done += fencers[c].completed - done_before[c];
        $display("reset_turn_incoming round %0d: incoming fence acknowledged %0d cycles after the last reset, after %0d core fences",
                 round, int'(cycle - last_reset_cycle), cores_done);
      end
      wait_fences(6000);
      foreach (fencers[c])
        sb.check(fencers[c].completed == done_before[c] + 1,
                 $sformatf("round %0d: core %0d completed %0d fences of 1", round, c,
                           fencers[c].completed - done_before[c]));
      sb.check(far.incoming_done == incoming_before + 1,
               $sformatf("round %0d: %0d incoming fences acknowledged of 1", round,
                         far.incoming_done - incoming_before));
      $display("reset_turn_incoming round %0d: incoming fence acknowledged %0d cycles after reset %0d",
               round, acknowledged, resets);
    end
  endtask
