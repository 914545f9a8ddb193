// Formal harness of the walker pool against a fixed Sv39 page table.
module hs_walker_pool_formal
  import hs_pkg::*;
#(
    parameter  int unsigned NUM_WALKERS  = 2,
    parameter  int unsigned PWC_ENTRIES  = 4,
    parameter  int unsigned GTLB_ENTRIES = 4,
    parameter  int unsigned ENTRIES      = 2,   // tracker entries that may walk
    parameter  bit          BROADCASTS   = 1'b1,
    parameter  bit          STALLS       = 1'b1,  // the memory may hold back an address or a beat
    parameter  bit          VALUE_CHECKS = 1'b1,  // check the walk's result, not only that it ends once
    parameter  int unsigned REACH        = 0,  // 1 or 2: a cover point as an assertion, for a bounded search
    localparam int unsigned ENTRY_BITS   = 1,
    localparam int unsigned INDEX_BITS   = 3   // bit 0 of each Sv39 VPN field
) (
    input logic i_clk,
    input logic i_rst_n,

    // free inputs
    input logic                  i_req_valid,
    input logic [ENTRY_BITS-1:0] i_req_entry,
    input logic [INDEX_BITS-1:0] i_req_vpn,
    input logic                  i_rd_ready,
    input logic                  i_beat_go,
    input logic                  i_inv_valid,
    input logic                  i_inv_has_addr,
    input logic                  i_inv_has_asid,
    input logic [INDEX_BITS-1:0] i_inv_vpn
);

  localparam logic [PPN_W-1:0] ROOT = PPN_W'('h100);
  localparam logic [PPN_W-1:0] TABLE_1 = PPN_W'('h101);
  localparam logic [PPN_W-1:0] TABLE_0 = PPN_W'('h102);
  localparam logic [PPN_W-1:0] FRAME_0 = PPN_W'('h001);
  localparam logic [PPN_W-1:0] FRAME_1 = PPN_W'('h003);
  localparam logic [9:0] LEAF_FLAGS = 10'h0CF;  // D, A, X, W, R and V
  localparam logic [9:0] TABLE_FLAGS = 10'h001;

  // PAGE TABLE
  // One table chain from the root. Pages 0 and 1 have leaves, and every
  // other word reads as zero, so every other page faults at some level.
  function automatic logic [63:0] pte(logic [PPN_W-1:0] ppn, logic [9:0] flags);
    return {10'd0, ppn, flags};
  endfunction

  function automatic logic [63:0] memory(logic [PA_W-1:0] addr);
    if (addr == {ROOT, 12'd0}) return pte(TABLE_1, TABLE_FLAGS);
    if (addr == {TABLE_1, 12'd0}) return pte(TABLE_0, TABLE_FLAGS);
    if (addr == {TABLE_0, 12'd0}) return pte(FRAME_0, LEAF_FLAGS);
    if (addr == {TABLE_0, 12'd8}) return pte(FRAME_1, LEAF_FLAGS);
    return 64'd0;
  endfunction

  // Reference walk of the same table, by the privileged specification.
  function automatic walk_result_t reference(logic [INDEX_BITS-1:0] vpn);
    walk_result_t result;
    result = '0;
    if (vpn[2:1] != '0) begin
      result.fault       = FAULT_PAGE;
      result.fault_level = vpn[2] ? LEVEL_1G : LEVEL_2M;
    end else begin
      result.xlate.level       = LEVEL_4K;
      result.xlate.guest_level = LEVEL_4K;
      result.xlate.ppn         = vpn[0] ? FRAME_1 : FRAME_0;
      result.xlate.s1_perm     = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0};
      result.xlate.g_perm      = '1;
    end
    return result;
  endfunction

  // The page's bits are bit 0 of VPN[0], VPN[1] and VPN[2], so a walk may
  // miss at every level, and the other VPN bits are zero.
  function automatic logic [VPN_W-1:0] full_vpn(logic [INDEX_BITS-1:0] vpn);
    logic [VPN_W-1:0] result;
    result                  = '0;
    result[0]               = vpn[0];
    result[LEVEL_VPN_W]     = vpn[1];
    result[2 * LEVEL_VPN_W] = vpn[2];
    return result;
  endfunction

  logic start_r = 1'b1;

  always @(posedge i_clk) start_r <= 1'b0;

  always_comb begin
    if (start_r) assume (!i_rst_n);
    else assume (i_rst_n);
  end

  // DUT
  `include "hs_walker_pool_dut.svh"

  assign dut_rst_n      = i_rst_n;
  assign walk_req_valid = i_req_valid;
  assign inv_valid      = i_inv_valid;

  // WALK REQUESTS
  // One Sv39 context with ASID 0. A request is held until taken and names a
  // tracker entry that has no walk running.
  logic [   ENTRIES-1:0]                 busy_r;
  logic [   ENTRIES-1:0][INDEX_BITS-1:0] vpn_r;
  logic                                  hold_q;
  logic [ENTRY_BITS-1:0]                 entry_q;
  logic [INDEX_BITS-1:0]                 vpn_q;
  logic                                  take;

  always_comb begin
    walk_req             = '0;
    walk_req.entry       = TRACKER_W'(i_req_entry);
    walk_req.vpn         = full_vpn(i_req_vpn);
    walk_req.ctx.s1_mode = MODE_SV39;
    walk_req.ctx.s1_root = ROOT;
    if (hold_q) assume (i_req_valid && i_req_entry == entry_q && i_req_vpn == vpn_q);
    if (i_req_valid) assume (32'(i_req_entry) < ENTRIES && !busy_r[i_req_entry]);
  end

  assign take = i_req_valid && walk_req_ready;

  always @(posedge i_clk) begin
    hold_q  <= i_rst_n && i_req_valid && !walk_req_ready;
    entry_q <= i_req_entry;
    vpn_q   <= i_req_vpn;
  end

  always @(posedge i_clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!i_rst_n) begin
        busy_r[entry] <= 1'b0;
      end else if (take && 32'(i_req_entry) == entry) begin
        busy_r[entry] <= 1'b1;
        vpn_r[entry]  <= i_req_vpn;
      end else begin
        if (walk_done_valid && 32'(walk_done.entry) == entry) busy_r[entry] <= 1'b0;
      end
    end
  end

  // MEMORY
  // One read open at a time. Unless STALLS is clear, the address and each
  // beat may wait.
  logic                read_open_r;
  logic [AXI_ID_W-1:0] read_id_r;
  logic [    PA_W-1:0] read_addr_r;
  logic [         2:0] read_left_r;

  assign rd_ready = !read_open_r && (i_rd_ready || !STALLS);
  assign beat_valid = read_open_r && (i_beat_go || !STALLS);

  always_comb begin
    beat       = '0;
    beat.id    = read_id_r;
    beat.data  = memory(read_addr_r);
    beat.last  = read_left_r == 3'd0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_open_r <= 1'b0;
    end else if (rd_valid && rd_ready) begin
      read_open_r <= 1'b1;
      read_id_r   <= rd.id;
      read_addr_r <= rd.addr;
      read_left_r <= rd.line ? 3'(LINE_BEATS - 1) : 3'd0;
    end else if (beat_valid) begin
      read_addr_r <= read_addr_r + PA_W'(8);
      read_left_r <= read_left_r - 1'b1;
      if (read_left_r == 3'd0) read_open_r <= 1'b0;
    end
  end

  // BROADCASTS
  // A broadcast waits for the acknowledge of the one before. SFENCE.VMA for
  // every page or for one page, of every ASID or of ASID 0. The table never
  // changes, so a broadcast only empties the walk caches and restarts walks.
  logic [EPOCH_W-1:0] epoch_r;
  logic               ack_owed_r;

  always_comb begin
    inv                = '0;
    inv.epoch          = epoch_r + 1'b1;
    inv.fence.kind     = FENCE_SFENCE_VMA;
    inv.fence.has_addr = i_inv_has_addr;
    inv.fence.has_asid = i_inv_has_asid;
    inv.fence.addr     = 64'(full_vpn(i_inv_vpn)) << PAGE_OFFSET_W;
    if (!BROADCASTS || ack_owed_r) assume (!i_inv_valid);
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      epoch_r    <= '0;
      ack_owed_r <= 1'b0;
    end else begin
      if (i_inv_valid) begin
        epoch_r    <= epoch_r + 1'b1;
        ack_owed_r <= 1'b1;
      end else if (inv_ack) begin
        ack_owed_r <= 1'b0;
      end
    end
  end

  // PROPERTIES
  // Every walk ends once, for a busy entry, with the reference walk's fault
  // and the level it stopped at, or its frame, size and permissions.
  walk_result_t done_expected;

  always_comb begin
    done_expected = reference(vpn_r[walk_done.entry[ENTRY_BITS-1:0]]);
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      if (walk_done_valid) a_done_busy : assert (32'(walk_done.entry) < ENTRIES && busy_r[walk_done.entry[ENTRY_BITS-1:0]]);
      // one assertion, so that the solver works on one output
      if (walk_done_valid && VALUE_CHECKS) begin
        a_done_value : assert (walk_done.result.fault == done_expected.fault && !walk_done.result.implicit
            && walk_done.result.xlate.ppn == done_expected.xlate.ppn
            && (done_expected.fault == FAULT_NONE || (walk_done.result.fault_level == done_expected.fault_level
                && !walk_done.result.fault_g_stage))
            && (done_expected.fault != FAULT_NONE || (walk_done.result.xlate.level == LEVEL_4K
                && !walk_done.result.xlate.is_global && walk_done.result.xlate.s1_perm == done_expected.xlate.s1_perm)));
      end
    end
  end

  // INVARIANTS
  // They tie each context's step, its read and the memory's owed beats, the
  // walk cache lines and their fills, and the step pipeline to the fixed
  // table, so that the induction closes at a small depth.
  import hs_walk_pkg::*;

  localparam int unsigned LINES = PWC_ENTRIES;
  localparam int unsigned SLOTS = 1 << SLOT_W;

  ctx_t walk_ctx;

  always_comb begin
    walk_ctx         = '0;
    walk_ctx.s1_mode = MODE_SV39;
    walk_ctx.s1_root = ROOT;
  end

  // Table read at a level, and whether the walk of the page gets there.
  function automatic logic [PA_W-1:0] table_addr(logic [VPN_W-1:0] vpn, level_e level);
    case (level)
      LEVEL_1G: return {ROOT, vpn[2*LEVEL_VPN_W+:LEVEL_VPN_W], 3'b000};
      LEVEL_2M: return {TABLE_1, vpn[LEVEL_VPN_W+:LEVEL_VPN_W], 3'b000};
      default:  return {TABLE_0, vpn[0+:LEVEL_VPN_W], 3'b000};
    endcase
  endfunction

  function automatic logic reached(logic [VPN_W-1:0] vpn, level_e level);
    case (level)
      LEVEL_1G: return 1'b1;
      LEVEL_2M: return vpn[2*LEVEL_VPN_W+:LEVEL_VPN_W] == '0;
      LEVEL_4K: return vpn[2*LEVEL_VPN_W+:LEVEL_VPN_W] == '0 && vpn[LEVEL_VPN_W+:LEVEL_VPN_W] == '0;
      default:  return 1'b0;
    endcase
  endfunction

  function automatic logic [PA_W-1:0] line_word(logic [LINE_ADDR_W-1:0] line, logic [SLOT_W-1:0] slot);
    return PA_W'({line, slot, 3'b000});
  endfunction

  // the walk cache keeps the pointer's PPN and global bit
  function automatic logic [PPN_W:0] cached_word(logic [PA_W-1:0] addr);
    logic [63:0] word;
    word = memory(addr);
    return {word[5], word[10+:PPN_W]};
  endfunction

  // A running walk belongs to a busy entry, whose page it walks.
  function automatic logic state_ok(walk_state_t state);
    logic ok;
    ok = 32'(state.entry) < ENTRIES && busy_r[state.entry[ENTRY_BITS-1:0]]
        && state.vpn == full_vpn(vpn_r[state.entry[ENTRY_BITS-1:0]])
        && state.ctx == ctx_normalize(walk_ctx) && state.phase inside {PHASE_START, PHASE_S1} && !state.s1_leaf
        && !state.is_global && !state.g_final;
    if (state.phase == PHASE_S1) begin
      ok = ok && state.s1_level inside {LEVEL_4K, LEVEL_2M, LEVEL_1G} && reached(state.vpn, state.s1_level)
          && state.s1_addr == GPA_W'(table_addr(state.vpn, state.s1_level))
          && state.rd_addr == table_addr(state.vpn, state.s1_level);
    end
    return ok;
  endfunction

  function automatic logic result_ok(walk_result_t result, walk_result_t expected);
    return result.fault == expected.fault && !result.implicit && result.xlate.ppn == expected.xlate.ppn
        && (expected.fault == FAULT_NONE || (result.fault_level == expected.fault_level && !result.fault_g_stage))
        && (expected.fault != FAULT_NONE || (result.xlate.level == LEVEL_4K && !result.xlate.is_global
            && result.xlate.s1_perm == expected.xlate.s1_perm));
  endfunction

  logic [NUM_WALKERS-1:0] running;
  logic [NUM_WALKERS-1:0] read_queued;
  logic [NUM_WALKERS-1:0] read_open;
  logic [NUM_WALKERS-1:0] cache_due;

  for (genvar k = 0; k < NUM_WALKERS; k++) begin : g_view
    assign running[k]     = u_dut.status_r[k] != STATUS_IDLE;
    assign read_queued[k] = u_dut.rd_valid_r && u_dut.rd_r.id == AXI_ID_W'(k);
    assign read_open[k]   = read_open_r && read_id_r == AXI_ID_W'(k);
    assign cache_due[k]   = u_dut.cache_valid_r2 && u_dut.cache_index_r2 == k;
  end

  logic [LINES-1:0][SLOTS-1:0][PPN_W:0] pwc_word;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_pwc_slot
    for (genvar line = 0; line < LINES; line++) begin : g_pwc_line
      assign pwc_word[line][slot] = u_dut.u_pwc.g_ram[slot].u_ram.g_flops.mem_r[line];
    end
  end

  logic inv_on;

  assign inv_on = i_rst_n && !start_r;

  `include "hs_walker_pool_inv.svh"

  always @(posedge i_clk) begin
    if (inv_on) begin
      // requests, entries and answers
      for (int entry = 0; entry < ENTRIES; entry++) begin
        automatic int holders = 0;
        for (int k = 0; k < NUM_WALKERS; k++) begin
          if (running[k] && 32'(u_dut.state_r[k].entry) == entry) holders++;
        end
        if (u_dut.done_valid_r && 32'(u_dut.done_r.entry) == entry) holders++;
        assert (holders == (busy_r[entry] ? 1 : 0));
      end
      if (u_dut.done_valid_r) begin
        assert (32'(u_dut.done_r.entry) < ENTRIES);
        assert (result_ok(u_dut.done_r.result, reference(vpn_r[u_dut.done_r.entry[ENTRY_BITS-1:0]])));
      end
      assert (ack_owed_r == u_dut.inv_ack_r);

      // contexts, their reads and the memory
      for (int k = 0; k < NUM_WALKERS; k++) begin
        if (running[k]) begin
          assert (32'(u_dut.state_r[k].entry) < ENTRIES && busy_r[u_dut.state_r[k].entry[ENTRY_BITS-1:0]]);
          assert (u_dut.state_r[k].vpn == full_vpn(vpn_r[u_dut.state_r[k].entry[ENTRY_BITS-1:0]]));
          assert (state_ok(u_dut.state_r[k]));
        end
        if (u_dut.status_r[k] == STATUS_ISSUE) assert (!read_queued[k] && !read_open[k]);
        if (u_dut.status_r[k] == STATUS_WAIT) assert (read_queued[k] != read_open[k]);
        if (u_dut.status_r[k] != STATUS_WAIT) assert (!read_queued[k] && !read_open[k]);
        if (read_queued[k]) begin
          assert (u_dut.rd_r.line == u_dut.rd_line_r[k] && u_dut.beat_count_r[k] == '0 && u_dut.fill_ok_r[k]);
          assert (u_dut.rd_r.addr == (u_dut.rd_r.line ? {u_dut.state_r[k].rd_addr[PA_W-1:6], 6'b0} : u_dut.state_r[k].rd_addr));
        end
        if (read_open[k]) begin
          assert (u_dut.fill_ok_r[k]);
          if (u_dut.rd_line_r[k]) begin
            assert (read_addr_r == {u_dut.state_r[k].rd_addr[PA_W-1:6], u_dut.beat_count_r[k], 3'b000});
            assert (read_left_r == 3'd7 - 3'(u_dut.beat_count_r[k]));
          end else begin
            assert (read_addr_r == u_dut.state_r[k].rd_addr && read_left_r == '0 && u_dut.beat_count_r[k] == '0);
          end
        end
        if (u_dut.status_r[k] == STATUS_WAIT && u_dut.beat_count_r[k] != '0) assert (!u_dut.beat_r[k].error && !u_dut.from_cache_r[k]);
        if (u_dut.status_r[k] == STATUS_WAIT && u_dut.rd_line_r[k]
            && u_dut.beat_count_r[k] > u_dut.state_r[k].rd_addr[5:3]) begin
          assert (u_dut.beat_r[k].data == memory(u_dut.state_r[k].rd_addr));
        end
        if (u_dut.status_r[k] inside {STATUS_READY, STATUS_PIPE} && u_dut.state_r[k].phase == PHASE_S1 && !cache_due[k]) begin
          assert (u_dut.beat_r[k].data == memory(u_dut.state_r[k].rd_addr) && !u_dut.beat_r[k].error);
        end
        if (cache_due[k]) assert (u_dut.cache_pte == memory(u_dut.state_r[k].rd_addr));
      end
      if (u_dut.rd_valid_r) assert (32'(u_dut.rd_r.id) < NUM_WALKERS);
      if (read_open_r) assert (32'(read_id_r) < NUM_WALKERS);

      // the table's words in the step pipeline
      if (u_dut.check_valid_r && u_dut.check_state_r.phase == PHASE_S1) begin
        assert (u_dut.check_beat_r.data == memory(u_dut.check_state_r.rd_addr) && !u_dut.check_beat_r.error);
      end
      for (int stage = 0; stage < 2; stage++) begin
        if (stage_valid[stage]) begin
          if (stage_step[stage].finish) begin
            assert (result_ok(stage_step[stage].result, reference(vpn_r[stage_state[stage].entry[ENTRY_BITS-1:0]])));
          end else begin
            assert (state_ok(stage_step[stage].state));
          end
        end
      end

      // and in the walk cache
      for (int line = 0; line < LINES; line++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (u_dut.u_pwc.slot_valid_r[line][slot] && (u_dut.u_pwc.valid_r[line] || u_dut.u_pwc.filling_r[line])) begin
            assert (pwc_word[line][slot] == cached_word(line_word(u_dut.u_pwc.key_r[line].line, SLOT_W'(slot))));
            assert (memory(line_word(u_dut.u_pwc.key_r[line].line, SLOT_W'(slot))) != '0);
          end
        end
      end
      if (u_dut.u_pwc.write_valid_r) begin
        assert (u_dut.u_pwc.write_pte_r
                == memory(line_word(u_dut.u_pwc.key_r[u_dut.u_pwc.write_line_r].line, u_dut.u_pwc.write_slot_r)));
      end
      if (u_dut.fill_beat_valid_r) begin
        assert (u_dut.fill_beat_pte_r
                == memory(line_word(u_dut.u_pwc.key_r[u_dut.fill_line_r[u_dut.fill_beat_index_r]].line,
                                    u_dut.fill_beat_count_r)));
      end
      if (u_dut.cache_valid_r1 && u_dut.status_r[u_dut.cache_index_r1] == STATUS_CACHE) begin
        assert (pwc_word[u_dut.u_pwc.read_line_r][u_dut.u_pwc.read_slot_r]
                == cached_word(u_dut.state_r[u_dut.cache_index_r1].rd_addr));
      end
    end
  end

  // COVER
  logic [2:0] since_done_r;  // cycles since the last walk ended, saturating

  always @(posedge i_clk) begin
    if (!i_rst_n) since_done_r <= '1;
    else if (walk_done_valid) since_done_r <= '0;
    else if (since_done_r != '1) since_done_r <= since_done_r + 1'b1;
  end

  always @(posedge i_clk) begin
    if (i_rst_n && !start_r) begin
      c_fault : cover (walk_done_valid && walk_done.result.fault == FAULT_PAGE);
      c_two_walks : cover (busy_r == '1 && walk_done_valid);
      c_broadcast_walk : cover (i_inv_valid && busy_r != '0);

      // A leaf answer and two walk ends within six cycles lie too deep for
      // the cover search, so the leaf and close tasks look for them with a
      // bounded search that stops at the first trace.
      if (REACH == 1) a_reach_leaf : assert (!(walk_done_valid && walk_done.result.fault == FAULT_NONE));
      if (REACH == 2) a_reach_close : assert (!(walk_done_valid && since_done_r != '1));
    end
  end

endmodule
