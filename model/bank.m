-- L2 bank lookup, fill and invalidation pipeline, one rule per clock cycle.

-- SIZES
const
  NUM_SETS: 2;
  NUM_WAYS: 2;
  NUM_PAGES: 3;
  EPOCH_MOD: 4;
  LAST_STEP: 7;

type
  SetId: 0..NUM_SETS-1;
  WayId: 0..NUM_WAYS-1;
  PageId: 0..NUM_PAGES-1;  -- pages 0 and 1 are pieces of one guest 2 MiB page, page 2 is V=0
  Epoch: 0..EPOCH_MOD-1;
  Bit: 0..1;
  Step: 0..LAST_STEP;
  HistoryIndex: 0..BANK_HISTORY-1;
  HistoryCount: 0..BANK_HISTORY;
  Age: 0..AGE_LIMIT;

  -- FENCE_ADDR_V1 is an address fence at page 1, FENCE_ADDR_V0 one at page 2,
  -- FENCE_ALL_V1 clears through the V copy, FENCE_SWEEP reads every set that
  -- holds a valid way at the broadcast
  FenceKind: enum { FENCE_ADDR_V1, FENCE_ADDR_V0, FENCE_ALL_V1, FENCE_SWEEP };

  Way: record
    valid: boolean;     -- flop
    splintered: boolean;  -- flop
    v: boolean;         -- flop copy of the entry's V bit
    page: PageId;       -- RAM
    version: Bit;       -- RAM
  end;

  RamWord: record
    page: PageId;
    version: Bit;
  end;

  SlotKind: enum { SLOT_NONE, SLOT_LOOKUP, SLOT_FILL, SLOT_DROP, SLOT_CLEAN };

  -- stage after the RAM access
  Compare: record
    kind: SlotKind;
    set: SetId;
    page: PageId;
    data: array[WayId] of RamWord;  -- RAM output of the read
    version: Bit;                   -- fill only
    epoch: Epoch;                   -- fill only
  end;

  Answer: record
    valid: boolean;
    page: PageId;
    version: Bit;
    epoch: Epoch;
  end;

-- STATE
var
  mem: array[PageId] of Bit;
  legal: array[PageId] of Bit;

  -- shootdown engine
  raised: boolean;
  raised_kind: FenceKind;
  snapshot: array[PageId] of Bit;
  fences: 0..MAX_FENCES;
  engine_epoch: Epoch;
  engine_busy: boolean;

  -- walk answer waiting for a fill slot, with the broadcasts it has seen there
  walk_ans: record valid: boolean; page: PageId; version: Bit; epoch: Epoch; age: Age; end;

  -- bank
  table: array[SetId] of array[WayId] of Way;
  epoch: Epoch;
  history: array[HistoryIndex] of FenceKind;  -- 0 made the current epoch
  history_count: HistoryCount;
  cleaning: boolean;
  clean_kind: FenceKind;
  sweep_sets: array[SetId] of boolean;  -- sets a sweep reads, taken at its broadcast
  step: Step;  -- cycles since the broadcast
  compare: Compare;
  answer: Answer;          -- bank answer register

  -- response network and L1
  l1_fill: Answer;
  l1_epoch: Epoch;

-- HELPERS
function set_of(p: PageId): SetId;
begin
  return p % NUM_SETS;
end;

function is_v1(p: PageId): boolean;
begin
  return p != 2;
end;

-- pages whose translation the fence removes
function covers(k: FenceKind; p: PageId): boolean;
begin
  switch k
  case FENCE_ADDR_V1: return is_v1(p);  -- the guest page holding page 1
  case FENCE_ADDR_V0: return p = 2;
  case FENCE_ALL_V1:  return is_v1(p);
  case FENCE_SWEEP:   return true;
  endswitch;
end;

-- swept sets below a set, which gives its turn
function sweep_rank(set: SetId): 0..NUM_SETS;
var
  rank: 0..NUM_SETS;
begin
  rank := 0;
  for other: SetId do
    if other < set & sweep_sets[other] then
      rank := rank + 1;
    end;
  end;
  return rank;
end;

function sweep_count(): 0..NUM_SETS;
var
  count: 0..NUM_SETS;
begin
  count := 0;
  for set: SetId do
    if sweep_sets[set] then
      count := count + 1;
    end;
  end;
  return count;
end;

-- set read in this step of the cleanup
function clean_read(k: FenceKind; s: Step; set: SetId): boolean;
begin
  switch k
  case FENCE_ADDR_V1: return s = 2 & set = set_of(1);
  case FENCE_ADDR_V0: return s = 2 & set = set_of(2);
  case FENCE_ALL_V1:  return false;
  case FENCE_SWEEP:   return sweep_sets[set] & s = 3 + 2 * sweep_rank(set);
  endswitch;
end;

function clean_reads_in(k: FenceKind; s: Step): boolean;
begin
  return exists set: SetId do clean_read(k, s, set) end;
end;

-- step in which the bank acknowledges
function clean_last(k: FenceKind): Step;
begin
  switch k
  case FENCE_ADDR_V1: return 4;
  case FENCE_ADDR_V0: return 4;
  case FENCE_ALL_V1:  return 1;
  case FENCE_SWEEP:   return (sweep_count() = 0) ? 2 : 3 + 2 * sweep_count();
  endswitch;
end;

function next_epoch(e: Epoch): Epoch;
begin
  return (e + 1) % EPOCH_MOD;
end;

-- broadcasts from epoch e to epoch now
function epoch_distance(e: Epoch; now: Epoch): Epoch;
begin
  return (now + EPOCH_MOD - e) % EPOCH_MOD;
end;

-- the history as the fill check sees it, with the incoming broadcast in
-- front when the check takes the incoming epoch
function history_kind(i: HistoryIndex; shifted: boolean): FenceKind;
begin
  if !shifted then
    return history[i];
  elsif i = 0 then
    return raised_kind;
  else
    return history[i - 1];
  end;
end;

procedure clear_way(var w: Way);
begin
  w.valid := false;
  undefine w.splintered;
  undefine w.v;
  undefine w.page;
  undefine w.version;
end;

procedure clear_compare();
begin
  undefine compare;
  compare.kind := SLOT_NONE;
end;

startstate
begin
  for p: PageId do
    mem[p] := 0;
    legal[p] := 0;
    snapshot[p] := 0;
  end;
  raised := false;
  undefine raised_kind;
  undefine snapshot;
  fences := 0;
  engine_epoch := 0;
  engine_busy := false;
  undefine walk_ans;
  walk_ans.valid := false;
  for s: SetId do
    for w: WayId do
      undefine table[s][w];
      clear_way(table[s][w]);
    end;
  end;
  epoch := 0;
  undefine history;
  history_count := 0;
  cleaning := false;
  undefine clean_kind;
  for s: SetId do
    sweep_sets[s] := false;
  end;
  step := 0;
  clear_compare();
  undefine answer;
  answer.valid := false;
  undefine l1_fill;
  l1_fill.valid := false;
  l1_epoch := 0;
end;

-- ENVIRONMENT
-- a write to the guest leaf changes both of its pieces
ruleset p: PageId do
  rule "page-table write"
    p != 0 & mem[p] = 0 & fences < MAX_FENCES
  ==>
  begin
    mem[p] := 1;
    if p = 1 then
      mem[0] := 1;
    end;
  end;
end;

ruleset k: FenceKind do
  rule "core raises fence"
    !raised & fences < MAX_FENCES &
    (FENCE_SET != 1 | k = FENCE_ADDR_V1 | k = FENCE_ALL_V1) &
    (FENCE_SET != 2 | k = FENCE_SWEEP | k = FENCE_ADDR_V0)
  ==>
  begin
    raised := true;
    raised_kind := k;
    snapshot := mem;
    fences := fences + 1;
  end;
end;

-- a walk in the pool that an overlapping fence overtook would not finish, so
-- a finished walk reads memory now and carries the pool's epoch
ruleset p: PageId do
  rule "walk finishes"
    !walk_ans.valid
  ==>
  begin
    walk_ans.valid := true;
    walk_ans.page := p;
    walk_ans.version := mem[p];
    walk_ans.epoch := engine_epoch;
    walk_ans.age := 0;
  end;
end;

-- CLOCK
-- input: 0 nothing, 1 a lookup, 2 the waiting fill; page of the lookup
ruleset input: 0..2; lookup_page: PageId; broadcast: boolean; victim: WayId do
  rule "clock"
    (input = 1 | lookup_page = 0) &
    (input != 2 | walk_ans.valid) &
    (!broadcast | (raised & !engine_busy)) &
    (input = 0 | !(cleaning & clean_reads_in(clean_kind, step))) &
    (input = 2 | victim = 0)
  ==>
  var
    incoming: boolean;
    new_epoch: Epoch;
    next: Compare;
    fill_epoch: Epoch;
    fill_distance: Epoch;
    fill_held: HistoryCount;
    fill_keep: boolean;
    shifted: boolean;
    hit: boolean;
    hit_way: WayId;
    filtered: boolean;
    target: WayId;
    found: boolean;
    set_next: array[SetId] of array[WayId] of boolean;  -- valid flop writes
    clr_next: array[SetId] of array[WayId] of boolean;
  begin
    incoming := broadcast;
    if incoming then
      new_epoch := next_epoch(engine_epoch);
      -- sets held as the step begins
      for s: SetId do
        sweep_sets[s] := raised_kind = FENCE_SWEEP & exists w: WayId do table[s][w].valid end;
      end;
    else
      new_epoch := epoch;
    end;
    for s: SetId do
      for w: WayId do
        set_next[s][w] := false;
        clr_next[s][w] := false;
      end;
    end;
    undefine next;
    next.kind := SLOT_NONE;

    -- L1 INPUT
    if l1_fill.valid then
      -- the L1 adopts a broadcast in the cycle it arrives
      if l1_fill.epoch = (incoming ? new_epoch : l1_epoch) then
        assert l1_fill.version >= legal[l1_fill.page] "L1 filled with a translation older than a completed fence";
      end;
    end;
    l1_fill := answer;

    -- BANK OUTPUT
    undefine answer;
    answer.valid := false;

    -- COMPARE STAGE
    switch compare.kind
    case SLOT_LOOKUP:
      hit := false;
      for w: WayId do
        if table[compare.set][w].valid & compare.data[w].page = compare.page then
          if !hit then
            hit := true;
            hit_way := w;
          end;
        end;
      end;
      filtered := cleaning & covers(clean_kind, compare.page);
      if FILTER_BYPASS & incoming then
        filtered := filtered | covers(raised_kind, compare.page);
      end;
      if hit & !filtered then
        answer.valid := true;
        answer.page := compare.page;
        answer.version := compare.data[hit_way].version;
        if ANSWER_EPOCH_BYPASS then
          answer.epoch := new_epoch;
        else
          answer.epoch := epoch;
        end;
      end;
    case SLOT_FILL:
      answer.valid := true;
      answer.page := compare.page;
      answer.version := compare.version;
      answer.epoch := compare.epoch;
    case SLOT_DROP:
      -- the fill report to the tracker is not modelled
    case SLOT_CLEAN:
      for w: WayId do
        if table[compare.set][w].valid & covers(clean_kind, compare.data[w].page) then
          clr_next[compare.set][w] := true;
        end;
      end;
    else
    endswitch;

    -- ONE-CYCLE CLEARS
    if incoming then
      for s: SetId do
        for w: WayId do
          if table[s][w].valid then
            if (raised_kind = FENCE_ALL_V1 & table[s][w].v) |
               (raised_kind = FENCE_ADDR_V1 & table[s][w].splintered) then
              clr_next[s][w] := true;
            end;
          end;
        end;
      end;
    end;

    -- RAM STAGE
    if cleaning & clean_reads_in(clean_kind, step) then
      next.kind := SLOT_CLEAN;
      for s: SetId do
        if clean_read(clean_kind, step, s) then
          next.set := s;
        end;
      end;
    elsif input = 1 then
      next.kind := SLOT_LOOKUP;
      next.set := set_of(lookup_page);
      next.page := lookup_page;
    elsif input = 2 then
      -- an older fill is kept when the history holds every broadcast since
      -- its epoch and none of them covers it
      shifted := FILL_CHECK_BYPASS & incoming;
      if FILL_CHECK_BYPASS then
        fill_epoch := new_epoch;
      else
        fill_epoch := epoch;
      end;
      fill_held := history_count;
      if shifted & fill_held < BANK_HISTORY then
        fill_held := fill_held + 1;
      end;
      if walk_ans.age < AGE_LIMIT then
        fill_distance := epoch_distance(walk_ans.epoch, fill_epoch);
      end;
      if walk_ans.age >= AGE_LIMIT then
        fill_keep := false;
      elsif fill_distance > fill_held then
        error "fill older than the bank history at its check";
      else
        fill_keep := true;
        for i: HistoryIndex do
          if i < fill_distance & !HISTORY_COVER_BYPASS then
            if covers(history_kind(i, shifted), walk_ans.page) then
              fill_keep := false;
            end;
          end;
        end;
      end;
      if !fill_keep then
        next.kind := SLOT_DROP;
      else
        found := false;
        for w: WayId do
          if !found & table[set_of(walk_ans.page)][w].valid &
             table[set_of(walk_ans.page)][w].page = walk_ans.page then
            found := true;
            target := w;
          end;
        end;
        for w: WayId do
          if !found & !table[set_of(walk_ans.page)][w].valid then
            found := true;
            target := w;
          end;
        end;
        if !found then
          target := victim;
        end;
        table[set_of(walk_ans.page)][target].page := walk_ans.page;
        table[set_of(walk_ans.page)][target].version := walk_ans.version;
        table[set_of(walk_ans.page)][target].splintered := is_v1(walk_ans.page);
        table[set_of(walk_ans.page)][target].v := is_v1(walk_ans.page);
        set_next[set_of(walk_ans.page)][target] := true;
        next.kind := SLOT_FILL;
        next.set := set_of(walk_ans.page);
        next.page := walk_ans.page;
        next.version := walk_ans.version;
        next.epoch := fill_epoch;
      end;
      undefine walk_ans;
      walk_ans.valid := false;
    end;
    if next.kind = SLOT_LOOKUP | next.kind = SLOT_CLEAN then
      for w: WayId do
        if table[next.set][w].valid then
          next.data[w].page := table[next.set][w].page;
          next.data[w].version := table[next.set][w].version;
        end;
      end;
    end;

    -- VALID FLOPS
    for s: SetId do
      for w: WayId do
        if set_next[s][w] & !(CLEAR_WINS & clr_next[s][w]) then
          table[s][w].valid := true;
        elsif clr_next[s][w] then
          clear_way(table[s][w]);
        end;
      end;
    end;

    -- CLEANUP PROGRESS
    if cleaning then
      if step = clean_last(clean_kind) then
        -- acknowledge: the engine retires the fence
        cleaning := false;
        undefine clean_kind;
        for s: SetId do
          sweep_sets[s] := false;
        end;
        step := 0;
        engine_busy := false;
        for p: PageId do
          if covers(raised_kind, p) & snapshot[p] > legal[p] then
            legal[p] := snapshot[p];
          end;
        end;
        raised := false;
        undefine raised_kind;
        undefine snapshot;
      else
        step := step + 1;
      end;
    end;
    if incoming then
      for i: HistoryIndex do
        if BANK_HISTORY - 1 - i > 0 then
          if BANK_HISTORY - 2 - i < history_count & !isundefined(history[BANK_HISTORY - 2 - i]) then
            history[BANK_HISTORY - 1 - i] := history[BANK_HISTORY - 2 - i];
          else
            undefine history[BANK_HISTORY - 1 - i];
          end;
        end;
      end;
      history[0] := raised_kind;
      if history_count < BANK_HISTORY then
        history_count := history_count + 1;
      end;
      if walk_ans.valid & walk_ans.age < AGE_LIMIT then
        walk_ans.age := walk_ans.age + 1;
        -- the bank drops it whatever it holds
        if walk_ans.age = AGE_LIMIT then
          undefine walk_ans.page;
          undefine walk_ans.version;
          undefine walk_ans.epoch;
        end;
      end;
      engine_epoch := new_epoch;
      engine_busy := true;
      epoch := new_epoch;
      l1_epoch := new_epoch;
      cleaning := true;
      clean_kind := raised_kind;
      step := 1;
    end;

    -- HISTORY IN USE
    -- Only the broadcasts since the waiting answer's epoch can be read, so the
    -- model forgets the others to keep its state space small.
    for i: HistoryIndex do
      if !walk_ans.valid | walk_ans.age >= AGE_LIMIT |
         i >= epoch_distance(walk_ans.epoch, epoch) then
        undefine history[i];
      end;
    end;

    compare := next;
  end;
end;

-- PROPERTIES
invariant "no visible entry older than a completed fence"
  forall s: SetId do
    forall w: WayId do
      (table[s][w].valid & !(cleaning & covers(clean_kind, table[s][w].page))) ->
        table[s][w].version >= legal[table[s][w].page]
    end
  end;

invariant "at most one valid way per page"
  forall s: SetId do
    forall w: WayId do
      forall x: WayId do
        (w != x & table[s][w].valid & table[s][x].valid) -> table[s][w].page != table[s][x].page
      end
    end
  end;

liveness "every fence retires and every walk answer is written or dropped"
  !raised & !walk_ans.valid & compare.kind != SLOT_FILL;
