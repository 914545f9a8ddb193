// Top-level testbench of hs_tlb: agents, memory, far end, scoreboard and tests.
module tb_top;
  import hs_pkg::*;
  import tb_mem_pkg::*;
  import tb_model_pkg::*;
  import tb_env_pkg::*;

  `include "tb_top_nets.svh"

  hs_tlb dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_lookup_valid  (lookup_valid),
    .o_lookup_ready  (lookup_ready),
    .i_lookup        (lookup),
    .o_answer_valid  (answer_valid),
    .o_answer        (answer),
    .i_fence_valid   (fence_valid),
    .i_fence         (fence),
    .o_fence_done    (fence_done),
    .i_xc_enable     (xc_enable),
    .o_xc_req_valid  (xc_req_valid_out),
    .o_xc_req        (xc_req_out),
    .i_xc_ack_valid  (xc_ack_valid_in),
    .i_xc_ack        (xc_ack_in),
    .i_xc_req_valid  (xc_req_valid_in),
    .i_xc_req        (xc_req_in),
    .o_xc_ack_valid  (xc_ack_valid_out),
    .o_xc_ack        (xc_ack_out),
    .o_axi_arvalid   (axi_arvalid),
    .i_axi_arready   (axi_arready),
    .o_axi_arid      (axi_arid),
    .o_axi_araddr    (axi_araddr),
    .o_axi_arlen     (axi_arlen),
    .o_axi_arsize    (axi_arsize),
    .o_axi_arburst   (axi_arburst),
    .o_axi_arcache   (axi_arcache),
    .o_axi_arprot    (axi_arprot),
    .i_axi_rvalid    (axi_rvalid),
    .o_axi_rready    (axi_rready),
    .i_axi_rid       (axi_rid),
    .i_axi_rdata     (axi_rdata),
    .i_axi_rresp     (axi_rresp),
    .i_axi_rlast     (axi_rlast)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ENVIRONMENT
  tb_memory        mem;
  tb_scoreboard    sb;
  tb_traffic       traffic;
  tb_world         world;
  tb_axi_slave     axi;
  tb_xc_far_end    far;
  tb_lookup_agent  agents[NUM_PORTS];
  tb_fence_agent   fencers[NUM_CORES];
  tb_miss_monitor  misses;
  bit              far_rst_n;  // reset of the far end alone

  longint unsigned cycle;
  longint unsigned last_reset_cycle;
  longint unsigned watchdog_cycles;
  longint unsigned no_answer_cycles;
  bit              window_open;
  bit              grant_target_window;  // the Targets table's load runs, so the 64-cycle grant bound applies
  int              window_ar_count;
  bit              expect_xc_resync;
  int              reset_count;
  int              first_cycle_lookups;  // resets followed by a lookup in the first cycle
  string           test_name;
  longint unsigned last_latency[NUM_PORTS];
  longint unsigned last_accept[NUM_PORTS];

  // CYCLE STEP
  // Everything is sampled as it was before the edge and driven with
  // nonblocking assignments, so the order against the design is fixed.
  always @(posedge clk) begin
    cycle++;
    mem.now = cycle;
    if (cycle > watchdog_cycles) $fatal(1, "watchdog: test %s passed cycle %0d", test_name, cycle);
    // The far end has acknowledged a request once the acknowledge reaches the block
    if (xc_ack_valid_in) begin
      if (!rst_n) begin
        far.acks_in_reset++;
      end else begin
        far.acks_in_run++;
        if (!far.ack_source.request.resync && far.ack_source.generation == reset_count) begin
          xc_acked_t done;
          done.fence = far.ack_source.request.fence;
          done.take_cycle = far.ack_source.take_cycle;
          far.acked.push_back(done);
        end
      end
    end

    if (!rst_n) begin
      sb.check(lookup_ready == '0 && answer_valid == '0 && fence_done == '0 &&
               !xc_req_valid_out && !xc_ack_valid_out && !axi_arvalid && !axi_rready,
               $sformatf("cycle %0d: a port is not quiet in reset (ready %h answer %h fence %h xc %b%b ar %b r %b)",
                         cycle, lookup_ready, answer_valid, fence_done, xc_req_valid_out,
                         xc_ack_valid_out, axi_arvalid, axi_rready));
      last_reset_cycle = cycle;
      sb.abandon();
      foreach (agents[p]) agents[p].abandon();
      axi.abandon();
      far.abandon_acked();
      misses.abandon();
      expect_xc_resync = 1;
      step_far_end_acks();
      far.last_valid = 1'b0;
    end else begin
      step_checks();
      step_misses();
      step_lookups();
      step_fences();
      step_far_end();
      step_axi();
    end
    drive();
  end

  function automatic void step_checks();
    if ($isunknown({lookup_ready, answer_valid, fence_done, xc_req_valid_out, xc_ack_valid_out,
                    axi_arvalid, axi_rready}))
      sb.fail($sformatf("cycle %0d: unknown value on a valid or ready output", cycle));
    if (!axi_rready) sb.fail($sformatf("cycle %0d: o_axi_rready low outside reset", cycle));
    if (cycle == last_reset_cycle + 2) begin
      sb.check(lookup_ready == '1,
               $sformatf("cycle %0d: first cycle after reset, o_lookup_ready %h", cycle, lookup_ready));
      if (lookup_valid != '0) first_cycle_lookups++;
    end
    if (sb.oldest(cycle) > no_answer_cycles) begin
      sb.report_missing(cycle);
      $fatal(1, "lookup unanswered for %0d cycles", no_answer_cycles);
    end
  endfunction

  // Misses at the scheduler's miss port, its bank lookups and the fills at the L1s
  // A synthesized netlist has no unit ports to probe, so its runs leave the
  // miss monitor and the whole-block properties out.
  function automatic void step_misses();
`ifndef GATE_NETLIST
    for (int p = 0; p < NUM_PORTS; p++)
      if (dut.u_sched.i_miss_valid[p]) misses.enter(p, int'(dut.u_sched.i_miss[p].mshr), cycle);
    for (int b = 0; b < NUM_BANKS; b++)
      if (dut.u_sched.o_lookup_valid[b])
        misses.grant(int'(dut.u_sched.o_lookup[b].port), int'(dut.u_sched.o_lookup[b].miss.mshr), cycle,
                     GRANT_BOUND);
    for (int p = 0; p < NUM_PORTS; p++)
      if (dut.u_resp_net.o_fill_valid[p]) misses.fill(p, int'(dut.u_resp_net.o_fill[p].mshr), cycle);
`endif
  endfunction

  function automatic void step_lookups();
    longint unsigned keys[NUM_PORTS];
    bit accepted[NUM_PORTS];
    foreach (agents[p]) begin
      accepted[p] = 0;
      if (lookup_valid[p] && lookup_ready[p]) begin
        sb.accept(p, lookup[p], cycle);
        last_accept[p] = cycle;
        agents[p].accepted(cycle);
        accepted[p] = 1;
        keys[p] = page_key(lookup[p].ctx, lookup[p].vaddr);
      end
    end

    // Same page and context on two ports in one cycle
    for (int p = 0; p < NUM_PORTS; p++)
      for (int q = 0; q < NUM_PORTS; q++)
        if (p != q && accepted[p] && accepted[q] && keys[p] == keys[q])
          sb.mark_pair(p, lookup[p].tag, lookup[q].access);

    foreach (agents[p]) begin
      if (answer_valid[p]) begin
        last_latency[p] = longint'(sb.answer(p, answer[p], cycle, window_open));
        agents[p].answered(answer[p].tag);
      end
    end
  endfunction

  function automatic void step_fences();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (fence_done[c]) begin
        if (!fencers[c].active || !fence_valid[c]) begin
          sb.fail($sformatf("cycle %0d: o_fence_done[%0d] with no fence outstanding", cycle, c));
        end else begin
          int found;
          void'(mem.retire(fencers[c].current, fencers[c].issue_cycle, cycle));
          sb.coverage.sample_fence(fencers[c].current, 0);
          fencers[c].latencies.push_back(cycle - fencers[c].issue_cycle);
          fencers[c].done_cycles.push_back(cycle);
          fencers[c].completed++;
          fencers[c].active = 0;
          fencers[c].cooldown = 1;
          if (xc_enable) begin
            found = -1;
            // Only a request taken after the fence was raised and since the last reset counts
            foreach (far.acked[i])
              if (found < 0 && same_fence(far.acked[i].fence, fencers[c].current) &&
                  far.acked[i].take_cycle >= fencers[c].issue_cycle)
                found = i;
            if (found < 0)
              sb.fail($sformatf("cycle %0d: core %0d fence done before the far end acknowledged it",
                                cycle, c));
            else begin
              far.acked.delete(found);
              sb.pass();
            end
          end else begin
            sb.pass();
          end
        end
      end
    end
  endfunction

  // Acknowledges leave in order and cross the link, whether or not the
  // block is in reset
  function automatic void step_far_end_acks();
    if (!far_rst_n) begin
      if (far.req_valid) $fatal(1, "far end reset with an incoming request held is not modelled");
      far.reset();
    end else if (!far.hold && far.taken.size() != 0 && far.taken[0].due_cycle <= cycle + 1) begin
      xc_link_t item;
      item.source = far.taken.pop_front();
      item.arrive_cycle = cycle + 1 + longint'(far.link_delay);
      far.link.push_back(item);
      far.acks_launched++;
    end
    far.ack_valid = 0;
    if (far.link.size() != 0 && far.link[0].arrive_cycle <= cycle + 1) begin
      xc_link_t head;
      head = far.link.pop_front();
      far.ack_valid = 1;
      far.ack.toggle = head.source.request.toggle;
      far.ack.resync = head.source.request.resync;
      far.ack_source = head.source;
    end
  endfunction

  // Operands a fence does not use may travel with any value
  function automatic bit same_fence(fence_t a, fence_t b);
    if (a.kind != b.kind || a.has_addr != b.has_addr || a.has_asid != b.has_asid ||
        a.has_vmid != b.has_vmid) return 0;
    if (a.has_addr && a.addr != b.addr) return 0;
    if (a.has_asid && a.asid != b.asid) return 0;
    if (a.has_vmid && a.vmid != b.vmid) return 0;
    return 1;
  endfunction

  function automatic void step_far_end();
    // Outgoing requests
    step_far_end_acks();
    if (far_rst_n && xc_req_valid_out && !far.last_valid) begin
      xc_taken_t item;
      if (!xc_enable) sb.fail($sformatf("cycle %0d: cross-cluster request with the port disabled", cycle));
      item.request = xc_req_out;
      item.due_cycle = cycle + longint'(far.ack_delay);
      item.take_cycle = cycle;
      item.generation = reset_count;
      far.taken.push_back(item);
      far.requests_seen++;
      far.last_toggle = xc_req_out.toggle;
      if (xc_req_out.resync) begin
        far.resyncs_seen++;
        far.resync_cycle = cycle;
      end else begin
        far.fences_seen++;
      end
      if (expect_xc_resync)
        sb.check(xc_req_out.resync,
                 $sformatf("cycle %0d: first cross-cluster request after reset is not a resync", cycle));
      expect_xc_resync = 0;
    end
    far.last_valid = far_rst_n && xc_req_valid_out;

    // Incoming requests
    far.req_rest = 0;
    if (xc_ack_valid_out) begin
      if (far.req_valid && xc_ack_out.toggle == far.req.toggle && xc_ack_out.resync == far.req.resync) begin
        far.req_valid = 0;
        far.req_rest = 1;
        sb.coverage.sample_fence(far.req.fence, 1);
        far.incoming_done++;
        sb.pass();
      end else begin
        sb.fail($sformatf("cycle %0d: cross-cluster acknowledge %b%b matches no request", cycle,
                          xc_ack_out.resync, xc_ack_out.toggle));
      end
    end
    if (!far.req_valid && !far.req_rest) begin
      fence_t item;
      if (far.to_send.try_get(item) > 0) begin
        far.req_valid = 1;
        far.req.fence = item;
        far.req.resync = 0;
        far.req.toggle = far.next_toggle;
        far.next_toggle = !far.next_toggle;
      end
    end
  endfunction

  function automatic void step_axi();
    if (axi_arvalid && axi.ar_ready) begin
      axi_read_t read;
      sb.check(axi_arsize == 3'd3 && axi_arburst == 2'd1 && axi_arcache == 4'hF && axi_arprot == 3'b001 &&
               ((axi_arlen == 8'd0 && axi_araddr[2:0] == 0) || (axi_arlen == 8'd7 && axi_araddr[5:0] == 0)),
               $sformatf("cycle %0d: AR id %0d addr %h len %0d size %0d burst %0d cache %h prot %0d",
                         cycle, axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst,
                         axi_arcache, axi_arprot));
      if (axi.id_busy[axi_arid])
        sb.fail($sformatf("cycle %0d: second read on AXI ID %0d", cycle, axi_arid));
      read.id = axi_arid;
      read.addr = axi_araddr;
      read.beats = int'(axi_arlen) + 1;
      read.sent = 0;
      read.issue_cycle = cycle;
      read.ready_cycle = cycle + longint'(axi.latency) + longint'($urandom_range(axi.jitter));
      axi.reads.push_back(read);
      axi.id_busy[axi_arid] = 1;
      axi.ar_count++;
      axi.issued[axi_araddr[55:3]] = cycle;
      if (axi_arlen != 0) axi.line_reads++;
      if (window_open) window_ar_count++;
    end
    if (axi.r_valid && axi_rready) begin
      axi.delivered[(axi.reads[axi.r_index].addr + 56'(axi.reads[axi.r_index].sent) * 8) >> 3] = cycle;
      axi.beat_count++;
      if (axi.r_resp != RESP_OKAY) axi.error_beats++;
      axi.reads[axi.r_index].sent++;
      if (axi.reads[axi.r_index].sent == axi.reads[axi.r_index].beats) begin
        axi_done_t done;
        done.addr = axi.reads[axi.r_index].addr;
        done.issue_cycle = axi.reads[axi.r_index].issue_cycle;
        done.done_cycle = cycle;
        axi.finished.push_back(done);
        axi.id_busy[axi.reads[axi.r_index].id] = 0;
        axi.reads.delete(axi.r_index);
      end
      axi.r_valid = 0;
    end
  endfunction

  function automatic void choose_beat();
    int candidates[$];
    if (axi.r_valid) return;
    foreach (axi.reads[i]) if (axi.reads[i].ready_cycle <= cycle + 1) candidates.push_back(i);
    if (candidates.size() == 0 || $urandom_range(99) >= axi.r_valid_percent) return;
    axi.r_index = axi.out_of_order ? candidates[$urandom_range(candidates.size() - 1)] : candidates[0];
    begin
      axi_read_t read;
      bit [55:0] addr;
      read = axi.reads[axi.r_index];
      addr = read.addr + 56'(read.sent) * 8;
      axi.r_valid = 1;
      axi.r_id = read.id;
      axi.r_data = mem.read(addr);
      axi.r_resp = mem.resp(addr);
      axi.r_last = read.sent == read.beats - 1;
    end
  endfunction

  // Inputs for the next cycle
  task automatic drive();
    for (int p = 0; p < NUM_PORTS; p++) begin
      lookup_valid[p] <= agents[p].drive();
      lookup[p] <= agents[p].current;
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      bit active;
      active = fencers[c].drive();
      if (active && !fence_valid[c]) fencers[c].issue_cycle = cycle + 1;
      fence_valid[c] <= active;
      fence[c] <= fencers[c].current;
    end
    xc_ack_valid_in <= far.ack_valid;
    xc_ack_in <= far.ack;
    xc_req_valid_in <= far.req_valid && far_rst_n;
    xc_req_in <= far.req;
    if (rst_n) begin
      axi.ar_ready = $urandom_range(99) < axi.ar_ready_percent;
      choose_beat();
    end
    axi_arready <= axi.ar_ready;
    axi_rvalid <= axi.r_valid;
    axi_rid <= axi.r_id;
    axi_rdata <= axi.r_data;
    axi_rresp <= axi.r_resp;
    axi_rlast <= axi.r_last;
  endtask

`ifndef GATE_NETLIST
  tb_top_props u_props ();
`endif

`include "tb_top_tests.svh"
`include "tb_top_l1_tests.svh"
`include "tb_top_progress_tests.svh"
`include "tb_top_fault_tests.svh"
`include "tb_top_frame_tests.svh"
`include "tb_top_bound_tests.svh"
`include "tb_top_perm_tests.svh"
`include "tb_top_place_tests.svh"
`include "tb_top_answer_fence_tests.svh"
`include "tb_top_join_tests.svh"

endmodule
