// Shootdown engine: fence intake, epoch broadcast, acknowledge collection and the cross-cluster port.
module hs_shootdown
  import hs_pkg::EPOCH_W;
  import hs_pkg::fence_t, hs_pkg::inv_t, hs_pkg::xc_req_t, hs_pkg::xc_ack_t;
#(
    parameter  int unsigned NUM_CORES = 8,
    parameter  int unsigned NUM_BANKS = 4,
    localparam int unsigned NUM_PORTS = 2 * NUM_CORES
) (
    input logic i_clk,
    input logic i_rst_n,

    // FENCE BUS
    input  logic   [NUM_CORES-1:0] i_fence_valid,
    input  fence_t [NUM_CORES-1:0] i_fence,
    output logic   [NUM_CORES-1:0] o_fence_done,

    // CROSS-CLUSTER PORT
    input  logic    i_xc_enable,
    output logic    o_xc_req_valid,
    output xc_req_t o_xc_req,
    input  logic    i_xc_ack_valid,
    input  xc_ack_t i_xc_ack,
    input  logic    i_xc_req_valid,
    input  xc_req_t i_xc_req,
    output logic    o_xc_ack_valid,
    output xc_ack_t o_xc_ack,

    // BROADCAST AND ACKNOWLEDGES
    output logic                 o_inv_valid,
    output inv_t                 o_inv,
    input  logic [NUM_PORTS-1:0] i_l1_inv_ack,
    input  logic [NUM_BANKS-1:0] i_bank_inv_ack,
    input  logic                 i_walker_inv_ack
);

  localparam int unsigned NUM_AGENTS = NUM_PORTS + NUM_BANKS + 1;
  localparam int unsigned NUM_SOURCES = NUM_CORES + 1;  // cores, then the incoming port
  localparam int unsigned SOURCE_W = $clog2(NUM_SOURCES);
  localparam int unsigned CORE_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned REMOTE = NUM_CORES;

  // FENCE STATE PER CORE
  logic [NUM_CORES-1:0] live_r;  // fence taken, not yet done
  logic [NUM_CORES-1:0] live_nxt;
  logic [NUM_CORES-1:0] local_done_r;  // its broadcast was acknowledged by every agent
  logic [NUM_CORES-1:0] local_done_nxt;
  logic [NUM_CORES-1:0] far_done_r;  // the far end acknowledged it
  logic [NUM_CORES-1:0] far_done_nxt;
  logic [NUM_CORES-1:0] done_r;
  logic [NUM_CORES-1:0] done_nxt;
  logic [NUM_CORES-1:0] take;
  logic [NUM_CORES-1:0][NUM_CORES-1:0] older_r;  // [a][b]: core a's fence was taken before core b's
  logic [NUM_CORES-1:0][NUM_CORES-1:0] older_nxt;

  // BROADCAST STATE
  logic [NUM_AGENTS-1:0] agent_ack;
  logic [NUM_AGENTS-1:0] owed_r;  // broadcast not yet acknowledged by this agent
  logic [NUM_AGENTS-1:0] owed_nxt;
  logic [NUM_AGENTS-1:0] owed_left;
  logic [NUM_SOURCES-1:0] serve_r;  // source of the broadcast in flight
  logic [NUM_SOURCES-1:0] serve_nxt;
  logic [NUM_SOURCES-1:0] want;
  logic [NUM_SOURCES-1:0] grant;
  logic [NUM_SOURCES-1:0] turn_mask;  // sources from the turn upwards
  logic [NUM_SOURCES-1:0] want_upper;
  logic [NUM_SOURCES-1:0] grant_upper;
  logic [NUM_SOURCES-1:0] grant_lower;
  logic grant_upper_any;
  logic want_any;
  logic [SOURCE_W-1:0] turn_r;  // first source in round-robin order
  logic [SOURCE_W-1:0] turn_nxt;
  logic finish;
  logic issue;
  logic [EPOCH_W-1:0] epoch_r;
  logic [EPOCH_W-1:0] epoch_nxt;
  logic inv_valid_r;
  fence_t inv_fence_r;
  fence_t inv_fence_nxt;

  // OUTGOING REQUEST
  logic tx_valid_r;
  logic tx_valid_nxt;
  xc_req_t tx_req_r;
  xc_req_t tx_req_nxt;
  logic [CORE_W-1:0] tx_core_r;
  logic [CORE_W-1:0] tx_core_nxt;
  logic toggle_next_r;
  logic toggle_next_nxt;
  logic resync_owed_r;
  logic resync_owed_nxt;
  logic ack_match;
  logic [NUM_CORES-1:0] far_want;
  logic [NUM_CORES-1:0] far_pick;
  logic send_resync;
  logic send_fence;

  // INCOMING REQUEST
  logic rx_seen_r;  // the request held at the input was taken
  logic rx_seen_nxt;
  logic rx_queued_r;  // waiting for its broadcast
  logic rx_queued_nxt;
  logic rx_active_r;  // broadcast in flight
  logic rx_active_nxt;
  logic rx_toggle_r;
  fence_t rx_fence_r;
  logic rx_take;
  logic xc_ack_valid_r;
  logic xc_ack_valid_nxt;
  xc_ack_t xc_ack_r;
  xc_ack_t xc_ack_nxt;

  // FENCE INTAKE
  // A core still shows its valid in the cycle after done, so a core whose done
  // is high is not taken.
  assign take = i_fence_valid & ~live_r & ~done_r;

  // ACKNOWLEDGES
  assign agent_ack = {i_walker_inv_ack, i_bank_inv_ack, i_l1_inv_ack};
  assign owed_left = owed_r & ~agent_ack;
  assign finish = (|serve_r) && (owed_left == '0);

  // SERIALIZER
  // The next broadcast is registered on the edge that samples the last
  // acknowledge of the one before, so the agents see no idle cycle between them.
  // A fence competes only from the cycle after it was taken, which keeps the
  // fence bus valid off the arbitration path into the broadcast register.
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      want[core] = live_r[core] && !local_done_r[core] && !serve_r[core];
    end
    want[REMOTE] = rx_queued_r;
  end

  // The turn starts at the incoming port after reset. It cannot survive a
  // reset, and restarting at core 0 lets resets closer than one round of
  // broadcasts starve the far end.
  always_comb begin
    for (int source = 0; source < NUM_SOURCES; source++) begin
      turn_mask[source] = SOURCE_W'(source) >= turn_r;
    end
  end

  assign want_upper = want & turn_mask;

  hs_first_one #(
      .WIDTH(NUM_SOURCES)
  ) u_grant_upper (
      .i_bits (want_upper),
      .o_first(grant_upper),
      .o_any  (grant_upper_any)
  );

  hs_first_one #(
      .WIDTH(NUM_SOURCES)
  ) u_grant_lower (
      .i_bits (want),
      .o_first(grant_lower),
      .o_any  (want_any)
  );

  assign grant = grant_upper_any ? grant_upper : grant_lower;

  assign issue = (owed_left == '0) && want_any;

  always_comb begin
    inv_fence_nxt = inv_fence_r;
    turn_nxt = turn_r;
    if (issue) begin
      inv_fence_nxt = grant[REMOTE] ? rx_fence_r : '0;
      turn_nxt = '0;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (grant[core]) begin
          inv_fence_nxt = i_fence[core];
          turn_nxt      = SOURCE_W'(core + 1);
        end
      end
    end
  end

  assign owed_nxt = issue ? {NUM_AGENTS{1'b1}} : owed_left;
  assign serve_nxt = issue ? grant : (finish ? '0 : serve_r);
  assign epoch_nxt = issue ? epoch_r + EPOCH_W'(1) : epoch_r;

  // OUTGOING PORT
  // After reset a resync request goes first, so that an acknowledge owed for a
  // request dropped by the reset cannot retire a fence.
  assign ack_match = tx_valid_r && i_xc_ack_valid && (i_xc_ack.toggle == tx_req_r.toggle)
      && (i_xc_ack.resync == tx_req_r.resync);

  assign far_want = live_r & ~far_done_r;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      far_pick[core] = far_want[core];
      for (int other = 0; other < NUM_CORES; other++) begin
        if ((other != core) && far_want[other] && older_r[other][core]) far_pick[core] = 1'b0;
      end
    end
  end

  // Valid stays low for at least one cycle after a matching acknowledge.
  assign send_resync = i_xc_enable && !tx_valid_r && resync_owed_r;
  assign send_fence  = i_xc_enable && !tx_valid_r && !resync_owed_r && (|far_want);

  always_comb begin
    tx_valid_nxt    = tx_valid_r && !ack_match;
    tx_req_nxt      = tx_req_r;
    tx_core_nxt     = tx_core_r;
    toggle_next_nxt = toggle_next_r;
    resync_owed_nxt = resync_owed_r && !(ack_match && tx_req_r.resync);
    if (send_resync) begin
      tx_valid_nxt      = 1'b1;
      tx_req_nxt        = '0;
      tx_req_nxt.resync = 1'b1;
      tx_req_nxt.toggle = toggle_next_r;
      toggle_next_nxt   = !toggle_next_r;
    end else if (send_fence) begin
      tx_valid_nxt      = 1'b1;
      tx_req_nxt.resync = 1'b0;
      tx_req_nxt.toggle = toggle_next_r;
      tx_req_nxt.fence  = '0;
      toggle_next_nxt   = !toggle_next_r;
      for (int core = 0; core < NUM_CORES; core++) begin
        if (far_pick[core]) begin
          tx_req_nxt.fence = i_fence[core];
          tx_core_nxt      = CORE_W'(core);
        end
      end
    end
  end

  // INCOMING PORT
  // The far end leaves valid low for a cycle after each acknowledge, so a
  // request is taken once when valid rises.
  assign rx_take = i_xc_enable && i_xc_req_valid && !rx_seen_r && !rx_queued_r && !rx_active_r;
  assign rx_seen_nxt = i_xc_req_valid && (rx_seen_r || rx_take);

  always_comb begin
    rx_queued_nxt    = rx_queued_r;
    rx_active_nxt    = rx_active_r;
    xc_ack_valid_nxt = 1'b0;
    xc_ack_nxt       = xc_ack_r;
    if (rx_take) begin
      if (i_xc_req.resync) begin
        xc_ack_valid_nxt  = 1'b1;
        xc_ack_nxt.resync = 1'b1;
        xc_ack_nxt.toggle = i_xc_req.toggle;
      end else begin
        rx_queued_nxt = 1'b1;
      end
    end
    if (issue && grant[REMOTE]) begin
      rx_queued_nxt = 1'b0;
      rx_active_nxt = 1'b1;
    end
    // A request withdrawn before its acknowledge gets none. The sender may
    // have matched it with an older acknowledge, and a late one would then be
    // taken by its first request after a reset.
    if (finish && serve_r[REMOTE]) begin
      rx_active_nxt     = 1'b0;
      xc_ack_valid_nxt  = rx_seen_r && i_xc_req_valid;
      xc_ack_nxt.resync = 1'b0;
      xc_ack_nxt.toggle = rx_toggle_r;
    end
  end

  // FENCE COMPLETION
  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      local_done_nxt[core] = local_done_r[core] || (finish && serve_r[core]);
      far_done_nxt[core] = far_done_r[core]
          || (ack_match && !tx_req_r.resync && (tx_core_r == CORE_W'(core)));
      done_nxt[core] = live_r[core] && local_done_nxt[core] && (far_done_nxt[core] || !i_xc_enable);
      live_nxt[core] = (live_r[core] || take[core]) && !done_nxt[core];
      if (done_nxt[core]) begin
        local_done_nxt[core] = 1'b0;
        far_done_nxt[core]   = 1'b0;
      end
    end
  end

  // Outgoing fences leave in the order the cores raised them, the lower core
  // first within one cycle.
  always_comb begin
    older_nxt = older_r;
    for (int core = 0; core < NUM_CORES; core++) begin
      for (int other = 0; other < NUM_CORES; other++) begin
        if (take[core]) begin
          older_nxt[core][other] = take[other] && (core < other);
        end else if (take[other]) begin
          older_nxt[core][other] = live_r[core];
        end
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r         <= '0;
      local_done_r   <= '0;
      far_done_r     <= '0;
      done_r         <= '0;
      older_r        <= '0;
      owed_r         <= '0;
      serve_r        <= '0;
      turn_r         <= SOURCE_W'(REMOTE);
      epoch_r        <= '0;
      inv_valid_r    <= 1'b0;
      inv_fence_r    <= '0;
      tx_valid_r     <= 1'b0;
      tx_req_r       <= '0;
      tx_core_r      <= '0;
      toggle_next_r  <= 1'b0;
      resync_owed_r  <= 1'b1;
      rx_seen_r      <= 1'b0;
      rx_queued_r    <= 1'b0;
      rx_active_r    <= 1'b0;
      rx_toggle_r    <= 1'b0;
      rx_fence_r     <= '0;
      xc_ack_valid_r <= 1'b0;
      xc_ack_r       <= '0;
    end else begin
      live_r         <= live_nxt;
      local_done_r   <= local_done_nxt;
      far_done_r     <= far_done_nxt;
      done_r         <= done_nxt;
      older_r        <= older_nxt;
      owed_r         <= owed_nxt;
      serve_r        <= serve_nxt;
      turn_r         <= turn_nxt;
      epoch_r        <= epoch_nxt;
      inv_valid_r    <= issue;
      inv_fence_r    <= inv_fence_nxt;
      tx_valid_r     <= tx_valid_nxt;
      tx_req_r       <= tx_req_nxt;
      tx_core_r      <= tx_core_nxt;
      toggle_next_r  <= toggle_next_nxt;
      resync_owed_r  <= resync_owed_nxt;
      rx_seen_r      <= rx_seen_nxt;
      rx_queued_r    <= rx_queued_nxt;
      rx_active_r    <= rx_active_nxt;
      xc_ack_valid_r <= xc_ack_valid_nxt;
      xc_ack_r       <= xc_ack_nxt;
      if (rx_take) begin
        rx_toggle_r <= i_xc_req.toggle;
        rx_fence_r  <= i_xc_req.fence;
      end
    end
  end

  // OUTPUTS
  assign o_fence_done   = done_r & {NUM_CORES{i_rst_n}};
  assign o_inv_valid    = inv_valid_r && i_rst_n;
  assign o_inv.epoch    = epoch_r;
  assign o_inv.fence    = inv_fence_r;
  assign o_xc_req_valid = tx_valid_r && i_rst_n;
  assign o_xc_req       = tx_req_r;
  assign o_xc_ack_valid = xc_ack_valid_r && i_rst_n;
  assign o_xc_ack       = xc_ack_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NUM_CORES >= 1)
    else $fatal(1, "hs_shootdown: at least one core");
  end

  // The edge that ends a reset samples values from inside it, so checks start one edge later.
  logic check_run_q;
  logic check_off;
  always_ff @(posedge i_clk) check_run_q <= i_rst_n;
  assign check_off = !i_rst_n || !check_run_q;

  logic [NUM_AGENTS-1:0] check_owed_q;  // checker copy of the acknowledges owed
  logic                  check_broadcast_q;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_owed_q      <= '0;
      check_broadcast_q <= 1'b0;
    end else begin
      check_owed_q <= o_inv_valid ? {NUM_AGENTS{1'b1}} & ~agent_ack : check_owed_q & ~agent_ack;
      check_broadcast_q <= o_inv_valid || (check_broadcast_q && ((check_owed_q & ~agent_ack) != '0));
    end
  end

  // one broadcast outstanding, one acknowledge per agent and broadcast
  a_broadcast_after_acks :
  assert property (@(posedge i_clk) disable iff (check_off) o_inv_valid |-> check_owed_q == '0);
  a_broadcast_pulse :
  assert property (@(posedge i_clk) disable iff (check_off) o_inv_valid |=> !o_inv_valid);
  a_ack_owed :
  assert property (@(posedge i_clk) disable iff (check_off) (agent_ack & ~check_owed_q) == '0);
  a_no_ack_in_broadcast :
  assert property (@(posedge i_clk) disable iff (check_off) o_inv_valid |-> agent_ack == '0);
  a_owed_matches :
  assert property (@(posedge i_clk) disable iff (check_off) !o_inv_valid |-> owed_r == check_owed_q);
  a_serve_one :
  assert property (@(posedge i_clk) disable iff (check_off) $onehot0(
      serve_r
  ) && ((|serve_r) == (|owed_r)));
  a_epoch_step :
  assert property (@(posedge i_clk) disable iff (check_off) o_inv_valid |-> o_inv.epoch == $past(
      epoch_r
  ) + EPOCH_W'(1));

  // outgoing request
  a_xc_req_held :
  assert property (@(posedge i_clk) disable iff (check_off)
    o_xc_req_valid && !ack_match |=> o_xc_req_valid && $stable(
      o_xc_req
  ));
  a_xc_req_gap :
  assert property (@(posedge i_clk) disable iff (check_off) ack_match |=> !o_xc_req_valid);
  a_xc_resync_first :
  assert property (@(posedge i_clk) disable iff (check_off) o_xc_req_valid && resync_owed_r |-> o_xc_req.resync);
  a_xc_off :
  assert property (@(posedge i_clk) disable iff (check_off) !i_xc_enable |-> !o_xc_req_valid && !o_xc_ack_valid);

  // incoming request
  a_rx_one :
  assert property (@(posedge i_clk) disable iff (check_off) !(rx_queued_r && rx_active_r));
  a_rx_ack_held :
  assert property (@(posedge i_clk) disable iff (check_off) xc_ack_valid_nxt |-> i_xc_req_valid);

  // fence bus
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_check_core
    a_done_with_fence :
    assert property (@(posedge i_clk) disable iff (check_off) o_fence_done[core] |-> i_fence_valid[core]);
    a_done_pulse :
    assert property (@(posedge i_clk) disable iff (check_off) o_fence_done[core] |=> !o_fence_done[core]);
    a_fence_held :
    assert property (@(posedge i_clk) disable iff (check_off)
      live_r[core] |-> i_fence_valid[core] && $stable(
        i_fence[core]
    ));
    a_done_after_far :
    assert property (@(posedge i_clk) disable iff (check_off)
      live_r[core] && i_xc_enable && !far_done_r[core] |=> !o_fence_done[core] || $past(
        ack_match
    ));
  end
`endif

endmodule
