// Invariants of the walker pool's step pipeline and walk cache, included by each of its harnesses.
logic        [1:0] stage_valid;  // look and write back
step_out_t   [1:0] stage_step;
walk_state_t [1:0] stage_state;

assign stage_valid = {u_dut.wb_valid_r, u_dut.look_valid_r};
assign stage_step  = {u_dut.wb_step_r, u_dut.look_step_r};
assign stage_state = {u_dut.state_r[u_dut.wb_index_r], u_dut.state_r[u_dut.look_index_r]};

always @(posedge i_clk) begin
  if (inv_on) begin
    // CONTEXTS
    for (int k = 0; k < NUM_WALKERS; k++) begin
      assert (u_dut.status_r[k] <= STATUS_CACHE);
      if (u_dut.status_r[k] inside {STATUS_ISSUE, STATUS_WAIT, STATUS_CACHE}) assert (u_dut.state_r[k].phase == PHASE_S1);
      if (u_dut.status_r[k] == STATUS_CACHE) begin
        assert ((u_dut.cache_valid_r1 && u_dut.cache_index_r1 == k) || (u_dut.cache_valid_r2 && u_dut.cache_index_r2 == k));
        assert (u_dut.state_r[k].s1_level != LEVEL_4K);
      end
      if (u_dut.status_r[k] == STATUS_PIPE) begin
        assert ((u_dut.check_valid_r && u_dut.check_index_r == k) || (u_dut.look_valid_r && u_dut.look_index_r == k)
                || (u_dut.wb_valid_r && u_dut.wb_index_r == k));
      end
      // a walk cache PTE is a pointer above the last level
      if (u_dut.status_r[k] inside {STATUS_READY, STATUS_PIPE} && u_dut.state_r[k].phase == PHASE_S1
          && u_dut.from_cache_r[k]) begin
        assert (u_dut.state_r[k].s1_level != LEVEL_4K);
      end
    end

    // STEP PIPELINE
    if (u_dut.check_valid_r) begin
      assert (u_dut.status_r[u_dut.check_index_r] == STATUS_PIPE);
      assert (u_dut.check_state_r == u_dut.state_r[u_dut.check_index_r]);
      if (u_dut.check_from_cache_r && u_dut.check_state_r.phase == PHASE_S1) begin
        assert (u_dut.check_state_r.s1_level != LEVEL_4K);
      end
    end
    if (u_dut.look_valid_r) assert (u_dut.status_r[u_dut.look_index_r] == STATUS_PIPE);
    if (u_dut.wb_valid_r) assert (u_dut.status_r[u_dut.wb_index_r] == STATUS_PIPE);
    if (u_dut.check_valid_r && u_dut.look_valid_r) assert (u_dut.check_index_r != u_dut.look_index_r);
    if (u_dut.check_valid_r && u_dut.wb_valid_r) assert (u_dut.check_index_r != u_dut.wb_index_r);
    if (u_dut.look_valid_r && u_dut.wb_valid_r) assert (u_dut.look_index_r != u_dut.wb_index_r);
    if (u_dut.wb_quiet_r) assert (u_dut.wb_valid_r);
    if (u_dut.cache_valid_r1) assert (u_dut.status_r[u_dut.cache_index_r1] inside {STATUS_CACHE, STATUS_READY});
    if (u_dut.cache_valid_r2) begin
      assert (u_dut.status_r[u_dut.cache_index_r2] == STATUS_READY);
      assert (u_dut.state_r[u_dut.cache_index_r2].s1_level != LEVEL_4K);
    end
    assert (u_dut.u_gtlb.valid_r == '0 && !u_dut.wb_fill_r);

    // a step in flight keeps its walk, and reads the next level or ends the walk
    for (int stage = 0; stage < 2; stage++) begin
      if (stage_valid[stage]) begin
        assert (stage_step[stage].state.entry == stage_state[stage].entry);
        assert (stage_step[stage].state.vpn == stage_state[stage].vpn && stage_step[stage].state.ctx == stage_state[stage].ctx);
        assert (stage_step[stage].state.phase inside {PHASE_START, PHASE_S1} && !stage_step[stage].state.g_final);
        assert (!stage_step[stage].g_entry && stage_step[stage].read != stage_step[stage].finish);
        assert (stage_step[stage].state.s1_level <= LEVEL_1G);
        if (stage_state[stage].phase == PHASE_START) begin
          assert (!stage_step[stage].finish && stage_step[stage].state.s1_level == LEVEL_1G);
        end else if (stage_step[stage].finish) begin
          assert (stage_step[stage].state.s1_level == stage_state[stage].s1_level);
        end else begin
          assert (stage_step[stage].state.s1_level == level_e'(stage_state[stage].s1_level - 1'b1));
        end
        assert (stage_step[stage].stops == stage_step[stage].finish && stage_step[stage].settles == stage_step[stage].finish);
        assert (!stage_step[stage].s1_global_leaf);
        if (!stage_step[stage].finish) begin
          assert (stage_step[stage].state.phase == PHASE_S1);
          assert (!stage_step[stage].state.s1_leaf && !stage_step[stage].state.is_global);
        end
      end
    end

    // WALK CACHE
    for (int line = 0; line < LINES; line++) begin
      if (u_dut.u_pwc.valid_r[line] || u_dut.u_pwc.filling_r[line]) begin
        assert (!u_dut.u_pwc.key_r[line].v && u_dut.u_pwc.key_r[line].asid == '0 && u_dut.u_pwc.key_r[line].vmid == '0);
        assert (u_dut.u_pwc.key_r[line].level != LEVEL_4K);
      end
      assert (!(u_dut.u_pwc.valid_r[line] && u_dut.u_pwc.filling_r[line]));
    end
    assert (u_dut.u_pwc.victim_line_r == (LINES'(1) << u_dut.u_pwc.victim_r));
    if (u_dut.u_pwc.write_valid_r) assert (u_dut.u_pwc.filling_r[u_dut.u_pwc.write_line_r]);
    if (u_dut.fill_beat_valid_r) assert (u_dut.u_pwc.filling_r[u_dut.fill_line_r[u_dut.fill_beat_index_r]]);
    if (u_dut.u_pwc.write_valid_r && u_dut.u_pwc.write_last_r && u_dut.fill_beat_valid_r) begin
      assert (u_dut.u_pwc.write_line_r != u_dut.fill_line_r[u_dut.fill_beat_index_r]);
    end
    if (u_dut.alloc_valid_r) begin
      assert (u_dut.u_pwc.alloc_line_r == u_dut.fill_line_r[u_dut.alloc_index_r]);
      assert (u_dut.status_r[u_dut.alloc_index_r] inside {STATUS_ISSUE, STATUS_READY});
    end

    // a line being read is filling, alone, and neither ending nor released
    for (int k = 0; k < NUM_WALKERS; k++) begin
      if (u_dut.status_r[k] inside {STATUS_ISSUE, STATUS_WAIT} && u_dut.rd_line_r[k]) begin
        assert (u_dut.u_pwc.filling_r[u_dut.fill_line_r[k]]);
        assert (u_dut.u_pwc.key_r[u_dut.fill_line_r[k]].line == u_dut.state_r[k].s1_addr[GPA_W-1:LINE_OFFSET_W]);
        assert (u_dut.state_r[k].s1_level != LEVEL_4K);
        if (u_dut.u_pwc.write_valid_r && u_dut.u_pwc.write_last_r) assert (u_dut.u_pwc.write_line_r != u_dut.fill_line_r[k]);
        if (u_dut.fill_beat_valid_r && u_dut.fill_beat_last_r) assert (u_dut.fill_beat_index_r != k);
        if (u_dut.alloc_valid_r && u_dut.alloc_index_r != k) assert (u_dut.u_pwc.alloc_line_r != u_dut.fill_line_r[k]);
        for (int j = 0; j < NUM_WALKERS; j++) begin
          if (j != k && u_dut.status_r[j] inside {STATUS_ISSUE, STATUS_WAIT} && u_dut.rd_line_r[j]) begin
            assert (u_dut.fill_line_r[k] != u_dut.fill_line_r[j]);
          end
        end
      end
    end

    // a hit in flight reads a valid slot of its line
    if (u_dut.wb_valid_r) begin
      for (int line = 0; line < LINES; line++) begin
        if (u_dut.u_pwc.slot_match_r[line]) begin
          assert (u_dut.u_pwc.valid_r[line] && u_dut.u_pwc.key_r[line] == u_dut.pwc_key
                  && u_dut.u_pwc.slot_valid_r[line][u_dut.pwc_slot]);
        end
      end
    end
    if (u_dut.cache_valid_r1 && u_dut.status_r[u_dut.cache_index_r1] == STATUS_CACHE) begin
      assert (u_dut.cache_pwc_r1 && u_dut.u_pwc.read_valid_r);
      assert (u_dut.u_pwc.read_slot_r == u_dut.state_r[u_dut.cache_index_r1].rd_addr[5:3]);
    end
  end
end
