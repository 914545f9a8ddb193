// Unit testbench of the shootdown engine against a scoreboard of its fence, broadcast and port rules.
module tb_shootdown;
  import hs_pkg::*;

  localparam int unsigned CORES = hs_pkg::NUM_CORES;
  localparam int unsigned BANKS = hs_pkg::NUM_BANKS;
  localparam int unsigned PORTS = 2 * CORES;
  localparam int unsigned AGENTS = PORTS + BANKS + 1;
  localparam int unsigned WALKER = PORTS + BANKS;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam longint FENCE_LIMIT = 6000;  // cycles from take to done under the heaviest phase
  localparam longint SINGLE_TARGET = 40;
  localparam int unsigned FAR_DELAY = 16;
  localparam logic [3:0] LOCAL_TAG = 4'h1;
  localparam logic [3:0] REMOTE_TAG = 4'hF;

  // DUT
  logic                    clk;
  logic                    rst_n;
  logic    [  CORES-1:0]   fence_valid;
  fence_t  [  CORES-1:0]   fence;
  logic    [  CORES-1:0]   fence_done;
  logic                    xc_enable;
  logic                    xc_req_valid_out;
  xc_req_t                 xc_req_out;
  logic                    xc_ack_valid_in;
  xc_ack_t                 xc_ack_in;
  logic                    xc_req_valid_in;
  xc_req_t                 xc_req_in;
  logic                    xc_ack_valid_out;
  xc_ack_t                 xc_ack_out;
  logic                    inv_valid;
  inv_t                    inv;
  logic    [  PORTS-1:0]   l1_ack;
  logic    [  BANKS-1:0]   bank_ack;
  logic                    walker_ack;

  hs_shootdown #(
      .NUM_CORES(CORES),
      .NUM_BANKS(BANKS)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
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
      .o_inv_valid     (inv_valid),
      .o_inv           (inv),
      .i_l1_inv_ack    (l1_ack),
      .i_bank_inv_ack  (bank_ack),
      .i_walker_inv_ack(walker_ack)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // SCOREBOARD
  int unsigned passed;
  int unsigned failed;

  function automatic void fail(string message);
    failed++;
    $error("shootdown: cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) passed++;
    else fail(message);
  endfunction

  // Fences are told apart by their address, which carries a source tag and a serial number.
  function automatic longint key_of(fence_t item);
    return longint'(item.addr);
  endfunction

  function automatic bit is_remote(fence_t item);
    return item.addr[63:60] == REMOTE_TAG;
  endfunction

  function automatic string bits_of(logic resync, logic toggle);
    return $sformatf("resync %0b toggle %0b", resync, toggle);
  endfunction

  // PHASE SETTINGS
  int          fence_percent;  // chance per cycle that an idle core raises a fence
  int          agent_mode;  // 0 fixed latencies, 1 random, 2 random with long sweeps
  int          far_delay_min;
  int          far_delay_max;
  int          stale_percent;
  int          remote_percent;  // chance per cycle that the far end queues a fence
  int          withdraw_percent;  // far-end reset seen on the incoming side, in tenths of a percent
  int          gap_max;  // most cycles the far end leaves valid low between requests
  int          reset_rate;  // chance per cycle of a block reset, in units of 0.01 %
  bit          xc_enable_next;

  // TIME AND RESET
  // Everything is sampled at the edge from the values of the cycle before it,
  // which is cycle - 1 when the edge handler runs.
  longint      cycle;
  int          generation;  // block resets so far
  int          reset_left;
  bit          reset_was;  // reset low in the cycle before
  bit          first_after_reset;
  int          first_cycle_fences;  // resets followed by a fence raised in their first cycle

  // AGENTS
  longint      agent_due[AGENTS];  // cycle of the owed acknowledge, or -1
  int          bcast_pending;  // acknowledges still owed for the last broadcast
  longint      bcast_complete;  // cycle of its last acknowledge
  longint      bcast_key;
  int          bcast_count;
  int          bcast_since_reset;  // broadcasts since the last block reset
  bit          turn_check;  // every core holds a fence from the start of each reset interval
  logic [EPOCH_W-1:0] epoch_expect;

  // CORES
  typedef struct {
    bit     active;
    fence_t item;
    longint issue;  // first cycle with valid
    longint taken;  // cycle the engine saw it, after the last reset
    int     bcast_generation;  // generation of its broadcast, or -1
    longint bcast_complete;
    int     sent_generation;  // generation it was sent to the far end in, or -1
    int     far_generation;  // generation of the far end's acknowledge, or -1
    longint far_cycle;
    int     cooldown;
    int     completed;
  } core_t;
  core_t       cores[CORES];
  int          serial;
  longint      latencies[$];
  longint      single_latency;

  // FAR END, RECEIVING THE ENGINE'S REQUESTS
  // It answers in order, one answer a cycle at most, and answers a resync as
  // soon as every earlier answer is out. An answer leaves the moment it is
  // made, so one made during a block reset is lost, as the link rule requires.
  // A request withdrawn before its answer gets none, unless a phase sets
  // far_answers_withdrawn to play a far end that breaks that rule.
  typedef struct {
    xc_req_t request;
    int      generation;
    int      number;
    longint  due;
  } far_item_t;
  far_item_t   far_queue[$];
  int          resync_delay;
  bit          far_answers_withdrawn;
  int          out_number;  // number of the request held now, or -1
  int          far_dropped;  // answers left out for withdrawn requests
  bit          out_prev_valid;
  xc_req_t     out_prev;
  bit          out_acked_prev;  // the request of the cycle before was matched
  int          out_count_generation;  // requests seen in this generation
  logic        out_last_toggle;
  bit          resync_acked;  // the engine took a resync answer in this generation
  longint      far_last_ack;
  longint      out_held_since;
  bit          ack_from_queue;  // the answer driven now was made for a request
  int          ack_generation;
  longint      ack_key;
  int          stale_sent;
  int          requests_seen;
  int          resync_old_matches;  // resyncs matched by an answer made before the last reset

  // FAR END, SENDING REQUESTS TO THE ENGINE
  typedef struct {
    xc_req_t request;
    longint  first;
    longint  withdrawn;
  } in_item_t;
  fence_t      remote_queue[$];
  in_item_t    abandoned[$];
  bit          in_presenting;
  xc_req_t     in_request;
  longint      in_since;
  logic        in_toggle_next;
  bit          in_resync_owed;
  int          in_gap;
  int          remote_bcast_generation[longint];
  longint      remote_bcast_complete[longint];
  int          remote_done;
  int          resyncs_acked;

  // HELPERS
  function automatic fence_t make_fence(bit remote, int number);
    fence_t item;
    item.kind     = fence_e'($urandom_range(2));
    item.has_addr = $urandom_range(1);
    item.addr     = {remote ? REMOTE_TAG : LOCAL_TAG, 28'(number), 32'($urandom)};
    item.has_asid = $urandom_range(1);
    item.asid     = ASID_W'($urandom);
    item.has_vmid = $urandom_range(1);
    item.vmid     = VMID_W'($urandom);
    return item;
  endfunction

  function automatic int agent_delay(int agent);
    if (agent_mode == 0) begin
      if (agent < PORTS) return 2;
      if (agent == WALKER) return 1;
      return 8;
    end
    if (agent_mode == 2 && agent >= PORTS && agent < WALKER && $urandom_range(3) == 0)
      return $urandom_range(300, 200);
    return $urandom_range(24, 1);
  endfunction

  // Acknowledge bits that match neither the request held now nor the next one the engine may raise.
  function automatic xc_ack_t stale_bits();
    xc_ack_t candidate;
    xc_ack_t next_one;
    next_one.resync = (out_count_generation == 0);
    next_one.toggle = (out_count_generation == 0) ? 1'b0 : !out_last_toggle;
    for (int attempt = 0; attempt < 16; attempt++) begin
      candidate = xc_ack_t'($urandom_range(3));
      if (!(out_prev_valid && candidate.resync == out_prev.resync && candidate.toggle == out_prev.toggle)
          && !(candidate == next_one))
        return candidate;
    end
    candidate.resync = !next_one.resync;
    candidate.toggle = 1'b1;
    if (out_prev_valid && candidate.resync == out_prev.resync && candidate.toggle == out_prev.toggle)
      candidate.toggle = 1'b0;
    return candidate;
  endfunction

  // BROADCASTS AND AGENTS
  function automatic void observe_broadcast();
    longint key;
    int source;
    if (!inv_valid) return;
    bcast_count++;
    bcast_since_reset++;
    check(inv.epoch == epoch_expect + EPOCH_W'(1),
          $sformatf("broadcast epoch %0d, expected %0d", inv.epoch, epoch_expect + EPOCH_W'(1)));
    epoch_expect = inv.epoch;
    check(bcast_pending == 0, $sformatf("broadcast with %0d acknowledges still owed", bcast_pending));
    for (int agent = 0; agent < AGENTS; agent++) begin
      if (agent_due[agent] >= 0) fail($sformatf("agent %0d got a broadcast before it acknowledged", agent));
      agent_due[agent] = cycle - 1 + agent_delay(agent);
    end
    bcast_pending  = AGENTS;
    bcast_complete = -1;
    key            = key_of(inv.fence);
    bcast_key      = key;

    if (is_remote(inv.fence)) begin
      bit known;
      known = in_presenting && !in_request.resync && key_of(in_request.fence) == key;
      foreach (abandoned[i]) if (!abandoned[i].request.resync && key_of(abandoned[i].request.fence) == key) known = 1;
      check(known, $sformatf("broadcast of remote fence %h the far end never sent", key));
      if (remote_bcast_generation.exists(key) && remote_bcast_generation[key] == generation)
        fail($sformatf("remote fence %h broadcast twice", key));
      remote_bcast_generation[key] = generation;
      remote_bcast_complete[key]   = -1;
    end else begin
      source = -1;
      foreach (cores[c]) if (cores[c].active && key_of(cores[c].item) == key) source = c;
      if (source < 0) begin
        fail($sformatf("broadcast of fence %h that no core holds", key));
      end else begin
        check(cores[source].item == inv.fence, $sformatf("core %0d fence changed on the way", source));
        if (cores[source].bcast_generation == generation)
          fail($sformatf("core %0d fence broadcast twice", source));
        cores[source].bcast_generation = generation;
        cores[source].bcast_complete   = -1;
        if (turn_check)
          check(bcast_since_reset <= source + 2,
                $sformatf("core %0d fence was broadcast %0d after a reset, bound %0d", source, bcast_since_reset,
                          source + 2));
      end
    end
  endfunction

  // Drives the acknowledges for this cycle and books them to the broadcast.
  function automatic void drive_agents(output logic [AGENTS-1:0] acks);
    acks = '0;
    for (int agent = 0; agent < AGENTS; agent++) begin
      if (agent_due[agent] >= 0 && agent_due[agent] <= cycle) begin
        acks[agent] = 1'b1;
        agent_due[agent] = -1;
        bcast_pending--;
      end
    end
    if (acks != '0 && bcast_pending == 0) begin
      bcast_complete = cycle;
      foreach (cores[c])
        if (cores[c].active && key_of(cores[c].item) == bcast_key && cores[c].bcast_generation == generation)
          cores[c].bcast_complete = cycle;
      if (remote_bcast_complete.exists(bcast_key)) remote_bcast_complete[bcast_key] = cycle;
    end
  endfunction

  // FENCE COMPLETION
  function automatic void observe_done();
    longint now;
    now = cycle - 1;
    for (int c = 0; c < CORES; c++) begin
      if (!fence_done[c]) continue;
      if (!cores[c].active || !fence_valid[c]) begin
        fail($sformatf("core %0d done with no fence", c));
        continue;
      end
      check(cores[c].bcast_generation == generation && cores[c].bcast_complete >= 0
            && cores[c].bcast_complete < now,
            $sformatf("core %0d done before every agent acknowledged its broadcast", c));
      if (xc_enable)
        check(cores[c].far_generation == generation && cores[c].far_cycle < now,
              $sformatf("core %0d done before the far end acknowledged its request", c));
      latencies.push_back(now - cores[c].issue);
      single_latency = now - cores[c].issue;
      cores[c].active   = 0;
      cores[c].cooldown = 1 + (($urandom_range(3) == 0) ? $urandom_range(20) : 0);
      cores[c].completed++;
      passed++;
    end
  endfunction

  // OUTGOING REQUESTS
  function automatic void observe_outgoing();
    bit fresh;
    bit matched;
    longint now;
    now = cycle - 1;
    matched = xc_req_valid_out && xc_ack_valid_in && (xc_ack_in.resync == xc_req_out.resync)
        && (xc_ack_in.toggle == xc_req_out.toggle);
    if (!xc_req_valid_out) begin
      if (out_prev_valid && !out_acked_prev) fail("outgoing request withdrawn without an acknowledge");
      out_prev_valid = 0;
      out_acked_prev = 0;
      out_number     = -1;
      return;
    end
    check(xc_enable, "outgoing request with the port disabled");
    fresh = !out_prev_valid || (xc_req_out != out_prev);
    if (out_prev_valid && out_acked_prev) fail("outgoing valid not low for a cycle after its acknowledge");
    else if (out_prev_valid && fresh) fail("outgoing request changed before its acknowledge");
    if (fresh) begin
      far_item_t item;
      requests_seen++;
      if (out_count_generation == 0)
        check(xc_req_out.resync && !xc_req_out.toggle,
              $sformatf("first request after reset has %s", bits_of(xc_req_out.resync, xc_req_out.toggle)));
      else
        check(!xc_req_out.resync && (xc_req_out.toggle == !out_last_toggle),
              $sformatf("request %s after toggle %0b", bits_of(xc_req_out.resync, xc_req_out.toggle),
                        out_last_toggle));
      if (!xc_req_out.resync) begin
        int source;
        check(resync_acked, "fence sent before the resync was acknowledged");
        check(!is_remote(xc_req_out.fence), "incoming fence forwarded back out");
        source = -1;
        foreach (cores[c])
          if (cores[c].active && key_of(cores[c].item) == key_of(xc_req_out.fence)) source = c;
        if (source < 0) begin
          fail($sformatf("outgoing fence %h that no core holds", key_of(xc_req_out.fence)));
        end else begin
          check(cores[source].item == xc_req_out.fence, $sformatf("core %0d fence changed on the port", source));
          if (cores[source].sent_generation == generation)
            fail($sformatf("core %0d fence sent twice", source));
          cores[source].sent_generation = generation;
          foreach (cores[c])
            if (c != source && cores[c].active && cores[c].sent_generation != generation
                && (cores[c].taken < cores[source].taken || (cores[c].taken == cores[source].taken && c < source)))
              fail($sformatf("core %0d fence sent ahead of core %0d, which was raised first", source, c));
        end
      end
      out_count_generation++;
      out_last_toggle = xc_req_out.toggle;
      item.request    = xc_req_out;
      item.generation = generation;
      item.number     = requests_seen;
      out_number      = requests_seen;
      item.due        = now + (xc_req_out.resync ? resync_delay : $urandom_range(far_delay_max, far_delay_min));
      far_queue.push_back(item);
      out_held_since = now;
    end
    if (now - out_held_since > 20000) begin
      fail("outgoing request held for 20000 cycles");
      out_held_since = now;
    end

    // The engine takes a matching answer whatever it was made for, so check that it was made for this request
    if (matched) begin
      if (xc_req_out.resync) begin
        resync_acked = 1;
        if (!ack_from_queue || ack_generation != generation) resync_old_matches++;
        passed++;
      end else begin
        check(ack_from_queue && ack_generation == generation && ack_key == key_of(xc_req_out.fence),
              $sformatf("fence %h matched by an acknowledge made for another request", key_of(xc_req_out.fence)));
        foreach (cores[c])
          if (cores[c].active && key_of(cores[c].item) == key_of(xc_req_out.fence)) begin
            cores[c].far_generation = generation;
            cores[c].far_cycle      = now;
          end
      end
    end
    out_prev_valid = 1;
    out_prev       = xc_req_out;
    out_acked_prev = matched;
    if (matched) out_number = -1;
  endfunction

  // Answers for this cycle: the far end's, in order, or a stale one.
  function automatic void drive_far_ack(output logic valid, output xc_ack_t ack);
    valid          = 1'b0;
    ack            = '0;
    ack_from_queue = 0;
    while (!far_answers_withdrawn && far_queue.size() != 0 && far_queue[0].due <= cycle
           && far_queue[0].number != out_number) begin
      void'(far_queue.pop_front());
      far_dropped++;
    end
    if (far_queue.size() != 0 && far_queue[0].due <= cycle && cycle > far_last_ack) begin
      far_item_t item;
      item           = far_queue.pop_front();
      valid          = 1'b1;
      ack.resync     = item.request.resync;
      ack.toggle     = item.request.toggle;
      far_last_ack   = cycle;
      ack_from_queue = 1;
      ack_generation = item.generation;
      ack_key        = key_of(item.request.fence);
    end else if ($urandom_range(99) < stale_percent) begin
      valid = 1'b1;
      ack   = stale_bits();
      stale_sent++;
    end
  endfunction

  // INCOMING REQUESTS
  function automatic void observe_incoming_ack();
    longint now;
    now = cycle - 1;
    if (!xc_ack_valid_out) return;
    check(xc_enable, "incoming acknowledge with the port disabled");
    if (in_presenting && xc_ack_out.resync == in_request.resync && xc_ack_out.toggle == in_request.toggle) begin
      if (in_request.resync) begin
        resyncs_acked++;
        passed++;
      end else begin
        longint key;
        key = key_of(in_request.fence);
        check(remote_bcast_generation.exists(key) && remote_bcast_generation[key] == generation
              && remote_bcast_complete[key] >= 0 && remote_bcast_complete[key] < now,
              $sformatf("remote fence %h acknowledged before its broadcast was done", key));
        remote_done++;
      end
      abandoned.delete();
      in_presenting = 0;
      in_gap = $urandom_range(gap_max, 1);
    end else begin
      int found;
      found = -1;
      foreach (abandoned[i])
        if (found < 0 && abandoned[i].request.resync == xc_ack_out.resync
            && abandoned[i].request.toggle == xc_ack_out.toggle)
          found = i;
      if (found < 0) begin
        fail($sformatf("incoming acknowledge %s matches no request", bits_of(xc_ack_out.resync, xc_ack_out.toggle)));
      end else begin
        // One made in the cycle the request fell is legal, later ones are not
        check(cycle <= abandoned[found].withdrawn + 1,
              $sformatf("incoming acknowledge %s for a request withdrawn %0d cycles before",
                        bits_of(xc_ack_out.resync, xc_ack_out.toggle), cycle - abandoned[found].withdrawn));
        for (int i = 0; i <= found; i++) void'(abandoned.pop_front());
        passed++;
      end
    end
  endfunction

  function automatic void drive_incoming(output logic valid, output xc_req_t request);
    // A disabled port has no far end
    if (!xc_enable) begin
      in_presenting = 0;
      in_toggle_next = 1'b0;
      abandoned.delete();
      remote_queue.delete();
      far_queue.delete();
    end
    if (xc_enable && in_presenting && $urandom_range(999) < withdraw_percent) begin
      in_item_t item;
      item.request   = in_request;
      item.first     = in_since;
      item.withdrawn = cycle;
      abandoned.push_back(item);
      in_presenting  = 0;
      in_toggle_next = 1'b0;
      in_resync_owed = 1;
      in_gap         = $urandom_range(3, 1);
    end
    if (!in_presenting && xc_enable) begin
      if (in_gap > 0) begin
        in_gap--;
      end else if (in_resync_owed || remote_queue.size() != 0) begin
        in_request        = '0;
        in_request.toggle = in_toggle_next;
        if (in_resync_owed) begin
          in_request.resync = 1'b1;
          in_resync_owed    = 0;
        end else begin
          in_request.fence = remote_queue.pop_front();
        end
        in_toggle_next = !in_toggle_next;
        in_presenting  = 1;
        in_since       = cycle;
      end
    end
    if (in_presenting && cycle - in_since > FENCE_LIMIT) begin
      fail($sformatf("incoming request %s held %0d cycles", bits_of(in_request.resync, in_request.toggle),
                     cycle - in_since));
      in_since = cycle;
    end
    valid   = in_presenting;
    request = in_presenting ? in_request : xc_req_t'('0);
  endfunction

  // CYCLE STEP
  bit          started;  // the first reset was seen
  int          reset_request;  // reset cycles asked for by the sequence
  int          first_raise_core;  // core that fences in the first cycle after the next reset
  bit [CORES-1:0] raise_request;

  function automatic void raise(int c);
    serial++;
    cores[c].active           = 1;
    cores[c].item             = make_fence(0, serial);
    cores[c].issue            = cycle;
    cores[c].taken            = cycle;
    cores[c].bcast_generation = -1;
    cores[c].sent_generation  = -1;
    cores[c].far_generation   = -1;
    if (first_after_reset) first_cycle_fences++;
  endfunction

  always @(posedge clk) begin
    logic [AGENTS-1:0] acks;
    logic ack_valid;
    xc_ack_t ack;
    logic req_valid;
    xc_req_t request;
    bit drive_low;

    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "shootdown: watchdog expired at cycle %0d", cycle);

    // Observe the cycle before this edge
    if (!started) begin
      started = !rst_n;
    end
    if (!rst_n) begin
      check(!fence_done && !inv_valid && !xc_req_valid_out && !xc_ack_valid_out,
            $sformatf("outputs not quiet in reset (done %h inv %b req %b ack %b)", fence_done, inv_valid,
                      xc_req_valid_out, xc_ack_valid_out));
      if (!reset_was) generation++;
      reset_was            = 1;
      bcast_pending        = 0;
      bcast_since_reset    = 0;
      epoch_expect         = '0;
      out_count_generation = 0;
      resync_acked         = 0;
      out_prev_valid       = 0;
      out_acked_prev       = 0;
      out_number           = -1;
      foreach (agent_due[agent]) agent_due[agent] = -1;
      foreach (cores[c]) cores[c].taken = cycle;
      in_since = cycle;
    end else if (started) begin
      if ($isunknown({fence_done, inv_valid, xc_req_valid_out, xc_ack_valid_out}))
        fail("unknown value on a valid output");
      observe_broadcast();
      observe_done();
      observe_outgoing();
      observe_incoming_ack();
      reset_was = 0;
    end

    // Block reset for the next cycle, the far end is never reset with it
    if (reset_request > 0) begin
      reset_left    = reset_request;
      reset_request = 0;
    end else if (reset_left == 0 && rst_n && $urandom_range(9999) < reset_rate) begin
      reset_left = $urandom_range(4, 1);
    end
    drive_low = reset_left > 0;
    if (reset_left > 0) reset_left--;
    first_after_reset = !rst_n && !drive_low;
    if (drive_low) begin
      foreach (agent_due[agent]) agent_due[agent] = -1;
      bcast_pending = 0;
    end

    // Cores hold a fence until done and drop valid in the cycle after it
    for (int c = 0; c < CORES; c++) begin
      if (cores[c].active && cycle - cores[c].taken > FENCE_LIMIT) begin
        fail($sformatf("core %0d fence not done within %0d cycles", c, FENCE_LIMIT));
        cores[c].taken = cycle;
      end
      if (!cores[c].active) begin
        if (cores[c].cooldown > 0) begin
          cores[c].cooldown--;
        end else if (raise_request[c] || (first_after_reset && first_raise_core == c)
                     || ($urandom_range(999) < fence_percent)) begin
          raise(c);
          raise_request[c] = 0;
        end
      end
    end
    if (first_after_reset) first_raise_core = $urandom_range(CORES - 1);

    drive_agents(acks);
    drive_far_ack(ack_valid, ack);
    drive_incoming(req_valid, request);

    // Remote fences arrive at random
    if (xc_enable && $urandom_range(999) < remote_percent && remote_queue.size() < 4) begin
      serial++;
      remote_queue.push_back(make_fence(1, serial));
    end

    rst_n <= !drive_low;
    if (drive_low) xc_enable <= xc_enable_next;
    for (int c = 0; c < CORES; c++) begin
      fence_valid[c] <= cores[c].active;
      fence[c]       <= cores[c].active ? cores[c].item : fence_t'('0);
    end
    {walker_ack, bank_ack, l1_ack} <= drive_low ? '0 : acks;
    xc_ack_valid_in <= ack_valid;
    xc_ack_in       <= ack;
    xc_req_valid_in <= req_valid;
    xc_req_in       <= request;
  end

  // TEST SEQUENCE
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic settle(int limit);
    int waited;
    bit busy;
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      busy = (bcast_pending != 0) || in_presenting || remote_queue.size() != 0 || far_queue.size() != 0
          || reset_left != 0 || !rst_n;
      foreach (cores[c]) if (cores[c].active) busy = 1;
    end while (busy && waited < limit);
    check(!busy, $sformatf("traffic did not drain within %0d cycles", limit));
  endtask

  task automatic quiet();
    fence_percent    = 0;
    remote_percent   = 0;
    withdraw_percent = 0;
    reset_rate       = 0;
    stale_percent    = 0;
  endtask

  task automatic block_reset(int cycles, int core);
    @(negedge clk);
    reset_request    = cycles;
    first_raise_core = core;
    wait_cycles(cycles + 1);
  endtask

  task automatic raise_now(int c);
    @(negedge clk);
    raise_request[c] = 1;
    @(negedge clk);
  endtask

  initial begin
    longint worst_single;
    passed = 0;
    failed = 0;
    cycle = 0;
    generation = 0;
    serial = 0;
    reset_was = 0;
    reset_left = 0;
    reset_request = 0;
    first_raise_core = -1;
    raise_request = '0;
    first_after_reset = 0;
    first_cycle_fences = 0;
    bcast_pending = 0;
    bcast_count = 0;
    bcast_since_reset = 0;
    turn_check = 0;
    resync_old_matches = 0;
    far_answers_withdrawn = 0;
    out_number = -1;
    far_dropped = 0;
    epoch_expect = '0;
    out_prev_valid = 0;
    out_acked_prev = 0;
    out_count_generation = 0;
    resync_acked = 0;
    far_last_ack = -1;
    ack_from_queue = 0;
    stale_sent = 0;
    requests_seen = 0;
    in_presenting = 0;
    in_toggle_next = 0;
    in_resync_owed = 0;
    in_gap = 0;
    remote_done = 0;
    resyncs_acked = 0;
    foreach (agent_due[agent]) agent_due[agent] = -1;
    foreach (cores[c]) begin
      cores[c].active = 0;
      cores[c].cooldown = 0;
      cores[c].completed = 0;
      cores[c].bcast_generation = -1;
      cores[c].sent_generation = -1;
      cores[c].far_generation = -1;
    end
    quiet();
    agent_mode = 0;
    far_delay_min = FAR_DELAY;
    far_delay_max = FAR_DELAY;
    resync_delay = 0;
    gap_max = 1;
    xc_enable_next = 0;

    // The DUT starts from any state and is reset first
    started = 0;
    rst_n = 1'b0;
    xc_enable = 1'b0;
    fence_valid = '0;
    fence = '0;
    xc_ack_valid_in = 1'b0;
    xc_ack_in = '0;
    xc_req_valid_in = 1'b0;
    xc_req_in = '0;
    {walker_ack, bank_ack, l1_ack} = '0;
    reset_left = 3;
    wait_cycles(5);

    // Local fences only, fixed agent latencies
    fence_percent = 20;
    wait_cycles(3000);
    quiet();
    settle(2000);

    // Single fences with the far end answering 16 cycles after it sees a request
    xc_enable_next = 1;
    block_reset(2, -1);
    wait_cycles(40);
    worst_single = 0;
    for (int round = 0; round < 16; round++) begin
      raise_now(round % CORES);
      settle(500);
      if (single_latency > worst_single) worst_single = single_latency;
    end
    check(worst_single <= SINGLE_TARGET,
          $sformatf("single fence took %0d cycles, target %0d", worst_single, SINGLE_TARGET));
    $display("shootdown: single fence with the far end at %0d cycles: %0d cycles", FAR_DELAY, worst_single);

    // Every core at once, with the far end sending too
    for (int round = 0; round < 4; round++) begin
      int completed_before[CORES];
      agent_mode = round % 2;
      foreach (cores[c]) completed_before[c] = cores[c].completed;
      serial++;
      remote_queue.push_back(make_fence(1, serial));
      serial++;
      remote_queue.push_back(make_fence(1, serial));
      @(negedge clk);
      raise_request = '1;
      settle(3000);
      foreach (cores[c])
        check(cores[c].completed == completed_before[c] + 1,
              $sformatf("core %0d retired %0d fences of one", c, cores[c].completed - completed_before[c]));
    end
    agent_mode = 0;

    // Stale acknowledge after a reset that dropped an outgoing request
    far_answers_withdrawn = 1;
    far_delay_min = 60;
    far_delay_max = 60;
    raise_now(1);
    wait_cycles(30);
    check(xc_req_valid_out && !xc_req_out.resync, "core 1 fence is on the port before the reset");
    block_reset(2, 0);
    far_delay_min = FAR_DELAY;
    far_delay_max = FAR_DELAY;
    settle(1000);
    far_answers_withdrawn = 0;

    // Resync answered late, fences waiting behind it
    resync_delay = 200;
    block_reset(1, 3);
    for (int c = 0; c < CORES; c++) if ($urandom_range(1)) raise_request[c] = 1;
    wait_cycles(150);
    foreach (cores[c])
      check(!cores[c].active || cores[c].sent_generation != generation,
            $sformatf("core %0d fence sent before the resync came back", c));
    settle(3000);
    resync_delay = 0;

    // Resets closer than one round of broadcasts, with every core and the far end fencing
    begin
      int remote_before;
      remote_before = remote_done;
      for (int i = 0; i < 3; i++) begin
        serial++;
        remote_queue.push_back(make_fence(1, serial));
      end
      wait_cycles(2);
      raise_request = '1;
      wait_cycles(2);
      turn_check = 1;
      for (int round = 0; round < 12; round++) begin
        block_reset(2, -1);
        wait_cycles(16);
      end
      turn_check = 0;
      check(remote_done >= remote_before + 3,
            $sformatf("far end served %0d of 3 fences under frequent resets", remote_done - remote_before));
      settle(3000);
    end

    // A second reset while the first resync is outstanding. The far end answers
    // that resync late, or while the block is in reset, and then the fences.
    far_answers_withdrawn = 1;
    for (int gap = 2; gap <= 16; gap += 2) begin
      resync_delay = 12;
      block_reset(2, -1);
      wait_cycles(gap);
      check(!xc_req_valid_out || xc_req_out.resync, "fence sent before the first resync came back");
      resync_delay = 0;
      block_reset(1 + gap % 3, gap % CORES);
      for (int c = 0; c < CORES; c++) if ($urandom_range(1)) raise_request[c] = 1;
      settle(2000);
    end
    check(resync_old_matches > 0, "no resync was matched by the answer to the one before a reset");
    far_answers_withdrawn = 0;

    // Two close resets and a third while a fence is out, every answer late. A
    // far end that answered withdrawn requests would retire the fence after
    // the third reset on the answer to the one before it.
    for (int round = 0; round < 4; round++) begin
      int dropped_before;
      dropped_before = far_dropped;
      resync_delay   = 30;
      far_delay_min  = 50;
      far_delay_max  = 50;
      block_reset(2, -1);
      wait_cycles(6);
      resync_delay = 60;
      block_reset(2, -1);
      raise_request[round%CORES] = 1;
      wait_cycles(36 + 2 * round);
      block_reset(2, (round + 1) % CORES);
      settle(2000);
      check(far_dropped >= dropped_before + 2, "the far end answered a withdrawn request");
    end
    resync_delay  = 0;
    far_delay_min = FAR_DELAY;
    far_delay_max = FAR_DELAY;

    // Random traffic with stale acknowledges, far-end resets and block resets
    for (int phase = 0; phase < 6; phase++) begin
      agent_mode       = 1 + (phase % 2);
      fence_percent    = $urandom_range(60, 5);
      remote_percent   = $urandom_range(40, 2);
      withdraw_percent = $urandom_range(4);
      stale_percent    = $urandom_range(10);
      far_delay_min    = $urandom_range(8, 1);
      far_delay_max    = far_delay_min + $urandom_range(60);
      gap_max          = $urandom_range(3, 1);
      reset_rate       = $urandom_range(8, 1);
      xc_enable_next   = (phase != 3);
      wait_cycles(12000);
      quiet();
      settle(8000);
    end

    // Port disabled across a reset
    xc_enable_next = 0;
    block_reset(2, 5);
    agent_mode = 1;
    fence_percent = 30;
    wait_cycles(2000);
    quiet();
    settle(3000);

    check(first_cycle_fences > 0, "no fence was raised in the first cycle after a reset");
    check(stale_sent > 0, "no stale acknowledge was sent");
    $display("shootdown: %0d broadcasts, %0d fences, %0d remote fences, %0d resyncs, %0d stale acks, %0d resets",
             bcast_count, latencies.size(), remote_done, resyncs_acked, stale_sent, generation);
    $display("shootdown: %0d resyncs matched by the answer to a resync sent before a reset", resync_old_matches);
    $display("shootdown: %0d answers left out for withdrawn requests", far_dropped);
    $display("shootdown: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
