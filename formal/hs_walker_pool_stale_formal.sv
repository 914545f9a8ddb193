// Stale-answer contract of the walker pool, proved on the pool alone.
module hs_walker_pool_stale_formal
  import hs_pkg::walk_req_t, hs_pkg::walk_done_t, hs_pkg::rd_req_t, hs_pkg::rd_beat_t;
  import hs_pkg::inv_t, hs_pkg::fence_t, hs_pkg::EPOCH_W, hs_pkg::PPN_W, hs_pkg::PA_W;
  import hs_pkg::TRACKER_W, hs_pkg::AXI_ID_W;
#(
    parameter  int unsigned NUM_WALKERS  = 2,
    parameter  int unsigned PWC_ENTRIES  = 4,
    parameter  int unsigned GTLB_ENTRIES = 4,
    parameter  bit          HELPERS      = 1'b1,  // invariants over the pool's registers
    localparam int unsigned VPN_BITS     = 27      // Sv39
) (
    input logic i_clk,

    // free inputs
    input logic                   i_walk_req_valid,
    input logic                   i_walk_req_other,  // walk of the other page
    input logic [1:0]             i_walk_req_entry,
    input logic                   i_rd_ready,
    input logic                   i_beat_valid,
    input logic                   i_beat_id,
    input logic                   i_leaf_new,        // a read in flight over the change sees the new leaf
    input logic                   i_write,           // the page's leaf changes
    input logic                   i_inv_valid,
    input logic                   i_inv_has_addr,
    input logic                   i_inv_addr_other,
    input logic                   i_inv_has_asid,
    input logic                   i_inv_asid,
    input logic                   i_watch,
    input logic [VPN_BITS-1:0]    i_page,            // symbolic page
    input logic [VPN_BITS-1:0]    i_other_page
);

  import hs_pkg::*;

  localparam logic [PPN_W-1:0] ROOT_FRAME = PPN_W'(16);
  localparam logic [PPN_W-1:0] MIDDLE_FRAME = PPN_W'(17);
  localparam logic [PPN_W-1:0] LAST_FRAME = PPN_W'(18);
  localparam logic [PPN_W-1:0] OLD_FRAME = PPN_W'(1);
  localparam logic [PPN_W-1:0] NEW_FRAME = PPN_W'(2);
  localparam logic [PPN_W-1:0] OTHER_FRAME = PPN_W'(3);
  localparam logic [7:0] POINTER_BITS = 8'h01;  // V
  localparam logic [7:0] LEAF_BITS = 8'hcf;  // V, R, W, X, A, D

  // RESET AND CONSTANTS
  logic                start_r = 1'b1;
  logic                rst_n;
  logic [VPN_BITS-1:0] page_r;
  logic [VPN_BITS-1:0] other_page_r;

  always @(posedge i_clk) begin
    start_r      <= 1'b0;
    page_r       <= i_page;
    other_page_r <= i_other_page;
  end

  assign rst_n = !start_r;

  always_comb begin
    assume (i_page[8:0] != i_other_page[8:0] && i_page[26:9] == i_other_page[26:9]);
    if (!start_r) assume (i_page == page_r && i_other_page == other_page_r);
  end

  // DUT
  `include "hs_walker_pool_dut.svh"

  assign dut_rst_n      = rst_n;
  assign walk_req_valid = i_walk_req_valid;
  assign rd_ready       = i_rd_ready;
  assign inv_valid      = i_inv_valid;

  // WALK REQUESTS
  // One Sv39 context (ASID 0, S mode) and two pages. A request is held until
  // taken.
  ctx_t      walk_ctx;
  logic      req_hold_r;
  walk_req_t req_q;

  always_comb begin
    walk_ctx         = '0;
    walk_ctx.s1_mode = MODE_SV39;
    walk_ctx.s1_root = ROOT_FRAME;
    walk_req         = '0;
    walk_req.entry   = TRACKER_W'(i_walk_req_entry);
    walk_req.vpn     = VPN_W'(i_walk_req_other ? other_page_r : page_r);
    walk_req.ctx     = walk_ctx;
  end

  always @(posedge i_clk) begin
    req_hold_r <= rst_n && i_walk_req_valid && !walk_req_ready;
    req_q      <= walk_req;
  end

  always_comb begin
    if (!rst_n) assume (!i_walk_req_valid);
    if (req_hold_r) assume (i_walk_req_valid && walk_req == req_q);
  end

  // PAGE TABLE
  // Both pages lie in one 2 MiB region, so they share the root, middle and
  // last-level tables and differ in the last index. Every other word is
  // zero. Only the page's leaf changes, once.
  logic written_r;

  always @(posedge i_clk) begin
    if (!rst_n) written_r <= 1'b0;
    else if (i_write) written_r <= 1'b1;
  end

  always_comb begin
    if (!rst_n || written_r) assume (!i_write);
  end

  function automatic logic [PA_W-1:0] pte_addr(logic [PPN_W-1:0] table_frame, logic [8:0] index);
    return {table_frame, index, 3'b000};
  endfunction

  // leaf_new chooses the page's leaf
  function automatic logic [63:0] pte_at(logic [PA_W-1:0] addr, logic leaf_new);
    if (addr == pte_addr(ROOT_FRAME, page_r[18+:9])) return {10'(0), MIDDLE_FRAME, 2'b00, POINTER_BITS};
    if (addr == pte_addr(MIDDLE_FRAME, page_r[9+:9])) return {10'(0), LAST_FRAME, 2'b00, POINTER_BITS};
    if (addr == pte_addr(LAST_FRAME, page_r[0+:9])) return {10'(0), leaf_new ? NEW_FRAME : OLD_FRAME, 2'b00, LEAF_BITS};
    if (addr == pte_addr(LAST_FRAME, other_page_r[0+:9])) return {10'(0), OTHER_FRAME, 2'b00, LEAF_BITS};
    return '0;
  endfunction

  // MEMORY
  // One read per walk context at a time, taken when ready. Beats of a read
  // come in order, any number of cycles later, and a line read brings eight.
  // A read issued after the change sees the new leaf, one answered before it
  // the old leaf, and one in flight over it either.
  logic [NUM_WALKERS-1:0]             open_r;
  logic [NUM_WALKERS-1:0][PA_W-1:0]   open_addr_r;
  logic [NUM_WALKERS-1:0]             open_line_r;
  logic [NUM_WALKERS-1:0][2:0]        open_count_r;
  logic [NUM_WALKERS-1:0]             open_new_r;  // issued after the change
  logic                               rd_fire;
  logic [PA_W-1:0]                    beat_addr;
  logic                               beat_leaf_new;

  assign rd_fire    = rd_valid && i_rd_ready;
  assign beat_valid = i_beat_valid;
  assign beat_addr  = open_addr_r[i_beat_id] | PA_W'({open_count_r[i_beat_id], 3'b000});
  assign beat_leaf_new = open_new_r[i_beat_id] || (written_r && i_leaf_new);

  always_comb begin
    beat       = '0;
    beat.id    = AXI_ID_W'(i_beat_id);
    beat.data  = pte_at(beat_addr, beat_leaf_new);
    beat.last  = !open_line_r[i_beat_id] || open_count_r[i_beat_id] == 3'd7;
    if (!rst_n) assume (!i_rd_ready);
    if (i_beat_valid) assume (rst_n && open_r[i_beat_id]);
  end

  always @(posedge i_clk) begin
    for (int id = 0; id < NUM_WALKERS; id++) begin
      if (!rst_n) begin
        open_r[id] <= 1'b0;
      end else if (rd_fire && rd.id == AXI_ID_W'(id)) begin
        open_r[id]       <= 1'b1;
        open_addr_r[id]  <= rd.line ? {rd.addr[PA_W-1:6], 6'b0} : rd.addr;
        open_line_r[id]  <= rd.line;
        open_count_r[id] <= '0;
        open_new_r[id]   <= written_r;
      end else if (i_beat_valid && i_beat_id == id) begin
        open_count_r[id] <= open_count_r[id] + 1'b1;
        if (beat.last) open_r[id] <= 1'b0;
      end
    end
  end

  // BROADCASTS
  // One outstanding until the pool acknowledges it, epochs stepping by one
  // from 1 after reset. Fences are SFENCE.VMA with or without the address of
  // either page and an ASID of 0 or 1.
  logic               owed_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic               covers_page;

  always @(posedge i_clk) begin
    if (!rst_n) begin
      owed_r  <= 1'b0;
      epoch_r <= '0;
    end else begin
      if (i_inv_valid) owed_r <= 1'b1;
      else if (inv_ack) owed_r <= 1'b0;
      if (i_inv_valid) epoch_r <= epoch_r + 1'b1;
    end
  end

  always_comb begin
    inv                = '0;
    inv.epoch          = epoch_r + 1'b1;
    inv.fence.kind     = FENCE_SFENCE_VMA;
    inv.fence.has_addr = i_inv_has_addr;
    inv.fence.addr     = {25'(0), i_inv_addr_other ? other_page_r : page_r, 12'(0)};
    inv.fence.has_asid = i_inv_has_asid;
    inv.fence.asid     = ASID_W'(i_inv_asid);
    if (!rst_n || owed_r) assume (!i_inv_valid);
  end

  assign covers_page = (!i_inv_has_addr || !i_inv_addr_other) && (!i_inv_has_asid || !i_inv_asid);

  // WATCHED BROADCAST
  // The solver picks one broadcast after the change that covers the page.
  logic watch_now;
  logic watched_r;

  assign watch_now = i_watch && i_inv_valid && covers_page && written_r && !watched_r;

  always @(posedge i_clk) begin
    if (!rst_n) watched_r <= 1'b0;
    else if (watch_now) watched_r <= 1'b1;
  end

  // PROPERTIES
  // A walk-done carries the last broadcast's epoch, and from the cycle after
  // the watched broadcast none has the old leaf.
  logic done_old;

  assign done_old = walk_done.result.fault == FAULT_NONE && walk_done.result.xlate.ppn == OLD_FRAME;

  always @(posedge i_clk) begin
    if (rst_n && walk_done_valid) begin
      a_done_epoch : assert (walk_done.epoch == epoch_r);
      if (watched_r) a_done_new : assert (!done_old);
    end
  end

  // HELPER INVARIANTS
  // The old leaf can sit only in a read issued before the change, in the
  // beat register of a context that reads the last level, or in the step
  // pipeline. Wherever it sits after the watched broadcast, its context is
  // marked overtaken or has the fence pending, so its step is walked again.
  import hs_walk_pkg::*;

  localparam logic [63:0] OLD_PTE = {10'(0), OLD_FRAME, 2'b00, LEAF_BITS};

  logic [PA_W-1:0]        leaf_addr;
  logic [NUM_WALKERS-1:0] marked;
  logic [NUM_WALKERS-1:0] risk;

  assign leaf_addr = pte_addr(LAST_FRAME, page_r[0+:9]);

  logic [NUM_WALKERS-1:0] fresh_r;  // the beat register holds a PTE of the read in flight

  for (genvar k = 0; k < NUM_WALKERS; k++) begin : g_fresh
    always @(posedge i_clk) begin
      if (!rst_n || (rd_fire && rd.id == AXI_ID_W'(k)) || u_dut.g_context[k].wb_here || u_dut.g_context[k].dispatch_here
          || !(u_dut.status_nxt[k] inside {STATUS_WAIT, STATUS_READY, STATUS_PIPE})) fresh_r[k] <= 1'b0;
      else if (i_beat_valid && i_beat_id == k && u_dut.g_context[k].slot_beat
               && u_dut.status_r[k] == STATUS_WAIT) fresh_r[k] <= 1'b1;
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_WALKERS; k++) begin
      marked[k] = u_dut.overtaken_r[k] || u_dut.pend_any_r[k] || u_dut.pend_asid_r[k]
                  || u_dut.pend_space_r[k];
      risk[k]   = open_r[k] && !open_new_r[k]
          && (open_line_r[k] ? open_addr_r[k][PA_W-1:6] == leaf_addr[PA_W-1:6] : open_addr_r[k] == leaf_addr);
      if ((u_dut.status_r[k] == STATUS_WAIT || u_dut.status_r[k] == STATUS_READY || u_dut.status_r[k] == STATUS_PIPE)
          && u_dut.state_r[k].phase == PHASE_S1 && u_dut.beat_r[k].data == OLD_PTE && fresh_r[k]
          && !u_dut.from_cache_r[k]) begin
        risk[k] = 1'b1;
      end
    end
    if (u_dut.check_valid_r && u_dut.check_beat_r.data == OLD_PTE && u_dut.check_state_r.phase == PHASE_S1) begin
      risk[u_dut.check_index_r] = 1'b1;
    end
    if (u_dut.look_valid_r && u_dut.look_step_r.finish && u_dut.look_step_r.result.fault == FAULT_NONE
        && u_dut.look_step_r.result.xlate.ppn == OLD_FRAME) begin
      risk[u_dut.look_index_r] = 1'b1;
    end
    if (u_dut.wb_valid_r && u_dut.wb_step_r.finish && u_dut.wb_step_r.result.fault == FAULT_NONE
        && u_dut.wb_step_r.result.xlate.ppn == OLD_FRAME) begin
      risk[u_dut.wb_index_r] = 1'b1;
    end
  end

  function automatic logic [PA_W-1:0] expected_addr(logic [VPN_W-1:0] vpn, level_e level);
    case (level)
      LEVEL_1G: return pte_addr(ROOT_FRAME, vpn[18+:9]);
      LEVEL_2M: return pte_addr(MIDDLE_FRAME, vpn[9+:9]);
      default:  return pte_addr(LAST_FRAME, vpn[0+:9]);
    endcase
  endfunction

  // The walk cache keeps pointer PPNs only. Every slot it holds, every word
  // on its way in and every line being filled agree with the page table.
  localparam int unsigned LINES = PWC_ENTRIES;

  function automatic logic [PA_W-1:0] line_word(logic [LINE_ADDR_W-1:0] line, logic [SLOT_W-1:0] slot);
    return PA_W'({line, slot, 3'b000});
  endfunction

  function automatic logic [PPN_W-1:0] pointer_at(logic [PA_W-1:0] addr);
    logic [63:0] pte;
    pte = pte_at(addr, 1'b0);
    return pte[10+:PPN_W];
  endfunction

  localparam int unsigned SLOTS_PER_LINE = 1 << SLOT_W;

  logic [LINES-1:0][SLOTS_PER_LINE-1:0][PPN_W:0] pwc_word;

  for (genvar slot = 0; slot < SLOTS_PER_LINE; slot++) begin : g_pwc_slot
    for (genvar line = 0; line < LINES; line++) begin : g_pwc_line
      assign pwc_word[line][slot] = u_dut.u_pwc.g_ram[slot].u_ram.g_flops.mem_r[line];
    end
  end

  if (HELPERS) begin : g_pwc_helpers
    always @(posedge i_clk) begin
      if (rst_n) begin
        for (int line = 0; line < LINES; line++) begin
          if (u_dut.u_pwc.valid_r[line] || u_dut.u_pwc.filling_r[line]) begin
            for (int slot = 0; slot < SLOTS_PER_LINE; slot++) begin
              if (u_dut.u_pwc.slot_valid_r[line][slot]) begin
                assert (pwc_word[line][slot] == {1'b0, pointer_at(line_word(u_dut.u_pwc.key_r[line].line, SLOT_W'(slot)))});
                assert (pte_at(line_word(u_dut.u_pwc.key_r[line].line, SLOT_W'(slot)), 1'b0) != '0);
              end
            end
          end
        end
        if (u_dut.u_pwc.write_valid_r) begin
          assert (u_dut.u_pwc.write_pte_r
                  == pte_at(line_word(u_dut.u_pwc.key_r[u_dut.u_pwc.write_line_r].line, u_dut.u_pwc.write_slot_r), 1'b0));
        end
        if (u_dut.fill_beat_valid_r) begin
          assert (u_dut.fill_beat_pte_r
                  == pte_at(line_word(u_dut.u_pwc.key_r[u_dut.fill_line_r[u_dut.fill_beat_index_r]].line,
                                      u_dut.fill_beat_count_r), 1'b0));
        end
        for (int k = 0; k < NUM_WALKERS; k++) begin
          if (open_r[k] && open_line_r[k]) assert (32'(open_count_r[k]) == 32'(u_dut.beat_count_r[k]));
          if (open_r[k] && !open_line_r[k]) assert (open_count_r[k] == '0 && u_dut.beat_count_r[k] == '0);
          if (open_r[k]) assert (u_dut.fill_ok_r[k]);
        end
      end
    end
  end

  // The step pipeline's and walk cache's invariants are shared with the
  // contract harness.
  logic inv_on;

  assign inv_on = rst_n && HELPERS;

  `include "hs_walker_pool_inv.svh"

  if (HELPERS) begin : g_helpers
    always @(posedge i_clk) begin
      if (rst_n) begin
        assert (epoch_r == u_dut.epoch_r);
        assert (owed_r == u_dut.inv_ack_r);
        if (watched_r) assert (written_r);
        if (u_dut.done_valid_r && watched_r) begin
          assert (u_dut.done_r.result.xlate.ppn != OLD_FRAME || u_dut.done_r.result.fault != FAULT_NONE);
        end
        for (int k = 0; k < NUM_WALKERS; k++) begin
          if (watched_r && risk[k]) assert (marked[k]);
          if (open_r[k]) assert (u_dut.status_r[k] == STATUS_WAIT);
          if (fresh_r[k]) begin
            assert (u_dut.status_r[k] inside {STATUS_WAIT, STATUS_READY, STATUS_PIPE});
            assert (!(u_dut.rd_valid_r && u_dut.rd_r.id == AXI_ID_W'(k)));
          end
          if (u_dut.status_r[k] != STATUS_IDLE) begin
            assert (u_dut.state_r[k].ctx == ctx_normalize(walk_ctx));
            assert (u_dut.state_r[k].vpn == VPN_W'(page_r) || u_dut.state_r[k].vpn == VPN_W'(other_page_r));
            assert (u_dut.state_r[k].phase inside {PHASE_START, PHASE_S1} && !u_dut.state_r[k].g_final);
            assert (!u_dut.state_r[k].s1_leaf && !u_dut.state_r[k].is_global);
            assert (u_dut.state_r[k].s1_level <= LEVEL_1G);
            if (u_dut.state_r[k].phase == PHASE_S1) begin
              assert (u_dut.state_r[k].s1_addr == GPA_W'(expected_addr(u_dut.state_r[k].vpn, u_dut.state_r[k].s1_level)));
              assert (u_dut.state_r[k].rd_addr == expected_addr(u_dut.state_r[k].vpn, u_dut.state_r[k].s1_level));
            end
          end
          if (u_dut.cache_valid_r2 && u_dut.cache_index_r2 == k) begin
            assert (u_dut.cache_pte == pte_at(u_dut.state_r[k].rd_addr, 1'b0));
          end
          if ((u_dut.status_r[k] == STATUS_READY || u_dut.status_r[k] == STATUS_PIPE)
              && u_dut.state_r[k].phase == PHASE_S1 && !(u_dut.cache_valid_r2 && u_dut.cache_index_r2 == k)) begin
            if (!u_dut.from_cache_r[k]) assert (fresh_r[k]);
            assert (u_dut.beat_r[k].data == pte_at(u_dut.state_r[k].rd_addr, 1'b0)
                    || u_dut.beat_r[k].data == pte_at(u_dut.state_r[k].rd_addr, 1'b1));
            assert (!u_dut.beat_r[k].error);
          end
          if (fresh_r[k]) begin
            assert (u_dut.state_r[k].phase == PHASE_S1 && !u_dut.from_cache_r[k]);
            assert (u_dut.beat_r[k].data == pte_at(u_dut.state_r[k].rd_addr, 1'b0)
                    || u_dut.beat_r[k].data == pte_at(u_dut.state_r[k].rd_addr, 1'b1));
          end
          if (u_dut.status_r[k] == STATUS_WAIT && u_dut.beat_count_r[k] != '0) assert (!u_dut.beat_r[k].error);
          if (u_dut.rd_valid_r && u_dut.rd_r.id == AXI_ID_W'(k)) begin
            assert (u_dut.rd_r.addr == (u_dut.rd_r.line ? {u_dut.state_r[k].rd_addr[PA_W-1:6], 6'b0}
                                                        : u_dut.state_r[k].rd_addr));
            assert (u_dut.rd_r.line == u_dut.rd_line_r[k]);
            assert (u_dut.beat_count_r[k] == '0 && u_dut.fill_ok_r[k]);
          end
          if (open_r[k]) assert (open_line_r[k] == u_dut.rd_line_r[k]);
          if (open_r[k]) assert (fresh_r[k] == (open_line_r[k] && open_count_r[k] > u_dut.state_r[k].rd_addr[5:3]));
          if (open_r[k]) begin
            assert (open_addr_r[k] == (open_line_r[k] ? {u_dut.state_r[k].rd_addr[PA_W-1:6], 6'b0} : u_dut.state_r[k].rd_addr));
            assert (u_dut.state_r[k].phase == PHASE_S1);
          end
          if (u_dut.status_r[k] == STATUS_WAIT) begin
            assert (open_r[k] != (u_dut.rd_valid_r && u_dut.rd_r.id == AXI_ID_W'(k)));
          end
        end
        if (u_dut.rd_valid_r) assert (u_dut.rd_r.id < NUM_WALKERS);
        if (u_dut.rd_valid_r) assert (u_dut.status_r[u_dut.rd_r.id[0]] == STATUS_WAIT && !open_r[u_dut.rd_r.id[0]]);
        if (u_dut.check_valid_r) begin
          if (!u_dut.check_from_cache_r) assert (u_dut.check_beat_r == u_dut.beat_r[u_dut.check_index_r]);
          if (u_dut.check_state_r.phase == PHASE_S1) begin
            assert (!u_dut.check_beat_r.error);
            assert (u_dut.check_beat_r.data == pte_at(u_dut.check_state_r.rd_addr, 1'b0)
                    || u_dut.check_beat_r.data == pte_at(u_dut.check_state_r.rd_addr, 1'b1));
          end
          assert (u_dut.check_from_cache_r == u_dut.from_cache_r[u_dut.check_index_r]);
        end
        // a finished step's frame belongs to its page, a read goes to its table
        for (int stage = 0; stage < 2; stage++) begin
          if (stage_valid[stage]) begin
            if (stage_step[stage].finish && stage_step[stage].result.fault == FAULT_NONE) begin
              if (stage_step[stage].result.xlate.ppn inside {OLD_FRAME, NEW_FRAME}) assert (stage_state[stage].vpn == VPN_W'(page_r));
              else assert (stage_step[stage].result.xlate.ppn == OTHER_FRAME && stage_state[stage].vpn == VPN_W'(other_page_r));
            end
            if (!stage_step[stage].finish) begin
              assert (stage_step[stage].state.s1_addr
                      == GPA_W'(expected_addr(stage_step[stage].state.vpn, stage_step[stage].state.s1_level)));
              assert (stage_step[stage].state.rd_addr
                      == expected_addr(stage_step[stage].state.vpn, stage_step[stage].state.s1_level));
            end
          end
        end
        if (u_dut.cache_valid_r1 && u_dut.status_r[u_dut.cache_index_r1] == STATUS_CACHE) begin
          assert (pwc_word[u_dut.u_pwc.read_line_r][u_dut.u_pwc.read_slot_r]
                  == {1'b0, pointer_at(u_dut.state_r[u_dut.cache_index_r1].rd_addr)});
        end
      end
    end
  end

  // COVER
  always @(posedge i_clk) begin
    if (rst_n) begin
      c_old_done : cover (walk_done_valid && done_old);
      c_new_done_after : cover (watched_r && walk_done_valid && walk_done.result.xlate.ppn == NEW_FRAME);
    end
  end

`ifndef SYNTHESIS
  p_done_epoch :
  assert property (@(posedge i_clk) disable iff (!rst_n) walk_done_valid |-> walk_done.epoch == epoch_r);
  p_done_new :
  assert property (@(posedge i_clk) disable iff (!rst_n) walk_done_valid && watched_r |-> !done_old);
`endif

endmodule
