-- Epoch shootdown and cross-cluster acknowledge protocol of two clusters.

-- SIZES
const
  NUM_PAGES: 2;
  EPOCH_MOD: 8;
  ACK_DEPTH: 3;
  FAR: 1;

type
  ClusterId: 0..1;  -- cluster 0 has real agents, cluster 1 only its engine
  CoreId: 0..1;
  PageId: 0..NUM_PAGES-1;
  Epoch: 0..EPOCH_MOD-1;
  Bit: 0..1;
  FenceCount: 0..MAX_FENCES;
  ResetCount: 0..MAX_RESETS;

  FenceKind: enum { FENCE_ADDR, FENCE_WIDE, FENCE_GVMA };

  -- FENCE_ADDR is HFENCE.VVMA with an address, FENCE_WIDE is HFENCE.VVMA
  -- without one, FENCE_GVMA is HFENCE.GVMA at the guest page-table page
  Fence: record
    kind: FenceKind;
    page: PageId;  -- FENCE_ADDR only
  end;

  -- page tables: one non-leaf PTE, a leaf per page, the G-stage leaf of the
  -- guest page-table page; each field counts writes
  Memory: record
    nonleaf: Bit;
    leaf: array[PageId] of Bit;
    gstage: Bit;
  end;

  -- what a translation was built from
  Version: record
    nonleaf: Bit;
    leaf: Bit;
    gstage: Bit;
  end;

  Entry: record
    valid: boolean;
    version: Version;
  end;

  CoreState: record
    busy: boolean;      -- fence request held on the bus
    fence: Fence;
    snapshot: Memory;   -- memory when the request was raised
    issued: FenceCount;
    far_seen: boolean;  -- far end finished this request
  end;

  ServeState: enum { SERVE_NONE, SERVE_LOCAL, SERVE_REMOTE };
  RxState: enum { RX_NONE, RX_QUEUED, RX_ACTIVE };

  Engine: record
    epoch: Epoch;
    serve: ServeState;
    serve_core: CoreId;
    local_done: array[CoreId] of boolean;
    far_done: array[CoreId] of boolean;
    agents_busy: boolean;  -- far cluster agents still cleaning up
    resets: ResetCount;

    -- outgoing request
    tx_valid: boolean;
    tx_resync: boolean;
    tx_toggle: Bit;
    tx_core: CoreId;
    tx_seq: FenceCount;
    toggle_next: Bit;
    resync_owed: boolean;

    -- incoming request
    rx_seen: boolean;  -- the request held at the input was taken
    rx_fell: boolean;  -- that request was withdrawn before its acknowledge
    rx_state: RxState;
    rx_resync: boolean;
    rx_toggle: Bit;
    rx_fence: Fence;
    rx_core: CoreId;
    rx_seq: FenceCount;
  end;

  Ack: record
    resync: boolean;
    toggle: Bit;
  end;

  AckQueue: record
    count: 0..ACK_DEPTH;
    item: array[0..ACK_DEPTH-1] of Ack;
  end;

  WalkState: enum {
    WALK_IDLE,
    WALK_START,     -- translate the guest page-table page
    WALK_GREAD,     -- G-stage PTE read outstanding
    WALK_NONLEAF,
    WALK_NLREAD,    -- first-stage non-leaf read outstanding
    WALK_LEAF,
    WALK_LEAFREAD,  -- first-stage leaf read outstanding
    WALK_HAVE       -- leaf known, answer ready
  };

  Walk: record
    state: WalkState;
    page: PageId;
    epoch: Epoch;
    read_epoch: Epoch;
    version: Version;
    overtaken: boolean;
    pending: array[PageId] of boolean;  -- address fences seen during a first-stage read
    fence_seen: boolean;                -- a broadcast landed during the read
  end;

  TrackState: enum { TRACK_FREE, TRACK_WALK, TRACK_FILL };

-- STATE
var
  mem: Memory;
  legal: Memory;  -- oldest version a new lookup may still return
  core: array[ClusterId] of array[CoreId] of CoreState;
  engine: array[ClusterId] of Engine;
  ackq: array[ClusterId] of AckQueue;  -- acknowledges travelling to a cluster

  -- lookup in the single L1 MSHR
  lookup: record
    busy: boolean;
    page: PageId;
    least: Version;
  end;

  l1: record
    epoch: Epoch;
    entry: array[PageId] of Entry;
    ack_owed: boolean;
  end;

  miss_msg: record valid: boolean; page: PageId; end;
  bank_ans: record valid: boolean; page: PageId; version: Version; epoch: Epoch; end;

  bank: record
    epoch: Epoch;
    entry: array[PageId] of Entry;
    cleaning: boolean;
    inv: Fence;
  end;

  bank_miss: record valid: boolean; page: PageId; end;

  tracker: record
    state: TrackState;
    page: PageId;
  end;

  fill: record valid: boolean; page: PageId; version: Version; epoch: Epoch; end;
  report: record valid: boolean; dropped: boolean; end;

  walker: record
    epoch: Epoch;
    ack_owed: boolean;
    walk: Walk;
    pwc_valid: boolean;
    pwc: Bit;
    gtlb_valid: boolean;
    gtlb: Bit;
  end;

-- HELPERS
function covers(f: Fence; page: PageId): boolean;
begin
  return f.kind != FENCE_ADDR | f.page = page;
end;

function newer(a: Bit; b: Bit): Bit;
begin
  if a > b then
    return a;
  end;
  return b;
end;

function next_epoch(e: Epoch): Epoch;
begin
  return (e + 1) % EPOCH_MOD;
end;

function fences_left(c: ClusterId; k: CoreId): boolean;
begin
  if STORM then
    return c = 0;
  end;
  if c = FAR then
    return k = 0 & core[c][k].issued < FAR_FENCES;
  end;
  return k < FENCE_CORES & core[c][k].issued < MAX_FENCES;
end;

function messages_idle(): boolean;
begin
  return !miss_msg.valid & !bank_ans.valid & !bank_miss.valid & !fill.valid & !report.valid;
end;

function read_outstanding(): boolean;
begin
  return walker.walk.state = WALK_GREAD | walker.walk.state = WALK_NLREAD | walker.walk.state = WALK_LEAFREAD;
end;

function agents_idle(c: ClusterId): boolean;
begin
  if c = FAR then
    return !engine[c].agents_busy;
  end;
  return !l1.ack_owed & !bank.cleaning & !walker.ack_owed;
end;

procedure clear_entry(var e: Entry);
begin
  e.valid := false;
  undefine e.version;
end;

procedure push_ack(c: ClusterId; resync: boolean; toggle: Bit);
begin
  assert ackq[c].count < ACK_DEPTH "acknowledge queue overflow";
  ackq[c].item[ackq[c].count].resync := resync;
  ackq[c].item[ackq[c].count].toggle := toggle;
  ackq[c].count := ackq[c].count + 1;
end;

procedure pop_ack(c: ClusterId);
begin
  for i: 0..ACK_DEPTH-2 do
    ackq[c].item[i] := ackq[c].item[i+1];
  end;
  undefine ackq[c].item[ACK_DEPTH-1];
  ackq[c].count := ackq[c].count - 1;
end;

procedure walk_clear();
begin
  undefine walker.walk;
  walker.walk.state := WALK_IDLE;
end;

procedure walk_begin(page: PageId);
begin
  undefine walker.walk;
  walker.walk.state := WALK_START;
  walker.walk.page := page;
  walker.walk.epoch := walker.epoch;
  walker.walk.overtaken := false;
  for p: PageId do
    walker.walk.pending[p] := false;
  end;
  walker.walk.fence_seen := false;
end;

-- restart keeps nothing the walk has read
procedure walk_restart();
begin
  walk_begin(walker.walk.page);
end;

-- the request held at the input of cluster c falls
procedure withdraw(c: ClusterId);
begin
  engine[c].rx_seen := false;
  if engine[c].rx_state != RX_NONE then
    engine[c].rx_fell := true;
  end;
end;

-- BROADCAST TO THE DETAILED CLUSTER
procedure snoop_walk(f: Fence);
begin
  if walker.walk.state = WALK_IDLE then
    return;
  end;
  if read_outstanding() then
    walker.walk.fence_seen := true;
  end;
  if f.kind != FENCE_ADDR then
    walker.walk.overtaken := true;
  elsif walker.walk.state = WALK_HAVE then
    if f.page = walker.walk.page then
      walker.walk.overtaken := true;
    else
      walker.walk.epoch := walker.epoch;
    end;
  elsif OLD_SNOOP then
    -- before the leaf is known, compare at the largest page the walk can still
    -- produce, which covers every page of the model
    walker.walk.overtaken := true;
  else
    if walker.walk.state = WALK_NLREAD | walker.walk.state = WALK_LEAFREAD then
      walker.walk.pending[f.page] := true;
    end;
    walker.walk.epoch := walker.epoch;
  end;
end;

procedure broadcast_local(f: Fence; e: Epoch);
begin
  l1.epoch := e;
  for p: PageId do
    if covers(f, p) then
      clear_entry(l1.entry[p]);
    end;
  end;
  l1.ack_owed := true;

  bank.epoch := e;
  bank.cleaning := true;
  bank.inv := f;

  walker.epoch := e;
  if f.kind != FENCE_ADDR then
    walker.pwc_valid := false;
    undefine walker.pwc;
  end;
  if f.kind = FENCE_GVMA then
    walker.gtlb_valid := false;
    undefine walker.gtlb;
  end;
  snoop_walk(f);
  walker.ack_owed := true;
end;

procedure broadcast(c: ClusterId; f: Fence);
begin
  engine[c].epoch := next_epoch(engine[c].epoch);
  if c = FAR then
    engine[c].agents_busy := true;
  else
    broadcast_local(f, engine[c].epoch);
  end;
end;

-- RESET
procedure reset_engine(c: ClusterId);
var r: ResetCount;
begin
  r := engine[c].resets;
  undefine engine[c];
  engine[c].resets := r;
  engine[c].epoch := 0;
  engine[c].serve := SERVE_NONE;
  for k: CoreId do
    engine[c].local_done[k] := false;
    engine[c].far_done[k] := false;
  end;
  engine[c].agents_busy := false;
  engine[c].tx_valid := false;
  engine[c].toggle_next := 0;
  engine[c].resync_owed := RESYNC;
  engine[c].rx_seen := false;
  engine[c].rx_fell := false;
  engine[c].rx_state := RX_NONE;
end;

procedure reset_local_agents();
begin
  undefine lookup;
  lookup.busy := false;
  undefine l1;
  l1.epoch := 0;
  l1.ack_owed := false;
  for p: PageId do
    clear_entry(l1.entry[p]);
    clear_entry(bank.entry[p]);
  end;
  undefine miss_msg;
  miss_msg.valid := false;
  undefine bank_ans;
  bank_ans.valid := false;
  bank.epoch := 0;
  bank.cleaning := false;
  undefine bank.inv;
  undefine bank_miss;
  bank_miss.valid := false;
  undefine tracker;
  tracker.state := TRACK_FREE;
  undefine fill;
  fill.valid := false;
  undefine report;
  report.valid := false;
  walker.epoch := 0;
  walker.ack_owed := false;
  walk_clear();
  walker.pwc_valid := false;
  undefine walker.pwc;
  walker.gtlb_valid := false;
  undefine walker.gtlb;
end;

startstate
begin
  mem.nonleaf := 0;
  for p: PageId do
    mem.leaf[p] := 0;
  end;
  mem.gstage := 0;
  legal := mem;
  for c: ClusterId do
    for k: CoreId do
      undefine core[c][k];
      core[c][k].busy := false;
      core[c][k].issued := 0;
    end;
    undefine engine[c];
    engine[c].resets := 0;
    reset_engine(c);
    undefine ackq[c];
    ackq[c].count := 0;
  end;
  reset_local_agents();
end;

-- PAGE-TABLE WRITES
ruleset p: PageId do
  rule "write leaf"
    WRITE_LEAF & mem.leaf[p] = 0
  ==>
  begin
    mem.leaf[p] := 1;
  end;
end;

rule "write nonleaf"
  WRITE_NONLEAF & mem.nonleaf = 0
==>
begin
  mem.nonleaf := 1;
end;

rule "remap guest page-table page"
  WRITE_GSTAGE & mem.gstage = 0
==>
begin
  mem.gstage := 1;
end;

-- LOOKUPS
ruleset p: PageId do
  rule "lookup"
    LOOKUPS & !lookup.busy & (!STORM | p = 0)
  ==>
  begin
    if l1.entry[p].valid then
      assert l1.entry[p].version.nonleaf >= legal.nonleaf &
             l1.entry[p].version.leaf >= legal.leaf[p] &
             l1.entry[p].version.gstage >= legal.gstage "L1 hit older than a completed fence";
    else
      lookup.busy := true;
      lookup.page := p;
      lookup.least.nonleaf := legal.nonleaf;
      lookup.least.leaf := legal.leaf[p];
      lookup.least.gstage := legal.gstage;
      assert !miss_msg.valid "second miss from one MSHR";
      miss_msg.valid := true;
      miss_msg.page := p;
    end;
  end;
end;

rule "bank lookup hit"
  miss_msg.valid & bank.entry[miss_msg.page].valid &
  !(bank.cleaning & covers(bank.inv, miss_msg.page)) & !bank_ans.valid
==>
begin
  bank_ans.valid := true;
  bank_ans.page := miss_msg.page;
  bank_ans.version := bank.entry[miss_msg.page].version;
  bank_ans.epoch := bank.epoch;
  undefine miss_msg;
  miss_msg.valid := false;
end;

rule "bank lookup miss"
  miss_msg.valid &
  (!bank.entry[miss_msg.page].valid | (bank.cleaning & covers(bank.inv, miss_msg.page))) &
  !bank_miss.valid
==>
begin
  bank_miss.valid := true;
  bank_miss.page := miss_msg.page;
  undefine miss_msg;
  miss_msg.valid := false;
end;

rule "L1 takes answer"
  bank_ans.valid
==>
begin
  assert lookup.busy & lookup.page = bank_ans.page "answer the L1 does not expect";
  if bank_ans.epoch != l1.epoch then
    assert !miss_msg.valid "second miss from one MSHR";
    miss_msg.valid := true;
    miss_msg.page := lookup.page;
  else
    assert bank_ans.version.nonleaf >= lookup.least.nonleaf &
           bank_ans.version.leaf >= lookup.least.leaf &
           bank_ans.version.gstage >= lookup.least.gstage "answer older than a completed fence";
    l1.entry[bank_ans.page].valid := true;
    l1.entry[bank_ans.page].version := bank_ans.version;
    undefine lookup;
    lookup.busy := false;
  end;
  undefine bank_ans;
  bank_ans.valid := false;
end;

-- MISS PATH
rule "tracker takes miss"
  bank_miss.valid & tracker.state = TRACK_FREE
==>
begin
  assert walker.walk.state = WALK_IDLE "walk context busy without a tracker entry";
  tracker.state := TRACK_WALK;
  tracker.page := bank_miss.page;
  walk_begin(bank_miss.page);
  undefine bank_miss;
  bank_miss.valid := false;
end;

rule "walk restarts"
  walker.walk.state != WALK_IDLE & walker.walk.overtaken & !read_outstanding()
==>
begin
  walk_restart();
end;

rule "walk translates table page"
  walker.walk.state = WALK_START & !walker.walk.overtaken
==>
begin
  if walker.gtlb_valid then
    walker.walk.version.gstage := walker.gtlb;
    walker.walk.state := WALK_NONLEAF;
  else
    walker.walk.version.gstage := mem.gstage;
    walker.walk.read_epoch := walker.epoch;
    walker.walk.fence_seen := false;
    walker.walk.state := WALK_GREAD;
  end;
end;

rule "G-stage read returns"
  walker.walk.state = WALK_GREAD & (!STORM | walker.walk.fence_seen)
==>
begin
  if walker.walk.overtaken then
    walk_restart();
  else
    if walker.walk.read_epoch = walker.epoch then
      walker.gtlb_valid := true;
      walker.gtlb := walker.walk.version.gstage;
    end;
    undefine walker.walk.read_epoch;
    walker.walk.state := WALK_NONLEAF;
  end;
end;

rule "walk reads non-leaf"
  walker.walk.state = WALK_NONLEAF & !walker.walk.overtaken
==>
begin
  if walker.pwc_valid then
    walker.walk.version.nonleaf := walker.pwc;
    walker.walk.state := WALK_LEAF;
  else
    walker.walk.version.nonleaf := mem.nonleaf;
    walker.walk.read_epoch := walker.epoch;
    walker.walk.fence_seen := false;
    walker.walk.state := WALK_NLREAD;
  end;
end;

rule "non-leaf read returns"
  walker.walk.state = WALK_NLREAD & (!STORM | walker.walk.fence_seen)
==>
begin
  if walker.walk.overtaken then
    walk_restart();
  else
    -- a valid pointer is not covered by an address fence
    for p: PageId do
      walker.walk.pending[p] := false;
    end;
    if walker.walk.read_epoch = walker.epoch then
      walker.pwc_valid := true;
      walker.pwc := walker.walk.version.nonleaf;
    end;
    undefine walker.walk.read_epoch;
    walker.walk.state := WALK_LEAF;
  end;
end;

rule "walk reads leaf"
  walker.walk.state = WALK_LEAF & !walker.walk.overtaken
==>
begin
  walker.walk.version.leaf := mem.leaf[walker.walk.page];
  walker.walk.read_epoch := walker.epoch;
  walker.walk.fence_seen := false;
  walker.walk.state := WALK_LEAFREAD;
end;

rule "leaf read returns"
  walker.walk.state = WALK_LEAFREAD & (!STORM | walker.walk.fence_seen)
==>
begin
  if walker.walk.overtaken | walker.walk.pending[walker.walk.page] then
    walk_restart();
  else
    for p: PageId do
      walker.walk.pending[p] := false;
    end;
    undefine walker.walk.read_epoch;
    walker.walk.state := WALK_HAVE;
  end;
end;

rule "walk done"
  walker.walk.state = WALK_HAVE & !walker.walk.overtaken & !fill.valid
==>
begin
  assert tracker.state = TRACK_WALK "walk done without a tracker entry";
  fill.valid := true;
  fill.page := walker.walk.page;
  fill.version := walker.walk.version;
  fill.epoch := walker.walk.epoch;
  tracker.state := TRACK_FILL;
  walk_clear();
end;

rule "bank fill"
  fill.valid & !report.valid & !bank_ans.valid
==>
begin
  report.valid := true;
  if fill.epoch != bank.epoch then
    report.dropped := true;
  else
    report.dropped := false;
    bank.entry[fill.page].valid := true;
    bank.entry[fill.page].version := fill.version;
    bank_ans.valid := true;
    bank_ans.page := fill.page;
    bank_ans.version := fill.version;
    bank_ans.epoch := bank.epoch;
  end;
  undefine fill;
  fill.valid := false;
end;

rule "tracker takes fill report"
  report.valid
==>
begin
  assert tracker.state = TRACK_FILL "fill report the tracker does not expect";
  if report.dropped then
    assert walker.walk.state = WALK_IDLE "walk context busy at a dropped fill";
    tracker.state := TRACK_WALK;
    walk_begin(tracker.page);
  else
    undefine tracker;
    tracker.state := TRACK_FREE;
  end;
  undefine report;
  report.valid := false;
end;

-- AGENT CLEANUP
-- with no traffic the three agents finish together
rule "local agents acknowledge together"
  !LOOKUPS & l1.ack_owed
==>
begin
  l1.ack_owed := false;
  for p: PageId do
    clear_entry(bank.entry[p]);
  end;
  bank.cleaning := false;
  undefine bank.inv;
  walker.ack_owed := false;
end;

rule "L1 acknowledges"
  LOOKUPS & l1.ack_owed
==>
begin
  l1.ack_owed := false;
end;

rule "bank set read or sweep done"
  LOOKUPS & bank.cleaning
==>
begin
  for p: PageId do
    if covers(bank.inv, p) then
      clear_entry(bank.entry[p]);
    end;
  end;
  bank.cleaning := false;
  undefine bank.inv;
end;

rule "walker pool acknowledges"
  LOOKUPS & walker.ack_owed
==>
begin
  walker.ack_owed := false;
end;

rule "far agents acknowledge"
  engine[FAR].agents_busy
==>
begin
  engine[FAR].agents_busy := false;
end;

-- SHOOTDOWN ENGINES
ruleset c: ClusterId; k: CoreId; kind: FenceKind; p: PageId do
  rule "core raises fence"
    !core[c][k].busy & fences_left(c, k) &
    (kind = FENCE_ADDR | p = 0) &
    (kind != FENCE_ADDR | ALLOW_ADDR) &
    (kind != FENCE_WIDE | ALLOW_WIDE) &
    (kind != FENCE_GVMA | ALLOW_GVMA) &
    (!STORM | (kind = FENCE_ADDR & p = 1 & k = 0)) &
    (kind != FENCE_GVMA | c != FAR)
  ==>
  begin
    core[c][k].busy := true;
    core[c][k].fence.kind := kind;
    if kind = FENCE_ADDR then
      core[c][k].fence.page := p;
    else
      undefine core[c][k].fence.page;
    end;
    core[c][k].snapshot := mem;
    if !STORM then
      core[c][k].issued := core[c][k].issued + 1;
    end;
    core[c][k].far_seen := false;
  end;
end;

ruleset c: ClusterId; k: CoreId do
  rule "engine takes local fence"
    engine[c].serve = SERVE_NONE & core[c][k].busy & !engine[c].local_done[k] &
    (!STORM | (messages_idle() & !(read_outstanding() & walker.walk.fence_seen)))
  ==>
  begin
    engine[c].serve := SERVE_LOCAL;
    engine[c].serve_core := k;
    broadcast(c, core[c][k].fence);
  end;
end;

ruleset c: ClusterId do
  rule "engine takes remote fence"
    engine[c].serve = SERVE_NONE & engine[c].rx_state = RX_QUEUED
  ==>
  begin
    engine[c].serve := SERVE_REMOTE;
    engine[c].rx_state := RX_ACTIVE;
    broadcast(c, engine[c].rx_fence);
  end;
end;

ruleset c: ClusterId do
  rule "agents all acknowledged"
    engine[c].serve != SERVE_NONE & agents_idle(c)
  ==>
  begin
    if engine[c].serve = SERVE_LOCAL then
      engine[c].local_done[engine[c].serve_core] := true;
    else
      -- the far end learns the fence is done everywhere here
      if core[1-c][engine[c].rx_core].busy &
         core[1-c][engine[c].rx_core].issued = engine[c].rx_seq then
        core[1-c][engine[c].rx_core].far_seen := true;
      end;
      if !(SUPPRESS & engine[c].rx_fell) then
        push_ack(1-c, false, engine[c].rx_toggle);
      end;
      engine[c].rx_state := RX_NONE;
      undefine engine[c].rx_fence;
      undefine engine[c].rx_core;
      undefine engine[c].rx_seq;
    end;
    engine[c].serve := SERVE_NONE;
    undefine engine[c].serve_core;
  end;
end;

ruleset c: ClusterId; k: CoreId do
  rule "fence done"
    core[c][k].busy & engine[c].local_done[k] & (engine[c].far_done[k] | !XC_ENABLE)
  ==>
  begin
    assert !XC_ENABLE | core[c][k].far_seen "fence done before the far end finished it";
    alias s: core[c][k].snapshot do
      switch core[c][k].fence.kind
      case FENCE_ADDR:
        legal.leaf[core[c][k].fence.page] := newer(legal.leaf[core[c][k].fence.page], s.leaf[core[c][k].fence.page]);
      case FENCE_WIDE:
        legal.nonleaf := newer(legal.nonleaf, s.nonleaf);
        for p: PageId do
          legal.leaf[p] := newer(legal.leaf[p], s.leaf[p]);
        end;
      case FENCE_GVMA:
        legal.gstage := newer(legal.gstage, s.gstage);
      endswitch;
    end;
    engine[c].local_done[k] := false;
    engine[c].far_done[k] := false;
    undefine core[c][k].fence;
    undefine core[c][k].snapshot;
    core[c][k].far_seen := false;
    core[c][k].busy := false;
  end;
end;

-- CROSS-CLUSTER PORT
ruleset c: ClusterId do
  rule "send resync"
    XC_ENABLE & !engine[c].tx_valid & engine[c].resync_owed
  ==>
  begin
    engine[c].tx_valid := true;
    engine[c].tx_resync := true;
    engine[c].tx_toggle := engine[c].toggle_next;
    engine[c].toggle_next := 1 - engine[c].toggle_next;
  end;
end;

ruleset c: ClusterId; k: CoreId do
  rule "send fence"
    XC_ENABLE & !engine[c].tx_valid & !engine[c].resync_owed &
    core[c][k].busy & !engine[c].far_done[k]
  ==>
  begin
    engine[c].tx_valid := true;
    engine[c].tx_resync := false;
    engine[c].tx_toggle := engine[c].toggle_next;
    engine[c].toggle_next := 1 - engine[c].toggle_next;
    engine[c].tx_core := k;
    engine[c].tx_seq := core[c][k].issued;
  end;
end;

ruleset c: ClusterId do
  rule "take incoming request"
    engine[1-c].tx_valid & !engine[c].rx_seen & engine[c].rx_state = RX_NONE
  ==>
  begin
    engine[c].rx_seen := true;
    engine[c].rx_fell := false;
    engine[c].rx_resync := engine[1-c].tx_resync;
    engine[c].rx_toggle := engine[1-c].tx_toggle;
    if engine[1-c].tx_resync then
      push_ack(1-c, true, engine[1-c].tx_toggle);
    else
      engine[c].rx_state := RX_QUEUED;
      engine[c].rx_fence := core[1-c][engine[1-c].tx_core].fence;
      engine[c].rx_core := engine[1-c].tx_core;
      engine[c].rx_seq := engine[1-c].tx_seq;
    end;
  end;
end;

ruleset c: ClusterId do
  rule "acknowledge arrives"
    ackq[c].count > 0
  ==>
  begin
    if engine[c].tx_valid &
       engine[c].tx_toggle = ackq[c].item[0].toggle &
       (!RESYNC | engine[c].tx_resync = ackq[c].item[0].resync) then
      if engine[c].tx_resync then
        engine[c].resync_owed := false;
      else
        engine[c].far_done[engine[c].tx_core] := true;
      end;
      -- valid is low for a cycle before the next request
      engine[c].tx_valid := false;
      undefine engine[c].tx_resync;
      undefine engine[c].tx_toggle;
      undefine engine[c].tx_core;
      undefine engine[c].tx_seq;
      withdraw(1-c);
    end;
    pop_ack(c);
  end;
end;

ruleset c: ClusterId do
  rule "cluster reset"
    engine[c].resets < MAX_RESETS & (c = FAR | RESET_LOCAL) & (c != FAR | RESET_FAR)
  ==>
  begin
    if engine[c].tx_valid then
      withdraw(1-c);
    end;
    if ACKS_DIE_AT_RESET then
      undefine ackq[c];
      ackq[c].count := 0;
    end;
    engine[c].resets := engine[c].resets + 1;
    reset_engine(c);
    if c != FAR then
      reset_local_agents();
    end;
  end;
end;

-- PROPERTIES
invariant "agents differ by at most one epoch"
  l1.epoch = bank.epoch & bank.epoch = walker.epoch & walker.epoch = engine[0].epoch;

invariant "one broadcast at a time"
  forall c: ClusterId do
    engine[c].serve = SERVE_NONE -> agents_idle(c)
  end;

invariant "cached translations are not older than completed fences"
  forall p: PageId do
    (l1.entry[p].valid ->
      (l1.entry[p].version.leaf >= legal.leaf[p] &
       l1.entry[p].version.nonleaf >= legal.nonleaf &
       l1.entry[p].version.gstage >= legal.gstage)) &
    ((bank.entry[p].valid & !(bank.cleaning & covers(bank.inv, p))) ->
      (bank.entry[p].version.leaf >= legal.leaf[p] &
       bank.entry[p].version.nonleaf >= legal.nonleaf &
       bank.entry[p].version.gstage >= legal.gstage))
  end;

liveness "every fence retires"
  forall c: ClusterId do
    forall k: CoreId do
      !core[c][k].busy
    end
  end;

liveness "every miss is answered"
  !lookup.busy;

liveness "everything drains"
  messages_idle() & tracker.state = TRACK_FREE & walker.walk.state = WALK_IDLE &
  forall c: ClusterId do
    engine[c].serve = SERVE_NONE & agents_idle(c) & ackq[c].count = 0 &
    engine[c].rx_state = RX_NONE & !engine[c].tx_valid &
    (!XC_ENABLE | !engine[c].resync_owed)
  end;
