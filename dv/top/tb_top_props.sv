// Whole-block properties of hs_tlb as concurrent assertions, checked in every top-level test.
module tb_top_props;
  import hs_pkg::*;
  import tb_model_pkg::*;

  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned GRANT_BOUND = 64;  // the specification's figure at every size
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
  logic [NUM_PORTS-1:0][L1_MSHRS-1:0]             waiting_r;
  logic [NUM_PORTS-1:0][L1_MSHRS-1:0][AGE_W-1:0]  wait_r;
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
        end else if (granted[port][mshr]) begin
          waiting_r[port][mshr] <= 1'b0;
        end else begin
          wait_r[port][mshr] <= wait_r[port][mshr] + 1'b1;
        end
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

    // every miss reaches its bank within the grant bound
    for (genvar mshr = 0; mshr < L1_MSHRS; mshr++) begin : g_mshr
      a_one_miss :
      assert property (@(posedge clk) disable iff (!rst_n)
        tb_top.dut.miss_valid[port] && 32'(tb_top.dut.miss[port].mshr) == mshr |-> !waiting_r[port][mshr]);
      a_grant_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
        waiting_r[port][mshr] |-> wait_r[port][mshr] < AGE_W'(GRANT_BOUND));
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
