// Directed cases of the miss tracker: answers on offer under broadcasts, and one walk per page.
module tb_miss_tracker_directed
  import hs_pkg::VPN_W, hs_pkg::PORT_W, hs_pkg::MSHR_W, hs_pkg::TRACKER_W, hs_pkg::EPOCH_W;
  import hs_pkg::PAGE_OFFSET_W, hs_pkg::BANK_HISTORY, hs_pkg::ANSWER_AGE_LIMIT, hs_pkg::FAULT_NONE;
  import hs_pkg::LEVEL_4K, hs_pkg::FENCE_SFENCE_VMA, hs_pkg::bank_req_t, hs_pkg::walk_req_t;
  import hs_pkg::walk_done_t, hs_pkg::walk_ans_t, hs_pkg::fill_report_t, hs_pkg::inv_t, hs_pkg::fence_t;
#(
    parameter int unsigned NUM_BANKS     = 2,
    parameter int unsigned ENTRIES       = 4,
    parameter int unsigned PENDING_DEPTH = 8
) (
    output bit          o_done,
    output int unsigned o_passed,
    output int unsigned o_failed
);

  localparam int unsigned WALK_LATENCY = 6;
  localparam int unsigned REPORT_DELAY = 2;  // cycles from the take to the fill report

  `include "tb_miss_tracker_dut.svh"

  // SCOREBOARD
  int unsigned passed;
  int unsigned failed;
  int unsigned cycle;
  string       scenario;

  assign o_passed = passed;
  assign o_failed = failed;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("miss_tracker: %m: cycle %0d: %s: %s", cycle, scenario, what);
    end
  endtask

  // MODELS
  // Every page has one context (all zero), so a page number names a key.
  typedef struct {
    int unsigned entry;
    int unsigned vpn;
    int unsigned due;
  } walk_t;

  typedef struct {
    int unsigned  due;
    int unsigned  bank;
    fill_report_t fill;
  } report_plan_t;

  bank_req_t bank_queue[NUM_BANKS][$];
  walk_t walks[$];
  report_plan_t reports[$];
  inv_t broadcasts[$];
  int unsigned walk_count[int unsigned];  // walk requests per page
  int unsigned take_count[int unsigned];  // answers taken per page
  int unsigned kept_count[int unsigned];  // fills kept per page
  int unsigned waiter_seen[int unsigned];  // ports named in answers per page, as a mask
  fence_t fence_log[$];  // every broadcast, oldest first
  logic [EPOCH_W-1:0] engine_epoch;
  logic [EPOCH_W-1:0] seen_epoch;  // epoch of the last broadcast the tracker has sampled
  bit walker_hold;
  bit page_held[int unsigned];  // walks of these pages do not end
  int unsigned last_intake;
  int unsigned last_take;
  bit scheduler_ready;

  function automatic fence_t page_fence(int unsigned vpn);
    fence_t fence;
    fence          = '0;
    fence.kind     = FENCE_SFENCE_VMA;
    fence.has_addr = 1'b1;
    fence.addr     = 64'(vpn) << PAGE_OFFSET_W;
    return fence;
  endfunction

  // An address fence covers a 4 KiB answer of its own page only.
  function automatic bit fence_covers(fence_t fence, int unsigned vpn);
    return !fence.has_addr || ((fence.addr >> PAGE_OFFSET_W) == 64'(vpn));
  endfunction

  // The bank keeps a fill under the age limit whose broadcasts since its
  // epoch are all in its history and none covers it.
  function automatic bit bank_keeps(walk_ans_t answer);
    int unsigned distance;
    distance = 32'(EPOCH_W'(seen_epoch - answer.epoch));
    if (32'(answer.age) >= ANSWER_AGE_LIMIT || distance > BANK_HISTORY) begin
      return 1'b0;
    end
    for (int back = 1; back <= int'(distance); back++) begin
      if (fence_covers(fence_log[fence_log.size()-back], 32'(answer.tag.vpn))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // CYCLE
  // The checks read the outputs before the edge, and the inputs for the next
  // cycle are driven after it.
  task automatic step();
    int ready_walk;
    @(posedge clk);
    cycle++;
    if (rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (miss_valid[bank] && miss_ready[bank]) begin
          void'(bank_queue[bank].pop_front());
          last_intake = cycle;
        end
      end
      if (walk_req_valid && walk_req_ready) begin
        int unsigned vpn;
        vpn = 32'(walk_req.vpn);
        walk_count[vpn] = walk_count.exists(vpn) ? walk_count[vpn] + 1 : 1;
        walks.push_back('{entry: 32'(walk_req.entry), vpn: vpn, due: cycle + WALK_LATENCY});
      end
      if (walk_ans_valid && walk_ans_ready) begin
        int unsigned  vpn;
        fill_report_t fill;
        bit           kept;
        vpn = 32'(walk_ans.tag.vpn);
        last_take = cycle;
        take_count[vpn] = take_count.exists(vpn) ? take_count[vpn] + 1 : 1;
        waiter_seen[vpn] = (waiter_seen.exists(vpn) ? waiter_seen[vpn] : 0) |
            32'(walk_ans.waiters.valid);
        kept = bank_keeps(walk_ans);
        if (kept) begin
          kept_count[vpn] = kept_count.exists(vpn) ? kept_count[vpn] + 1 : 1;
          check(
              32'(walk_ans.age) <= 2 && EPOCH_W'(seen_epoch - walk_ans.epoch) == EPOCH_W'(walk_ans.age),
              $sformatf(
              "answer of page %0h placed with epoch %0d and age %0d, broadcasts at epoch %0d",
              vpn,
              walk_ans.epoch,
              walk_ans.age,
              seen_epoch
              ));
        end
        fill.entry   = walk_ans.entry;
        fill.dropped = !kept;
        reports.push_back('{due: cycle + REPORT_DELAY, bank: vpn % NUM_BANKS, fill: fill});
      end
      if (inv_valid) begin
        fence_log.push_back(inv.fence);
        seen_epoch = inv.epoch;
      end
    end

    // L1 MISSES
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      miss_valid[bank] <= bank_queue[bank].size() != 0;
      miss[bank]       <= (bank_queue[bank].size() != 0) ? bank_queue[bank][0] : '0;
    end

    // WALKER POOL
    walk_req_ready <= 1'b1;
    ready_walk = -1;
    for (int index = 0; index < walks.size(); index++) begin
      if (ready_walk < 0 && !walker_hold && walks[index].due <= cycle && !page_held.exists(
              walks[index].vpn
          )) begin
        ready_walk = index;
      end
    end
    if (ready_walk >= 0) begin
      walk_t      walk;
      walk_done_t done;
      walk = walks[ready_walk];
      walks.delete(ready_walk);
      done                    = '0;
      done.entry              = TRACKER_W'(walk.entry);
      done.epoch              = engine_epoch;
      done.result.fault       = FAULT_NONE;
      done.result.xlate.level = LEVEL_4K;
      done.result.xlate.ppn   = 44'(walk.vpn) + 44'h1000;
      walk_done_valid <= 1'b1;
      walk_done       <= done;
    end else begin
      walk_done_valid <= 1'b0;
    end

    // BROADCASTS
    if (broadcasts.size() != 0) begin
      inv_t next;
      next         = broadcasts.pop_front();
      engine_epoch = engine_epoch + EPOCH_W'(1);
      next.epoch   = engine_epoch;
      inv_valid <= 1'b1;
      inv       <= next;
    end else begin
      inv_valid <= 1'b0;
    end

    // SCHEDULER AND BANKS
    walk_ans_ready <= scheduler_ready;
    begin
      logic         [NUM_BANKS-1:0] next_valid;
      fill_report_t [NUM_BANKS-1:0] next_report;
      next_valid  = '0;
      next_report = '0;
      for (int index = 0; index < reports.size(); index++) begin
        if (reports[index].due <= cycle && !next_valid[reports[index].bank]) begin
          next_valid[reports[index].bank]  = 1'b1;
          next_report[reports[index].bank] = reports[index].fill;
          reports.delete(index);
          index--;
        end
      end
      report_valid <= next_valid;
      report       <= next_report;
    end
  endtask

  task automatic steps(input int unsigned count);
    repeat (count) step();
  endtask

  task automatic send_miss(input int unsigned port, input int unsigned mshr,
                           input int unsigned vpn);
    send_miss_on(vpn % NUM_BANKS, port, mshr, vpn);
  endtask

  task automatic send_miss_on(input int unsigned bank, input int unsigned port,
                              input int unsigned mshr, input int unsigned vpn);
    bank_req_t request;
    request           = '0;
    request.port      = PORT_W'(port);
    request.miss.mshr = MSHR_W'(mshr);
    request.miss.vpn  = VPN_W'(vpn);
    bank_queue[bank].push_back(request);
  endtask

  task automatic send_broadcast(input fence_t fence);
    inv_t next;
    next       = '0;
    next.fence = fence;
    broadcasts.push_back(next);
  endtask

  // Unrelated broadcasts, every cycle or every other cycle, at pages that
  // no miss in these cases uses.
  task automatic unrelated_storm(input int unsigned count, input int unsigned gap);
    for (int index = 0; index < int'(count); index++) begin
      send_broadcast(page_fence(32'h7000 + index));
      steps(gap);
    end
  endtask

  task automatic wait_offer(input int unsigned vpn);
    int unsigned waited;
    waited = 0;
    while (!(walk_ans_valid && 32'(walk_ans.tag.vpn) == vpn) && waited < 200) begin
      step();
      waited++;
    end
    check(waited < 200, $sformatf("no answer offered for page %0h", vpn));
  endtask

  task automatic drain();
    scheduler_ready = 1'b1;
    walker_hold     = 1'b0;
    steps(40);
    check(walks.size() == 0 && reports.size() == 0 && !walk_ans_valid && !walk_req_valid,
          "the tracker is idle at the end of the case");
  endtask

  function automatic int unsigned count_of(int unsigned counts[int unsigned], int unsigned vpn);
    return counts.exists(vpn) ? counts[vpn] : 0;
  endfunction

  // CASES
  // An answer held on offer through unrelated broadcasts follows their epoch,
  // is placed once and kept by the bank, and its page is walked once.
  task automatic case_offer_storm();
    int unsigned vpn;
    scenario        = "held offer under unrelated broadcasts";
    vpn             = 32'h100;
    scheduler_ready = 1'b0;
    send_miss(0, 0, vpn);
    wait_offer(vpn);
    for (int round = 0; round < 3; round++) begin
      unrelated_storm(20, 1);
      unrelated_storm(10, 2);
      unrelated_storm(5, 3);
      check(
          walk_ans_valid && walk_ans.tag.vpn == VPN_W'(vpn) && 32'(walk_ans.age) < ANSWER_AGE_LIMIT,
          $sformatf("answer on offer at age %0d after unrelated broadcasts", walk_ans.age));
    end
    scheduler_ready = 1'b1;
    unrelated_storm(8, 1);
    drain();
    check(count_of(walk_count, vpn) == 1, $sformatf(
          "page walked %0d times", count_of(walk_count, vpn)));
    check(count_of(take_count, vpn) == 1, $sformatf(
          "answer placed %0d times", count_of(take_count, vpn)));
    check(count_of(kept_count, vpn) == 1, "the bank keeps the fill");
  endtask

  // A covering broadcast while the answer is on offer makes exactly one new walk.
  task automatic case_offer_cover();
    int unsigned vpn;
    scenario        = "covering broadcast on offer";
    vpn             = 32'h202;
    scheduler_ready = 1'b0;
    send_miss(1, 0, vpn);
    wait_offer(vpn);
    unrelated_storm(6, 1);
    send_broadcast(page_fence(vpn));
    step();
    unrelated_storm(6, 1);
    check(walk_ans_valid && 32'(walk_ans.age) >= ANSWER_AGE_LIMIT, $sformatf(
          "covered answer on offer at age %0d", walk_ans.age));
    scheduler_ready = 1'b1;
    steps(4);
    scheduler_ready = 1'b0;
    unrelated_storm(12, 1);
    drain();
    unrelated_storm(10, 2);
    steps(20);
    check(count_of(walk_count, vpn) == 2, $sformatf(
          "page walked %0d times", count_of(walk_count, vpn)));
    check(count_of(take_count, vpn) == 2, $sformatf(
          "answer placed %0d times", count_of(take_count, vpn)));
    check(count_of(kept_count, vpn) == 1, "the bank keeps the second fill only");
  endtask

  // Misses on one page in one cycle, while its walk is in flight and while
  // its answer is on offer, start one walk, and every waiter is answered.
  task automatic case_coalesce();
    int unsigned vpn;
    scenario        = "misses on one page";
    vpn             = 32'h300;
    scheduler_ready = 1'b0;
    walker_hold     = 1'b1;
    send_miss(2, 0, vpn);
    send_miss_on(1 - vpn % NUM_BANKS, 3, 0,
                 vpn);  // the same page on another bank in the same cycle
    step();
    send_miss(4, 0, vpn);
    steps(8);
    send_miss(5, 1, vpn);
    steps(3);
    walker_hold = 1'b0;
    wait_offer(vpn);
    send_miss(6, 0, vpn);
    steps(6);
    send_miss(7, 0, vpn);
    steps(6);
    drain();
    check(count_of(walk_count, vpn) == 1, $sformatf(
          "page walked %0d times", count_of(walk_count, vpn)));
    check(count_of(take_count, vpn) == 1, $sformatf(
          "answer placed %0d times", count_of(take_count, vpn)));
    check(count_of(waiter_seen, vpn) == 32'h00fc, $sformatf(
          "ports %b answered, expected ports 2 to 7", count_of(waiter_seen, vpn)));
  endtask

  // A full tracker sends new pages to the pending queue. Misses on a page
  // that waits there, and misses on it once it has an entry, start one walk.
  task automatic case_coalesce_full();
    int unsigned vpn;
    scenario        = "misses on one page through the pending queue";
    vpn             = 32'h400;
    scheduler_ready = 1'b1;
    walker_hold     = 1'b1;
    for (int index = 0; index < int'(ENTRIES); index++) begin
      send_miss(8 + index, 0, 32'h500 + index * NUM_BANKS);
    end
    steps(8);
    check(u_dut.free == '0, "the tracker is full");
    send_miss(12, 0, vpn);
    steps(2);
    send_miss(13, 0, vpn);
    steps(6);
    check(u_dut.retry_valid && u_dut.next_valid, "both misses wait in the pending queue");
    walker_hold = 1'b0;
    steps(WALK_LATENCY + 4);
    walker_hold = 1'b1;
    send_miss(14, 0, vpn);
    steps(6);
    drain();
    check(count_of(walk_count, vpn) == 1, $sformatf(
          "page walked %0d times", count_of(walk_count, vpn)));
    check(count_of(waiter_seen, vpn) == 32'h7000, $sformatf(
          "ports %b answered, expected ports 12, 13 and 14", count_of(waiter_seen, vpn)));
  endtask

  // A miss that arrives while its page's answer is on offer shares its walk,
  // even when the scheduler takes the answer before the miss is decided.
  task automatic case_race(input int unsigned delay);
    int unsigned vpn;
    scenario = $sformatf("miss on offer, answer taken %0d cycles after the miss arrives", delay);
    vpn = 32'h600 + delay * NUM_BANKS;
    scheduler_ready = 1'b0;
    send_miss(0, 1, vpn);
    wait_offer(vpn);
    send_miss(1, 1, vpn);
    step();
    for (int index = 0; index < int'(delay); index++) begin
      scheduler_ready = (index == int'(delay) - 1);
      step();
    end
    step();
    check(last_intake + delay == last_take, $sformatf(
          "miss taken in cycle %0d and answer in cycle %0d", last_intake, last_take));
    drain();
    check(count_of(walk_count, vpn) == 1, $sformatf(
          "page walked %0d times", count_of(walk_count, vpn)));
  endtask

  // Two misses on one page wait in the pending queue with other pages
  // between them. The first one's walk answers both, although its answer
  // leaves before the second would reach the head.
  task automatic case_pending_gap();
    int unsigned vpn;
    scenario        = "misses on one page apart in the pending queue";
    vpn             = 32'h900;
    scheduler_ready = 1'b1;
    walker_hold     = 1'b1;
    for (int index = 0; index < int'(ENTRIES); index++) begin
      send_miss(8 + index, 1, 32'hA00 + index * NUM_BANKS);
    end
    steps(8);
    send_miss(12, 1, vpn);
    steps(2);
    send_miss(13, 1, 32'hB00);
    steps(2);
    send_miss(14, 1, 32'hB02);
    steps(2);
    send_miss(15, 1, vpn);
    steps(8);
    for (int index = 1; index < int'(ENTRIES); index++) begin
      page_held[32'hA00+index*NUM_BANKS] = 1'b1;
    end
    walker_hold = 1'b0;
    steps(80);
    page_held.delete();
    drain();
    check(count_of(walk_count, vpn) == 1, $sformatf(
          "page walked %0d times", count_of(walk_count, vpn)));
  endtask

  // START
  initial begin
    o_done          = 1'b0;
    passed          = 0;
    failed          = 0;
    cycle           = 0;
    scenario        = "reset";
    engine_epoch    = '0;
    seen_epoch      = '0;
    walker_hold     = 1'b0;
    scheduler_ready = 1'b0;
    rst_n           = 1'b0;
    miss_valid      = '0;
    miss            = '0;
    walk_req_ready  = 1'b0;
    walk_done_valid = 1'b0;
    walk_done       = '0;
    walk_ans_ready  = 1'b0;
    report_valid    = '0;
    report          = '0;
    inv_valid       = 1'b0;
    inv             = '0;
    steps(3);
    rst_n <= 1'b1;
    steps(2);
    // The misses that meet an answer as it leaves run on their own.
    if ($test$plusargs("coalesce_race")) begin
      for (int delay = 1; delay <= 3; delay++) begin
        case_race(delay);
      end
      case_pending_gap();
    end else begin
      case_offer_storm();
      case_offer_cover();
      case_coalesce();
      case_coalesce_full();
    end
    $display("miss_tracker: %m: %0d checks, %0d failed", passed + failed, failed);
    o_done = 1'b1;
  end

endmodule
