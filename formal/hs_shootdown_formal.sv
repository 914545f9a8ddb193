// Formal harness of the shootdown engine at two cores and two banks.
module hs_shootdown_formal
  import hs_pkg::fence_t, hs_pkg::inv_t, hs_pkg::xc_req_t, hs_pkg::xc_ack_t;
#(
    parameter  int unsigned NUM_CORES = 2,
    parameter  int unsigned NUM_BANKS = 2,
    parameter  bit          BOUNDED   = 1'b0,  // agents and far end answer within a few cycles
    parameter  int unsigned AGENT_WAIT = 3,
    parameter  int unsigned FAR_WAIT   = 3,
    parameter  int unsigned BOUND      = 24,
    localparam int unsigned NUM_PORTS = 2 * NUM_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    // free inputs
    `include "hs_shootdown_inputs.svh"
);

  localparam int unsigned NUM_AGENTS = NUM_PORTS + NUM_BANKS + 1;
  localparam int unsigned REMOTE = NUM_CORES;  // marker of fences from the far end
  localparam int unsigned AGE_W = $clog2(BOUND + 2);

  `include "hs_shootdown_dut.svh"

  // RESET AT THE START
  // Reset may come back at any later cycle, in the middle of traffic.
  logic start_r = 1'b1;
  logic past_rst_n_r = 1'b0;

  always @(posedge i_clk) begin
    start_r      <= 1'b0;
    past_rst_n_r <= i_rst_n;
  end

  always_comb begin
    if (start_r) assume (!i_rst_n);
  end

  // The far end exists or not for the whole run.
  logic xc_enable_q;

  always @(posedge i_clk) xc_enable_q <= i_xc_enable;

  always_comb begin
    if (!start_r) assume (i_xc_enable == xc_enable_q);
  end

  // FENCE CONTENTS
  // The ASID field names the source, so a broadcast or an outgoing request
  // can be traced to its core. Address and VMID are held at zero.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      assume (i_fence[core].asid == hs_pkg::ASID_W'(core) && i_fence[core].addr == '0 && i_fence[core].vmid == '0);
    end
    assume (i_xc_req.fence.asid == hs_pkg::ASID_W'(REMOTE) && i_xc_req.fence.addr == '0 && i_xc_req.fence.vmid == '0);
  end

  // CORES
  // A core holds its fence until done and drops valid in the next cycle. It
  // may hold it across a reset.
  logic   [NUM_CORES-1:0] fence_valid_q;
  fence_t [NUM_CORES-1:0] fence_q;
  logic   [NUM_CORES-1:0] fence_done_q;

  always @(posedge i_clk) begin
    fence_valid_q <= i_fence_valid;
    fence_q       <= i_fence;
    fence_done_q  <= fence_done;
  end

  always_comb begin
    if (!start_r) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (fence_valid_q[core] && !fence_done_q[core]) assume (i_fence_valid[core] && i_fence[core] == fence_q[core]);
        if (fence_done_q[core]) assume (!i_fence_valid[core]);
      end
    end
  end

  // AGENTS
  // Each agent acknowledges every broadcast once, at least a cycle after it.
  logic [NUM_AGENTS-1:0]             agent_ack;
  logic [NUM_AGENTS-1:0]             owed_r;
  logic [NUM_AGENTS-1:0][2:0]        owed_age_r;

  assign agent_ack = {i_walker_inv_ack, i_bank_inv_ack, i_l1_inv_ack};

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= inv_valid ? '1 : owed_r & ~agent_ack;
    end
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      if (inv_valid) owed_age_r[agent] <= '0;
      else if (owed_age_r[agent] != '1) owed_age_r[agent] <= owed_age_r[agent] + 1'b1;
    end
  end

  always_comb begin
    assume ((agent_ack & ~owed_r) == '0);
    if (inv_valid || !i_rst_n) assume (agent_ack == '0);
    if (BOUNDED) begin
      for (int agent = 0; agent < NUM_AGENTS; agent++) begin
        if (owed_r[agent] && owed_age_r[agent] >= 3'(AGENT_WAIT)) assume (agent_ack[agent]);
      end
    end
  end

  // FAR END, INCOMING REQUESTS
  // The far end holds a request until acknowledged and leaves valid low for a
  // cycle after each acknowledge. Its toggle alternates.
  // The far end is never reset, so its request stays across a reset of ours.
  logic    rx_hold_r;
  xc_req_t rx_q;
  logic    rx_toggle_r;
  logic    xc_ack_valid_q;

  always @(posedge i_clk) begin
    rx_q           <= i_xc_req;
    rx_hold_r      <= i_xc_req_valid && !xc_ack_valid;
    xc_ack_valid_q <= xc_ack_valid;
    if (i_xc_req_valid && !rx_hold_r) rx_toggle_r <= !i_xc_req.toggle;
  end

  always_comb begin
    if (!start_r && rx_hold_r) assume (i_xc_req_valid && i_xc_req == rx_q);
    if (!start_r && i_xc_req_valid && !rx_hold_r) assume (i_xc_req.toggle == rx_toggle_r);
    if (!start_r && xc_ack_valid_q) assume (!i_xc_req_valid);
  end

  // FAR END, OUTGOING REQUESTS
  // Acknowledges are free: any toggle, any resync bit, at any time, so stale
  // ones are included. In the bounded run the far end also answers the
  // request in flight within FAR_WAIT cycles.
  logic             ack_match;
  logic [2:0]       tx_age_r;

  assign ack_match = xc_req_valid && i_xc_ack_valid && i_xc_ack.toggle == xc_req.toggle
      && i_xc_ack.resync == xc_req.resync;

  always @(posedge i_clk) begin
    if (!xc_req_valid || ack_match) tx_age_r <= '0;
    else if (tx_age_r != '1) tx_age_r <= tx_age_r + 1'b1;
  end

  always_comb begin
    if (BOUNDED && xc_req_valid && tx_age_r >= 3'(FAR_WAIT)) assume (ack_match);
  end

  // FENCE HISTORY PER CORE
  // Set once the core's own broadcast has been acknowledged by every agent,
  // and once the far end has acknowledged the core's own request.
  logic [NUM_CORES-1:0] broadcast_for_r;  // the broadcast in flight carries the core's fence
  logic [NUM_CORES-1:0] local_seen_r;
  logic [NUM_CORES-1:0] far_seen_r;
  logic [NUM_CORES-1:0] done_seen_r;
  logic [NUM_CORES-1:0][AGE_W-1:0] fence_age_r;
  logic                 broadcast_end;

  assign broadcast_end = (owed_r != '0) && ((owed_r & ~agent_ack) == '0);

  always @(posedge i_clk) begin
    for (int core = 0; core < NUM_CORES; core++) begin
      if (!i_rst_n || !i_fence_valid[core] || fence_done[core]) begin
        local_seen_r[core] <= 1'b0;
        far_seen_r[core]   <= 1'b0;
      end else begin
        if (broadcast_end && broadcast_for_r[core]) local_seen_r[core] <= 1'b1;
        if (ack_match && !xc_req.resync && xc_req.fence == i_fence[core]) far_seen_r[core] <= 1'b1;
      end
      if (!i_rst_n) broadcast_for_r[core] <= 1'b0;
      else if (inv_valid) broadcast_for_r[core] <= i_fence_valid[core] && inv.fence == i_fence[core];

      // a done counts once per request, which ends when valid drops
      if (!i_fence_valid[core] || !i_rst_n) done_seen_r[core] <= 1'b0;
      else if (fence_done[core]) done_seen_r[core] <= 1'b1;

      if (!i_fence_valid[core] || fence_done[core] || !i_rst_n) fence_age_r[core] <= '0;
      else if (fence_age_r[core] != '1) fence_age_r[core] <= fence_age_r[core] + 1'b1;
    end
  end

  // PAST VALUES
  logic    xc_hold_q;
  xc_req_t xc_req_q;
  logic    inv_valid_q;

  always @(posedge i_clk) begin
    xc_hold_q   <= xc_req_valid && !ack_match;
    xc_req_q    <= xc_req;
    inv_valid_q <= inv_valid;
  end

  // PROPERTIES
  // The bounded environment is a case of the free one, so the bound task
  // checks only the bound and leaves the rest to the prove task. This keeps
  // the fence contents out of its cone.
  always @(posedge i_clk) begin
    if (!BOUNDED) begin
      if (!i_rst_n) a_reset_quiet : assert (fence_done == '0 && !inv_valid && !xc_req_valid && !xc_ack_valid);

      if (i_rst_n) begin
        // one broadcast outstanding
        if (inv_valid) a_one_broadcast : assert (owed_r == '0 && !inv_valid_q);

        for (int core = 0; core < NUM_CORES; core++) begin
          if (fence_done[core]) begin
            // done only after every agent acknowledged the core's broadcast,
            // and after the far end acknowledged the core's own request
            assert (i_fence_valid[core] && local_seen_r[core]);
            assert (!i_xc_enable || far_seen_r[core]);
            // done once per fence
            assert (!done_seen_r[core]);
          end
        end

        // the outgoing request is held until a matching acknowledge
        if (past_rst_n_r && xc_hold_q) a_xc_held : assert (xc_req_valid && xc_req == xc_req_q);
        if (!i_xc_enable) a_xc_off : assert (!xc_req_valid && !xc_ack_valid);
      end
    end

    // Invariants of the bounded run: the agents' and far end's counts agree
    // with the engine's, and one source is served at a time.
    if (BOUNDED && !start_r) begin
      if (u_dut.inv_valid_r) assert (owed_r == '0 && u_dut.owed_r == '1);
      else assert (owed_r == u_dut.owed_r);
      assert ((u_dut.serve_r != '0) == (u_dut.owed_r != '0) && (u_dut.serve_r & (u_dut.serve_r - 1'b1)) == '0);
      for (int agent = 0; agent < NUM_AGENTS; agent++) begin
        if (owed_r[agent]) assert (owed_age_r[agent] <= 3'(AGENT_WAIT));
      end
      if (tx_age_r != '0) assert (u_dut.tx_valid_r);
      if (u_dut.tx_valid_r) assert (tx_age_r <= 3'(FAR_WAIT));
      for (int core = 0; core < NUM_CORES; core++) begin
        if (fence_age_r[core] != '0) assert (u_dut.live_r[core] || u_dut.done_r[core]);
      end
    end

    // done within the bound when agents and far end answer in time
    if (BOUNDED && i_rst_n) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        if (i_fence_valid[core]) assert (fence_age_r[core] <= AGE_W'(BOUND));
      end
    end
  end

  // COVER
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      c_done_both : cover (&fence_done);
      c_done_with_far : cover (|fence_done && i_xc_enable);
      c_remote_acked : cover (xc_ack_valid && !xc_ack.resync);
    end
  end

endmodule
