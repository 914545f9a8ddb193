// Directed sweeps of one L2 bank: an empty bank, a few held sets, and fills that land during a sweep.
module tb_l2_bank_sweep
  import hs_pkg::*;
#(
  parameter string       NAME = "sweep",
  parameter int unsigned SETS = hs_pkg::L2_SETS
) (
  input  logic i_clk,
  output logic o_done,
  output int   o_passed,
  output int   o_failed
);

  localparam int unsigned BANKS     = 4;
  localparam int unsigned HOME_BANK = 1;
  localparam int unsigned BANK_W    = 2;
  localparam int unsigned SET_W     = $clog2(SETS);
  localparam int unsigned SWEPT     = 3;  // context whose ASID the sweeps name
  localparam int unsigned KEPT      = 4;  // context that no sweep covers

  localparam int unsigned WAYS       = 4;
  localparam int unsigned SUPERPAGES = 4;
  localparam int unsigned MISS_DEPTH = 4;
  localparam int unsigned HISTORY    = 4;

  `include "tb_l2_bank_dut.svh"

  assign miss_ready = 1'b1;

  // STATE
  ctx_t               contexts         [6];
  logic [EPOCH_W-1:0] epoch;
  int                 cycle;
  int                 passed;
  int                 failed;
  bit                 slot_previous;
  int                 broadcast_cycle;
  int                 ack_cycle;
  int                 read_sets        [$];
  int                 closed_slots;
  int                 fills_in_sweep;
  bit                 in_sweep;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("%s cycle %0d: %s", NAME, cycle, what);
    end
  endfunction

  function automatic logic [VPN_W-1:0] vpn_in(int set, int upper);
    return (VPN_W'(upper) << (BANK_W + SET_W)) | (VPN_W'(set) << BANK_W) | VPN_W'(HOME_BANK);
  endfunction

  // CYCLE
  // Outputs are read just after the edge, inputs are then driven for the
  // cycle. Set reads, slot closes and the acknowledge are recorded here.
  task automatic step();
    slot_previous = slot_open;
    @(posedge i_clk);
    #1;
    cycle++;
    if (in_sweep) begin
      if (u_dut.inv_read) begin
        read_sets.push_back(int'(u_dut.inv_read_set));
      end
      if (!slot_open) begin
        closed_slots++;
      end
      if (inv_ack) begin
        ack_cycle = cycle;
        in_sweep  = 1'b0;
      end
    end
    lookup_valid = 1'b0;
    fill_valid   = 1'b0;
    inv_valid    = 1'b0;
  endtask

  task automatic reset();
    rst_n = 1'b0;
    repeat (3) step();
    rst_n         = 1'b1;
    epoch         = '0;
    step();
  endtask

  // A fill or lookup returns two cycles after it was driven, so the cycle
  // after a fill is never taken here.
  task automatic wait_slot();
    while (!slot_previous) begin
      step();
    end
  endtask

  task automatic put_fill(int context_index, logic [VPN_W-1:0] vpn, logic [PPN_W-1:0] ppn);
    walk_ans_t ans;
    wait_slot();
    ans                        = '0;
    ans.epoch                  = epoch;
    ans.tag                    = ctx_tag(contexts[context_index], vpn);
    ans.waiters.valid[0]       = 1'b1;
    ans.result.fault           = FAULT_NONE;
    ans.result.xlate.level     = LEVEL_4K;
    ans.result.xlate.guest_level = LEVEL_4K;
    ans.result.xlate.ppn       = ppn;
    ans.result.xlate.s1_perm   = '{r: 1'b1, w: 1'b0, x: 1'b0, u: 1'b0};
    fill_valid                 = 1'b1;
    fill                       = ans;
    fills_in_sweep            += int'(in_sweep);
    step();
    check(!rsp_valid, "fill answered a cycle early");
    step();
    check(rsp_valid && rsp.from_walk && (rsp.result.xlate.ppn == ppn),
          $sformatf("fill of page %h not answered", vpn));
  endtask

  // A lookup answered from the bank returns its translation two cycles later,
  // a miss is queued instead.
  task automatic expect_lookup(int context_index, logic [VPN_W-1:0] vpn, bit hit,
                               logic [PPN_W-1:0] ppn);
    bank_req_t request;
    wait_slot();
    request          = '0;
    request.miss.vpn = vpn;
    request.miss.ctx = contexts[context_index];
    lookup_valid     = 1'b1;
    lookup           = request;
    step();
    step();
    if (hit) begin
      check(rsp_valid && !rsp.from_walk && (rsp.result.xlate.ppn == ppn),
            $sformatf("lookup of page %h in context %0d missed, expected a hit", vpn,
                      context_index));
    end else begin
      check(!rsp_valid, $sformatf("lookup of page %h in context %0d hit, expected a miss", vpn,
                                  context_index));
    end
  endtask

  // ASID-wide SFENCE.VMA of the swept context, which the bank sweeps.
  task automatic broadcast();
    fence_t fence;
    fence          = '0;
    fence.kind     = FENCE_SFENCE_VMA;
    fence.has_asid = 1'b1;
    fence.asid     = contexts[SWEPT].asid;
    epoch          = epoch + 1'b1;
    inv_valid      = 1'b1;
    inv.epoch      = epoch;
    inv.fence      = fence;
    read_sets.delete();
    closed_slots    = 0;
    fills_in_sweep  = 0;
    broadcast_cycle = cycle;
    ack_cycle       = -1;
    in_sweep        = 1'b1;
    step();
  endtask

  task automatic wait_ack();
    int limit;
    limit = 2 * SETS + 40;
    while (in_sweep && (cycle - broadcast_cycle < limit)) begin
      step();
    end
    check(!in_sweep, "sweep not acknowledged");
  endtask

  function automatic string sets_text(int sets[$]);
    string text;
    text = "";
    foreach (sets[index]) begin
      text = {text, $sformatf(" %0d", sets[index])};
    end
    return text;
  endfunction

  // CASES
  initial begin
    int expected[$];
    int sweep_held[$];

    o_done       = 1'b0;
    passed       = 0;
    failed       = 0;
    cycle        = 0;
    in_sweep     = 1'b0;
    lookup_valid = 1'b0;
    lookup       = '0;
    fill_valid   = 1'b0;
    fill         = '0;
    inv_valid    = 1'b0;
    inv          = '0;
    for (int index = 0; index < 6; index++) begin
      contexts[index]         = '0;
      contexts[index].s1_mode = MODE_SV48;
      contexts[index].asid    = ASID_W'(index + 1);
      contexts[index].s1_root = PPN_W'(index);
      contexts[index]         = ctx_normalize(contexts[index]);
    end

    // EMPTY BANK
    // A sweep right after a reset reads no set, keeps every slot open and
    // acknowledges two cycles after its broadcast.
    reset();
    repeat (2) step();
    broadcast();
    wait_ack();
    check(read_sets.size() == 0, $sformatf("empty bank read sets%s", sets_text(read_sets)));
    check(ack_cycle - broadcast_cycle == 2,
          $sformatf("empty sweep acknowledged %0d cycles after the broadcast",
                    ack_cycle - broadcast_cycle));
    check(closed_slots == 0, $sformatf("empty sweep closed %0d slots", closed_slots));
    $display("%s: empty bank acknowledged %0d cycles after the broadcast, %0d sets read",
             NAME, ack_cycle - broadcast_cycle, read_sets.size());

    // A FEW HELD SETS
    // Only the held sets are read, in ascending order, one every other cycle
    // from the third cycle after the broadcast, and the acknowledge follows
    // two cycles after the last read.
    reset();
    put_fill(SWEPT, vpn_in(SETS - 1, 1), PPN_W'('h101));
    put_fill(KEPT, vpn_in(5, 2), PPN_W'('h102));
    put_fill(SWEPT, vpn_in(2, 3), PPN_W'('h103));
    put_fill(SWEPT, vpn_in(5, 4), PPN_W'('h104));
    broadcast();
    wait_ack();
    expected = '{2, 5, SETS - 1};
    check(read_sets == expected, $sformatf("sets read%s, expected%s", sets_text(read_sets),
                                           sets_text(expected)));
    check(ack_cycle - broadcast_cycle == 2 * 3 + 3,
          $sformatf("sweep of three sets acknowledged %0d cycles after the broadcast",
                    ack_cycle - broadcast_cycle));
    check(closed_slots == 3, $sformatf("sweep of three sets closed %0d slots", closed_slots));
    $display("%s: three held sets read in%s, acknowledged %0d cycles after the broadcast",
             NAME, sets_text(read_sets), ack_cycle - broadcast_cycle);
    expect_lookup(SWEPT, vpn_in(SETS - 1, 1), 1'b0, '0);
    expect_lookup(KEPT, vpn_in(5, 2), 1'b1, PPN_W'('h102));
    expect_lookup(SWEPT, vpn_in(2, 3), 1'b0, '0);
    expect_lookup(SWEPT, vpn_in(5, 4), 1'b0, '0);

    // FILLS DURING A SWEEP
    // Sets 3, 20, 40, 50, 60 and 70 hold covered entries at the broadcast.
    // After the first read an uncovered fill lands in set 40, held and not
    // yet read, one in set 3, already read, and one in set 10, not held, and
    // a covered fill lands in set 30, not held. The sweep still reads exactly
    // the held sets, the uncovered fills stay and the covered one is
    // answered but not cached.
    reset();
    sweep_held = '{3, 20, 40, 50, 60, 70};
    foreach (sweep_held[index]) begin
      put_fill(SWEPT, vpn_in(sweep_held[index], 1), PPN_W'('h200 + index));
    end
    broadcast();
    while (read_sets.size() == 0) begin
      step();
    end
    put_fill(KEPT, vpn_in(40, 2), PPN_W'('h213));
    check(read_sets.size() < 3, "set 40 read before the fill into it, the case does not test it");
    put_fill(KEPT, vpn_in(3, 2), PPN_W'('h211));
    put_fill(KEPT, vpn_in(10, 2), PPN_W'('h212));
    put_fill(SWEPT, vpn_in(30, 2), PPN_W'('h214));
    check(in_sweep, "sweep over before the last fill, the case does not test fills during it");
    wait_ack();
    check(read_sets == sweep_held, $sformatf("sets read%s, expected%s", sets_text(read_sets),
                                             sets_text(sweep_held)));
    check((ack_cycle - broadcast_cycle >= 2 * sweep_held.size() + 3)
          && (ack_cycle - broadcast_cycle <= 2 * sweep_held.size() + 3 + fills_in_sweep),
          $sformatf("sweep of %0d sets with %0d fills acknowledged %0d cycles after the broadcast",
                    sweep_held.size(), fills_in_sweep, ack_cycle - broadcast_cycle));
    $display("%s: held sets read in%s with %0d fills during the sweep, acknowledged %0d cycles after the broadcast",
             NAME, sets_text(read_sets), fills_in_sweep, ack_cycle - broadcast_cycle);
    foreach (sweep_held[index]) begin
      expect_lookup(SWEPT, vpn_in(sweep_held[index], 1), 1'b0, '0);
    end
    expect_lookup(KEPT, vpn_in(3, 2), 1'b1, PPN_W'('h211));
    expect_lookup(KEPT, vpn_in(10, 2), 1'b1, PPN_W'('h212));
    expect_lookup(KEPT, vpn_in(40, 2), 1'b1, PPN_W'('h213));
    expect_lookup(SWEPT, vpn_in(30, 2), 1'b0, '0);

    // A second sweep reads the sets the fills left behind: 3, 10 and 40
    // hold uncovered entries, so they are read and nothing is removed.
    broadcast();
    wait_ack();
    expected = '{3, 10, 40};
    check(read_sets == expected, $sformatf("sets read%s, expected%s", sets_text(read_sets),
                                           sets_text(expected)));
    expect_lookup(KEPT, vpn_in(10, 2), 1'b1, PPN_W'('h212));

    repeat (4) step();
    o_passed = passed;
    o_failed = failed;
    o_done   = 1'b1;
  end

endmodule
