// Whole-block properties of hs_tlb as concurrent assertions, checked in every top-level test.
module tb_top_props;
  import hs_pkg::*;
  import tb_model_pkg::*;

  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned GRANT_BOUND = 64;  // under the Targets table's load only
  localparam int unsigned URGENT_WAIT = 16;
  localparam int unsigned SETTLED_WAIT = URGENT_WAIT + 3;  // ranked by age from its cycle U + S + 1
  localparam int unsigned HEAD_SETTLE = 3;  // cycles a new port head needs to reach the bank lists
  localparam int unsigned AGE_W = 32;

  logic clk;
  logic rst_n;

  assign clk   = tb_top.clk;
  assign rst_n = tb_top.rst_n;

  // LOOKUPS IN FLIGHT
  // The cycle count matches the testbench's, which the memory history uses.
  longint unsigned                        cycle;
  logic            [NUM_PORTS-1:0][TAGS-1:0] outstanding_r;
  longint unsigned                        accept_cycle[NUM_PORTS][TAGS];
  lookup_req_t                            request[NUM_PORTS][TAGS];
  logic            [NUM_PORTS-1:0]        checked_r;  // an answer was checked at the last edge
  logic            [NUM_PORTS-1:0]        legal_r;
  logic            [NUM_PORTS-1:0]        stale_r;
  logic            [NUM_PORTS-1:0][AGE_W-1:0] oldest_age;

  function automatic bit answer_in(lookup_req_t lookup, longint unsigned first, longint unsigned last,
                                   lookup_rsp_t answer);
    model_rsp_t legal[$];
    lookup_rsp_t seen;
    seen = answer;
    seen.tag = '0;
    tb_top.sb.model.legal_answers(lookup, first, last, legal);
    foreach (legal[i]) if (legal[i].rsp == seen) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    cycle++;
    checked_r <= '0;
    if (!rst_n) begin
      outstanding_r <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (tb_top.answer_valid[port] && outstanding_r[port][tb_top.answer[port].tag]) begin
          int unsigned tag;
          bit legal;
          tag = tb_top.answer[port].tag;
          legal = answer_in(request[port][tag], accept_cycle[port][tag], cycle, tb_top.answer[port]);
          checked_r[port] <= 1'b1;
          legal_r[port] <= legal;
          // an illegal answer that some older mapping would give is a stale translation
          stale_r[port] <= !legal && answer_in(request[port][tag], 0, cycle, tb_top.answer[port]);
          outstanding_r[port][tag] <= 1'b0;
        end
        if (tb_top.lookup_valid[port] && tb_top.lookup_ready[port]) begin
          outstanding_r[port][tb_top.lookup[port].tag] <= 1'b1;
          accept_cycle[port][tb_top.lookup[port].tag] = cycle;
          request[port][tb_top.lookup[port].tag] = tb_top.lookup[port];
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      oldest_age[port] = '0;
      for (int tag = 0; tag < TAGS; tag++) begin
        if (outstanding_r[port][tag] && AGE_W'(cycle - accept_cycle[port][tag]) > oldest_age[port]) begin
          oldest_age[port] = AGE_W'(cycle - accept_cycle[port][tag]);
        end
      end
    end
  end

  // MISSES ON THEIR WAY TO A BANK
  // A request's wait in the cycle it is at its bank input is its cycle number
  // in the queue less one, which is its cycle number in the resolution that
  // granted it.
  logic [NUM_PORTS-1:0][L1_MSHRS-1:0]             waiting_r;
  logic [NUM_PORTS-1:0][L1_MSHRS-1:0][AGE_W-1:0]  wait_r;
  int unsigned                                    bank_r[NUM_PORTS][L1_MSHRS];
  logic [NUM_PORTS-1:0][L1_MSHRS-1:0]             granted;

  always_comb begin
    granted = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (tb_top.dut.bank_lookup_valid[bank]) begin
        granted[tb_top.dut.bank_lookup[bank].port][tb_top.dut.bank_lookup[bank].miss.mshr] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int mshr = 0; mshr < L1_MSHRS; mshr++) begin
        if (!rst_n) begin
          waiting_r[port][mshr] <= 1'b0;
        end else if (tb_top.dut.miss_valid[port] && 32'(tb_top.dut.miss[port].mshr) == mshr) begin
          waiting_r[port][mshr] <= 1'b1;
          wait_r[port][mshr] <= '0;
          bank_r[port][mshr] <= int'(tb_top.dut.miss[port].vpn) % NUM_BANKS;
        end else if (granted[port][mshr]) begin
          waiting_r[port][mshr] <= 1'b0;
        end else begin
          wait_r[port][mshr] <= wait_r[port][mshr] + 1'b1;
        end
      end
    end
  end

  // URGENT RULE
  // A request is followed once the rule applies to it in the cycle its bank
  // input is judged: urgent and ranked by age, the oldest of its port for
  // long enough that its port nominates it alone, and its port not left out
  // of the matching by a walk answer placed in the same cycle.
  logic [NUM_PORTS-1:0][MSHR_W-1:0]               head;
  logic [NUM_PORTS-1:0]                           head_valid;
  logic [NUM_PORTS-1:0][MSHR_W-1:0]               head_r;
  logic [NUM_PORTS-1:0]                           head_valid_r;
  logic [NUM_PORTS-1:0][3:0]                      head_cycles;    // cycles as the head before this one
  logic [NUM_PORTS-1:0][3:0]                      head_cycles_r;
  logic [NUM_PORTS-1:0]                           left_out;
  logic [NUM_PORTS-1:0][L1_MSHRS-1:0]             followed;
  logic [NUM_BANKS-1:0]                           bank_followed;   // a followed request waits for the bank
  logic [NUM_BANKS-1:0][AGE_W-1:0]                oldest_other;    // its oldest one other than the lookup
  logic [NUM_BANKS-1:0][AGE_W-1:0]                lookup_wait;
  logic [NUM_BANKS-1:0]                           usable_r;        // this cycle is a usable slot of the bank
  logic [NUM_BANKS-1:0]                           passed_r;        // a usable slot passed with no lookup
  int                                             followed_grants;

  always_comb begin
    left_out = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (tb_top.dut.bank_fill_valid[bank]) left_out = left_out | tb_top.dut.bank_fill.waiters.valid[NUM_PORTS-1:0];
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      head[port] = '0;
      head_valid[port] = 1'b0;
      for (int mshr = 0; mshr < L1_MSHRS; mshr++) begin
        if (waiting_r[port][mshr] && (!head_valid[port] || wait_r[port][mshr] > wait_r[port][head[port]])) begin
          head[port] = MSHR_W'(mshr);
          head_valid[port] = 1'b1;
        end
      end
      if (!(head_valid[port] && head_valid_r[port] && head_r[port] == head[port])) head_cycles[port] = '0;
      else if (head_cycles_r[port] == '1) head_cycles[port] = '1;
      else head_cycles[port] = head_cycles_r[port] + 1'b1;
      for (int mshr = 0; mshr < L1_MSHRS; mshr++) begin
        followed[port][mshr] = head_valid[port] && 32'(head[port]) == mshr && !left_out[port] &&
                               wait_r[port][mshr] >= AGE_W'(SETTLED_WAIT) && head_cycles[port] >= 4'(HEAD_SETTLE);
      end
    end

    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_followed[bank] = 1'b0;
      oldest_other[bank] = '0;
      lookup_wait[bank] = '0;
      if (tb_top.dut.bank_lookup_valid[bank]) begin
        lookup_wait[bank] = wait_r[tb_top.dut.bank_lookup[bank].port][tb_top.dut.bank_lookup[bank].miss.mshr];
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int mshr = 0; mshr < L1_MSHRS; mshr++) begin
          if (followed[port][mshr] && bank_r[port][mshr] == bank) begin
            bank_followed[bank] = 1'b1;
            if (!granted[port][mshr] && wait_r[port][mshr] > oldest_other[bank]) oldest_other[bank] = wait_r[port][mshr];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_r <= '0;
      head_cycles_r <= '0;
      usable_r <= '0;
      passed_r <= '0;
    end else begin
      head_r <= head;
      head_valid_r <= head_valid;
      head_cycles_r <= head_cycles;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        usable_r[bank] <= tb_top.dut.slot_open[bank] &&
                          !(tb_top.dut.bank_fill_valid[bank] && tb_top.dut.bank_fill.result.fault == FAULT_NONE);
        // The count starts again after a cycle with no followed request, which
        // includes one where a walk answer on another bank names its port.
        if (usable_r[bank]) passed_r[bank] <= bank_followed[bank] && !tb_top.dut.bank_lookup_valid[bank];
        else if (!bank_followed[bank]) passed_r[bank] <= 1'b0;
        if (tb_top.dut.bank_lookup_valid[bank] && bank_followed[bank]) followed_grants++;
      end
    end
  end

  // WALK ANSWERS AT THE SCHEDULER
  // A usable slot follows a cycle with the home bank's slot open and no fill
  // without fault to it. Taking an answer in cycle N places it in the slot of
  // cycle N+1, so a cycle offers a usable slot when that slot is usable.
  localparam int unsigned WALK_ANSWER_CYCLES = 5;  // taken by its fifth cycle on offer, while the home bank opens every other cycle

  logic                    answer_usable;
  logic [AGE_W-1:0]        answer_cycles;   // cycles on offer, this one included
  logic [1:0]              answer_passed;   // usable slots let pass before this cycle
  logic                    answer_closed_twice;
  logic                    offer_r;         // an answer was on offer and not taken at the last edge
  walk_ans_t               offer_r_ans;
  logic [AGE_W-1:0]        offer_cycles_r;
  logic [1:0]              offer_passed_r;
  logic                    offer_closed_r;  // home bank's slot was closed in the last cycle of the offer
  logic                    offer_closed_twice_r;
  int                      offers_taken;
  int                      offers_after_passed_slot;
  int                      offers_timed;     // taken with the home bank open at least every other cycle
  int                      offer_cycles_max;
  int                      answer_rule_failures;

  always_comb begin
    int unsigned bank;
    bank = int'(tb_top.dut.walk_ans.tag.vpn) % NUM_BANKS;
    answer_usable = tb_top.dut.slot_open[bank] &&
                    !(tb_top.dut.bank_fill_valid[bank] && tb_top.dut.bank_fill.result.fault == FAULT_NONE);
    answer_cycles = offer_r ? offer_cycles_r + 1'b1 : AGE_W'(1);
    answer_passed = offer_r ? offer_passed_r : 2'd0;
    answer_closed_twice = offer_r && (offer_closed_twice_r || (offer_closed_r && !tb_top.dut.slot_open[bank]));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_r <= 1'b0;
    end else if (tb_top.dut.walk_ans_valid && tb_top.dut.walk_ans_ready) begin
      offer_r <= 1'b0;
      if (tb_top.walk_answer_checks) begin
        offers_taken++;
        if (answer_passed != 0) offers_after_passed_slot++;
        if (!answer_closed_twice) offers_timed++;
        if (int'(answer_cycles) > offer_cycles_max) offer_cycles_max = int'(answer_cycles);
      end
    end else if (tb_top.dut.walk_ans_valid) begin
      int unsigned bank;
      bank = int'(tb_top.dut.walk_ans.tag.vpn) % NUM_BANKS;
      offer_r <= 1'b1;
      offer_r_ans <= tb_top.dut.walk_ans;
      offer_cycles_r <= answer_cycles;
      offer_passed_r <= answer_passed == 2'd3 ? 2'd3 : answer_passed + 2'(answer_usable);
      offer_closed_r <= !tb_top.dut.slot_open[bank];
      offer_closed_twice_r <= answer_closed_twice;
    end else begin
      offer_r <= 1'b0;
    end
  end

  // PROPERTIES
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    // no translation older than a completed sync is returned
    a_no_stale :
    assert property (@(posedge clk) disable iff (!rst_n) checked_r[port] |-> !stale_r[port]);

    // every answer is the translation or fault of the page tables in memory
    a_answer_legal :
    assert property (@(posedge clk) disable iff (!rst_n) checked_r[port] |-> legal_r[port]);

    // every accepted lookup gets exactly one answer, within the test's bound
    a_answer_once :
    assert property (@(posedge clk) disable iff (!rst_n)
      tb_top.answer_valid[port] |-> outstanding_r[port][tb_top.answer[port].tag]);
    a_tag_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      tb_top.lookup_valid[port] && tb_top.lookup_ready[port] |-> !outstanding_r[port][tb_top.lookup[port].tag]);
    a_answer_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 64'(oldest_age[port]) <= tb_top.no_answer_cycles);

    // one miss per MSHR, and the 64-cycle bound under the throughput load
    for (genvar mshr = 0; mshr < L1_MSHRS; mshr++) begin : g_mshr
      a_one_miss :
      assert property (@(posedge clk) disable iff (!rst_n)
        tb_top.dut.miss_valid[port] && 32'(tb_top.dut.miss[port].mshr) == mshr |-> !waiting_r[port][mshr]);
      a_grant_bound :
      assert property (@(posedge clk) disable iff (!rst_n || !tb_top.grant_target_window)
        waiting_r[port][mshr] |-> wait_r[port][mshr] < AGE_W'(GRANT_BOUND))
      else
        tb_top.sb.fail($sformatf("cycle %0d: port %0d MSHR %0d not at its bank in %0d cycles under the throughput load",
                                 $sampled(cycle), port, mshr, GRANT_BOUND));
    end
  end

  // urgent requests oldest first, and each bank taking a lookup within two
  // usable slots while one waits for it. Waits are compared as the
  // specification counts them, in cycles up to 127.
  function automatic int unsigned counted_wait(logic [AGE_W-1:0] wait_value);
    return (int'(wait_value) + 1 > 127) ? 127 : int'(wait_value) + 1;
  endfunction

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_urgent_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      tb_top.dut.bank_lookup_valid[bank] && bank_followed[bank] |->
      counted_wait(lookup_wait[bank]) >= counted_wait(oldest_other[bank]))
    else begin
      tb_top.sb.fail($sformatf("cycle %0d: bank %0d takes port %0d MSHR %0d after %0d cycles while an urgent request has waited %0d",
                               $sampled(cycle), bank, $sampled(tb_top.dut.bank_lookup[bank].port),
                               $sampled(tb_top.dut.bank_lookup[bank].miss.mshr), $sampled(lookup_wait[bank]) + 1,
                               $sampled(oldest_other[bank]) + 1));
    end

    a_urgent_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
      usable_r[bank] && bank_followed[bank] && passed_r[bank] |-> tb_top.dut.bank_lookup_valid[bank])
    else begin
      tb_top.sb.fail($sformatf("cycle %0d: bank %0d lets a second usable slot pass without a lookup while an urgent request waits (fill %0d)",
                               $sampled(cycle), bank, $sampled(tb_top.dut.bank_fill_valid[bank])));
    end
  end

  // walk answers: held until taken, placed by the second usable slot, and in
  // time while the home bank opens at least every other cycle. The last two
  // fire once per answer, in the cycle the bound is passed.
  a_walk_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n || !tb_top.walk_answer_checks)
    offer_r |-> tb_top.dut.walk_ans_valid && tb_top.dut.walk_ans.entry == offer_r_ans.entry &&
                tb_top.dut.walk_ans.tag == offer_r_ans.tag)
  else begin
    answer_rule_failures++;
    tb_top.sb.fail($sformatf("cycle %0d: walk answer of entry %0d page %h withdrawn or changed while on offer",
                             $sampled(cycle), $sampled(offer_r_ans.entry), $sampled(offer_r_ans.tag.vpn)));
  end

  a_walk_answer_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !tb_top.walk_answer_checks)
    tb_top.dut.walk_ans_valid && !tb_top.dut.walk_ans_ready && answer_usable |-> answer_passed != 2'd1)
  else begin
    answer_rule_failures++;
    tb_top.sb.fail($sformatf("cycle %0d: walk answer of entry %0d page %h (bank %0d, age %0d) lets its second usable slot pass, %0d cycles on offer",
                             $sampled(cycle), $sampled(tb_top.dut.walk_ans.entry), $sampled(tb_top.dut.walk_ans.tag.vpn),
                             int'($sampled(tb_top.dut.walk_ans.tag.vpn)) % NUM_BANKS, $sampled(tb_top.dut.walk_ans.age),
                             $sampled(answer_cycles)));
  end

  a_walk_answer_cycles :
  assert property (@(posedge clk) disable iff (!rst_n || !tb_top.walk_answer_checks)
    tb_top.dut.walk_ans_valid && !tb_top.dut.walk_ans_ready && !answer_closed_twice |->
      answer_cycles != AGE_W'(WALK_ANSWER_CYCLES))
  else begin
    answer_rule_failures++;
    tb_top.sb.fail($sformatf("cycle %0d: walk answer of entry %0d page %h (bank %0d) not taken in its first %0d cycles on offer",
                             $sampled(cycle), $sampled(tb_top.dut.walk_ans.entry), $sampled(tb_top.dut.walk_ans.tag.vpn),
                             int'($sampled(tb_top.dut.walk_ans.tag.vpn)) % NUM_BANKS, WALK_ANSWER_CYCLES));
  end

endmodule
