-- Epoch shootdown and cross-cluster acknowledge protocol of two clusters.

-- SIZES
const
  REGION_PAGES: 2;  -- pages in the region of the level-1 PTE
  NUM_PAGES: REGION_PAGES + OUTSIDE_PAGES;
  EPOCH_MOD: 8;
  ACK_DEPTH: 3;
  FAR: 1;
  ANSWER_AGE_LIMIT: 3;
  AGE_MAX: 7;

type
  ClusterId: 0..1;  -- cluster 0 has real agents, cluster 1 only its engine
  CoreId: 0..1;
  MshrId: 0..MSHRS-1;
  PageId: 0..NUM_PAGES-1;
  Level: 0..1;
  Age: 0..AGE_MAX;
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

  -- page tables: one level-1 PTE, a leaf per page, the G-stage leaf of the
  -- guest page-table page; each field counts writes. The level-1 PTE is a
  -- pointer, or with FAULTS invalid before its write and a 2 MiB leaf after.
  Memory: record
    nonleaf: Bit;
    leaf: array[PageId] of Bit;
    gstage: Bit;
  end;

  -- what an answer was built from, and where its walk stopped
  Version: record
    nonleaf: Bit;
    leaf: Bit;    -- level 0 only
    gstage: Bit;
    level: Level;
    fault: boolean;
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
    fence_seen: boolean;                -- a broadcast landed during the read (storm only)
  end;

  TrackState: enum { TRACK_FREE, TRACK_WALK, TRACK_OFFER, TRACK_REPORT };
  Waiters: array[MshrId] of boolean;

-- STATE
var
  mem: Memory;
  legal: Memory;  -- oldest version a new lookup may still return
  core: array[ClusterId] of array[CoreId] of CoreState;
  engine: array[ClusterId] of Engine;
  ackq: array[ClusterId] of AckQueue;  -- acknowledges travelling to a cluster

  -- lookups in the L1 MSHRs
  lookup: array[MshrId] of record
    busy: boolean;
    sent: boolean;   -- its miss is on the way or answered
    page: PageId;
    least: Version;  -- oldest answer it may take
  end;

  l1: record
    epoch: Epoch;
    entry: array[PageId] of Entry;
  end;

  miss_msg: record valid: boolean; page: PageId; mshr: MshrId; end;
  bank_ans: record valid: boolean; page: PageId; version: Version; epoch: Epoch; waiters: Waiters; end;

  bank: record
    epoch: Epoch;
    entry: array[PageId] of Entry;
    cleaning: boolean;
    inv: Fence;
    last: Fence;  -- history of one broadcast
  end;

  bank_miss: record valid: boolean; page: PageId; mshr: MshrId; end;

  tracker: record
    state: TrackState;
    page: PageId;
    waiters: Waiters;
  end;

  -- walk answer held by the tracker, on offer to the bank
  fill: record
    valid: boolean;
    page: PageId;
    version: Version;
    epoch: Epoch;
    age: Age;
    snooped: boolean;  -- a broadcast not yet applied
    snoop_covers: boolean;
    snoop_epoch: Epoch;
  end;
  report: record valid: boolean; dropped: boolean; end;

  walker: record
    epoch: Epoch;
    walk: Walk;
    pwc_valid: boolean;
    pwc: Bit;
    gtlb_valid: boolean;
    gtlb: Bit;
  end;

-- HELPERS
-- An address fence covers a leaf of its page, and a fault or a 2 MiB leaf
-- whose level-1 region holds the fenced address.
function covers(f: Fence; page: PageId; v: Version): boolean;
begin
  if f.kind != FENCE_ADDR | f.page = page then
    return true;
  end;
  if v.fault & FAULT_PAGE_ONLY then
    return false;
  end;
  return v.level = 1 & f.page < REGION_PAGES;
end;

function older(v: Version; least: Version): boolean;
begin
  return v.nonleaf < least.nonleaf | v.gstage < least.gstage |
         (v.level = 0 & v.leaf < least.leaf);
end;

function stale(v: Version; p: PageId): boolean;
begin
  return v.nonleaf < legal.nonleaf | v.gstage < legal.gstage |
         (v.level = 0 & v.leaf < legal.leaf[p]);
end;

function least_for(p: PageId): Version;
var v: Version;
begin
  v.nonleaf := legal.nonleaf;
  v.leaf := legal.leaf[p];
  v.gstage := legal.gstage;
  return v;
end;

function prev_epoch(e: Epoch): Epoch;
begin
  return (e + EPOCH_MOD - 1) % EPOCH_MOD;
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

function lookups_idle(): boolean;
begin
  return forall m: MshrId do !lookup[m].busy end;
end;

-- The tracker applies a broadcast two cycles after it, and the engine's next
-- broadcast comes two cycles after the last at the earliest.
function tracker_applying(): boolean;
begin
  return fill.valid & fill.snooped;
end;

-- a fenced address in the region of the walk's leaf or fault
function pending_covers(): boolean;
var f: Fence;
begin
  f.kind := FENCE_ADDR;
  for p: PageId do
    f.page := p;
    if walker.walk.pending[p] & covers(f, walker.walk.page, walker.walk.version) then
      return true;
    end;
  end;
  return false;
end;

procedure send_miss(m: MshrId);
begin
  miss_msg.valid := true;
  miss_msg.page := lookup[m].page;
  miss_msg.mshr := m;
  lookup[m].sent := true;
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
  return !bank.cleaning;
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

-- an overtaken walk restarts once its read is back, and keeps nothing
procedure walk_overtaken();
begin
  walker.walk.overtaken := true;
  undefine walker.walk.epoch;
  undefine walker.walk.read_epoch;
  undefine walker.walk.version;
  undefine walker.walk.pending;
end;

procedure walk_restart();
begin
  walk_begin(walker.walk.page);
end;

-- memory as the fence finds it, in the fields it covers
procedure take_snapshot(var k: CoreState; kind: FenceKind; page: PageId);
begin
  undefine k.snapshot;
  switch kind
  case FENCE_ADDR:
    k.snapshot.leaf[page] := mem.leaf[page];
    if FAULTS & page < REGION_PAGES then
      k.snapshot.nonleaf := mem.nonleaf;
    end;
  case FENCE_WIDE:
    k.snapshot.nonleaf := mem.nonleaf;
    k.snapshot.leaf := mem.leaf;
  case FENCE_GVMA:
    k.snapshot.gstage := mem.gstage;
  endswitch;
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
  if STORM & read_outstanding() then
    walker.walk.fence_seen := true;
  end;
  if walker.walk.overtaken then
    return;
  end;
  if f.kind != FENCE_ADDR then
    walk_overtaken();
  elsif walker.walk.state = WALK_HAVE then
    if covers(f, walker.walk.page, walker.walk.version) then
      walk_overtaken();
    else
      walker.walk.epoch := walker.epoch;
    end;
  elsif OLD_SNOOP then
    -- before the leaf is known, compare at the largest page the walk can still
    -- produce, which covers every page of the model
    walk_overtaken();
  else
    -- Only marks that can replay the walk are kept. A pointer is never
    -- covered, so a non-leaf read keeps marks only when it may end the walk.
    if (walker.walk.state = WALK_NLREAD & FAULTS) |
       (walker.walk.state = WALK_LEAFREAD & f.page = walker.walk.page) then
      walker.walk.pending[f.page] := true;
    end;
    walker.walk.epoch := walker.epoch;
  end;
end;

-- the tracker compares the broadcast with its answer on offer
procedure snoop_answer(f: Fence; e: Epoch);
begin
  if !fill.valid | fill.age >= ANSWER_AGE_LIMIT then
    return;
  end;
  assert !fill.snooped "broadcast before the last one was applied";
  fill.age := fill.age + 1;
  fill.snooped := true;
  fill.snoop_covers := covers(f, fill.page, fill.version);
  fill.snoop_epoch := e;
end;

procedure broadcast_local(f: Fence; e: Epoch);
begin
  l1.epoch := e;
  for p: PageId do
    if l1.entry[p].valid & covers(f, p, l1.entry[p].version) then
      clear_entry(l1.entry[p]);
    end;
  end;

  -- The bank's history is read only for a fill one broadcast old, which only
  -- an answer on offer can be, so it is kept only while there is one.
  bank.epoch := e;
  bank.cleaning := true;
  bank.inv := f;
  if fill.valid then
    bank.last := f;
  else
    undefine bank.last;
  end;
  snoop_answer(f, e);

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
  for m: MshrId do
    lookup[m].busy := false;
  end;
  undefine l1;
  l1.epoch := 0;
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
  undefine bank.last;
  undefine bank_miss;
  bank_miss.valid := false;
  undefine tracker;
  tracker.state := TRACK_FREE;
  undefine fill;
  fill.valid := false;
  undefine report;
  report.valid := false;
  walker.epoch := 0;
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
ruleset m: MshrId; p: PageId do
  rule "lookup"
    LOOKUPS & !lookup[m].busy & p < LOOKUP_PAGES
  ==>
  begin
    if l1.entry[p].valid then
      assert !stale(l1.entry[p].version, p) "L1 hit older than a completed fence";
    else
      lookup[m].busy := true;
      lookup[m].page := p;
      lookup[m].least := least_for(p);
      lookup[m].sent := false;
      if !miss_msg.valid then
        send_miss(m);
      end;
    end;
  end;
end;

ruleset m: MshrId do
  rule "L1 sends miss"
    lookup[m].busy & !lookup[m].sent & !miss_msg.valid
  ==>
  begin
    send_miss(m);
  end;
end;

rule "bank lookup hit"
  miss_msg.valid & bank.entry[miss_msg.page].valid &
  !(bank.cleaning & covers(bank.inv, miss_msg.page, bank.entry[miss_msg.page].version)) &
  !bank_ans.valid
==>
begin
  bank_ans.valid := true;
  bank_ans.page := miss_msg.page;
  bank_ans.version := bank.entry[miss_msg.page].version;
  bank_ans.epoch := bank.epoch;
  for m: MshrId do
    bank_ans.waiters[m] := m = miss_msg.mshr;
  end;
  undefine miss_msg;
  miss_msg.valid := false;
end;

rule "bank lookup miss"
  miss_msg.valid &
  (!bank.entry[miss_msg.page].valid |
   (bank.cleaning & covers(bank.inv, miss_msg.page, bank.entry[miss_msg.page].version))) &
  !bank_miss.valid
==>
begin
  bank_miss.valid := true;
  bank_miss.page := miss_msg.page;
  bank_miss.mshr := miss_msg.mshr;
  undefine miss_msg;
  miss_msg.valid := false;
end;

-- An answer of an older epoch is dropped and its waiters miss again. Faults
-- are answered and never cached.
rule "L1 takes answer"
  bank_ans.valid
==>
begin
  for m: MshrId do
    if bank_ans.waiters[m] then
      assert lookup[m].busy & lookup[m].sent & lookup[m].page = bank_ans.page "answer the L1 does not expect";
      if bank_ans.epoch != l1.epoch then
        lookup[m].sent := false;
        if !miss_msg.valid then
          send_miss(m);
        end;
      else
        assert !older(bank_ans.version, lookup[m].least) "answer older than a completed fence";
        undefine lookup[m];
        lookup[m].busy := false;
      end;
    end;
  end;
  if bank_ans.epoch = l1.epoch & !bank_ans.version.fault then
    l1.entry[bank_ans.page].valid := true;
    l1.entry[bank_ans.page].version := bank_ans.version;
  end;
  undefine bank_ans;
  bank_ans.valid := false;
end;

-- MISS PATH
-- A miss of the page walked or on offer joins it.
rule "tracker takes miss"
  bank_miss.valid &
  (tracker.state = TRACK_FREE |
   (tracker.page = bank_miss.page & (tracker.state = TRACK_WALK | tracker.state = TRACK_OFFER)))
==>
begin
  if tracker.state = TRACK_FREE then
    assert walker.walk.state = WALK_IDLE "walk context busy without a tracker entry";
    tracker.state := TRACK_WALK;
    tracker.page := bank_miss.page;
    for m: MshrId do
      tracker.waiters[m] := false;
    end;
    walk_begin(bank_miss.page);
  end;
  tracker.waiters[bank_miss.mshr] := true;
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
  elsif FAULTS then
    -- the walk stops at the level-1 PTE, with a fault or a 2 MiB leaf
    walker.walk.version.level := 1;
    walker.walk.version.fault := walker.walk.version.nonleaf = 0;
    undefine walker.walk.read_epoch;
    if pending_covers() then
      walk_restart();
    else
      for p: PageId do
        walker.walk.pending[p] := false;
      end;
      walker.walk.state := WALK_HAVE;
    end;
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
  walker.walk.version.level := 0;
  walker.walk.version.fault := false;
  walker.walk.read_epoch := walker.epoch;
  walker.walk.fence_seen := false;
  walker.walk.state := WALK_LEAFREAD;
end;

rule "leaf read returns"
  walker.walk.state = WALK_LEAFREAD & (!STORM | walker.walk.fence_seen)
==>
begin
  if walker.walk.overtaken | pending_covers() then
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
  walker.walk.state = WALK_HAVE & !walker.walk.overtaken
==>
begin
  assert tracker.state = TRACK_WALK & !fill.valid "walk done without a tracker entry";
  fill.valid := true;
  fill.page := walker.walk.page;
  fill.version := walker.walk.version;
  fill.epoch := walker.walk.epoch;
  fill.age := 0;
  fill.snooped := false;
  tracker.state := TRACK_OFFER;
  walk_clear();
end;

rule "tracker applies broadcast"
  tracker_applying()
==>
begin
  if fill.snoop_covers then
    -- the bank drops it whatever it holds
    fill.age := AGE_MAX;
    undefine fill.version;
    undefine fill.epoch;
  else
    fill.epoch := fill.snoop_epoch;
    fill.age := fill.age - 1;
  end;
  fill.snooped := false;
  undefine fill.snoop_covers;
  undefine fill.snoop_epoch;
  undefine bank.last;
end;

-- The scheduler places the answer and the bank checks it in one step. A
-- broadcast the tracker has not applied yet is judged by the bank's history.
rule "bank fill"
  fill.valid & !report.valid & !bank_ans.valid
==>
var keep: boolean;
begin
  if fill.age >= ANSWER_AGE_LIMIT then
    keep := false;
  elsif fill.epoch = bank.epoch then
    keep := true;
  else
    assert fill.epoch = prev_epoch(bank.epoch) "fill older than the bank history at its check";
    keep := !covers(bank.last, fill.page, fill.version);
  end;
  report.valid := true;
  report.dropped := !keep;
  if keep then
    if !fill.version.fault then
      bank.entry[fill.page].valid := true;
      bank.entry[fill.page].version := fill.version;
    end;
    bank_ans.valid := true;
    bank_ans.page := fill.page;
    bank_ans.version := fill.version;
    bank_ans.epoch := bank.epoch;
    bank_ans.waiters := tracker.waiters;
  end;
  assert tracker.state = TRACK_OFFER "fill the tracker does not offer";
  tracker.state := TRACK_REPORT;
  undefine fill;
  fill.valid := false;
  undefine bank.last;
end;

rule "tracker takes fill report"
  report.valid
==>
begin
  assert tracker.state = TRACK_REPORT "fill report the tracker does not expect";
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
-- The L1 and the walker pool act on a broadcast at once, so the engine
-- waits only for the bank.
rule "bank set read or sweep done"
  bank.cleaning
==>
begin
  for p: PageId do
    if bank.entry[p].valid & covers(bank.inv, p, bank.entry[p].version) then
      clear_entry(bank.entry[p]);
    end;
  end;
  bank.cleaning := false;
  undefine bank.inv;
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
    take_snapshot(core[c][k], kind, p);
    if !STORM then
      core[c][k].issued := core[c][k].issued + 1;
    end;
    core[c][k].far_seen := false;
  end;
end;

ruleset c: ClusterId; k: CoreId do
  rule "engine takes local fence"
    engine[c].serve = SERVE_NONE & core[c][k].busy & !engine[c].local_done[k] &
    (c = FAR | !tracker_applying()) &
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
    engine[c].serve = SERVE_NONE & engine[c].rx_state = RX_QUEUED &
    (c = FAR | !tracker_applying())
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
      engine[c].rx_fell := false;
      undefine engine[c].rx_toggle;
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
        -- the level-1 PTE is no pointer here, so a fence in its region covers it
        if FAULTS & core[c][k].fence.page < REGION_PAGES then
          legal.nonleaf := newer(legal.nonleaf, s.nonleaf);
        end;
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
    if engine[1-c].tx_resync then
      push_ack(1-c, true, engine[1-c].tx_toggle);
    else
      engine[c].rx_state := RX_QUEUED;
      engine[c].rx_toggle := engine[1-c].tx_toggle;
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
    (l1.entry[p].valid -> !stale(l1.entry[p].version, p)) &
    ((bank.entry[p].valid & !(bank.cleaning & covers(bank.inv, p, bank.entry[p].version))) ->
      !stale(bank.entry[p].version, p))
  end;

liveness "every miss is answered"
  lookups_idle();

-- every fence retires, and every queue, walk and port drains
liveness "everything drains"
  messages_idle() & tracker.state = TRACK_FREE & walker.walk.state = WALK_IDLE &
  forall c: ClusterId do
    forall k: CoreId do
      !core[c][k].busy
    end
  end &
  forall c: ClusterId do
    engine[c].serve = SERVE_NONE & agents_idle(c) & ackq[c].count = 0 &
    engine[c].rx_state = RX_NONE & !engine[c].tx_valid &
    (!XC_ENABLE | !engine[c].resync_owed)
  end;
