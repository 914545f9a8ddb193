Hengshan-TLB architecture
=========================

The block sits beside eight cores and runs on their clock with one
synchronous active-low reset. A lookup is answered by its port's L1 TLB. An
L1 miss goes through the request scheduler to one of the L2 banks, chosen by
the low bits of the 4 KiB virtual page number. An L2 miss goes to the miss
tracker, which hands each distinct page to a walk context in the walker pool.
The pool reads page tables through the AXI4 read master. A completed walk is
written into its home bank, and the bank answers every L1 that waited for it.
Fences go to the shootdown engine, which broadcasts them to every agent and
retires each one when all agents have acknowledged.

.. code-block:: text

    core lookups x16          fences x8        cross-cluster req/ack
         |                        |                   |
    [hs_l1_tlb x16] <------- [hs_shootdown] ---------+
         | miss (credits)    ^ broadcast / ack: L1s, banks, walker pool
         v                   |
    [hs_sched] --grant--> [hs_l2_bank x4] --answers--> [hs_resp_net] --> L1 fills
         ^ walk answers            | miss
         |                         v
         +-------------- [hs_miss_tracker] <--> [hs_walker_pool]
                                                     |
                                               [hs_axi_rd] --> AXI4, 64-bit, 16 IDs

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Count
     - Job
   * - ``hs_pkg``
     - 1
     - parameters, widths and transfer types
   * - ``hs_tlb``
     - 1
     - top level, wiring only
   * - ``hs_l1_tlb``
     - 16
     - 48 entries on data ports, 32 on instruction ports, four MSHRs
   * - ``hs_sched``
     - 1
     - port queues, aging, Candidate-Conflict matching, credits, walk answer
       placement
   * - ``hs_l2_bank``
     - 4
     - 128 x 4 array of 4 KiB entries in RAM, 32 superpage entries in flops,
       fills, invalidation and sweeps
   * - ``hs_resp_net``
     - 1
     - one register stage from the banks to the sixteen L1 fill inputs
   * - ``hs_miss_tracker``
     - 1
     - 32 entries and a 32-deep pending queue, coalescing, walk dispatch
   * - ``hs_walker_pool``
     - 1
     - sixteen walk contexts sharing one step pipeline
   * - ``hs_axi_rd``
     - 1
     - AXI4 read master, one read per ID
   * - ``hs_pwc``
     - 1
     - 64-line VS-stage walk cache, inside the walker pool
   * - ``hs_gtlb``
     - 1
     - 128-entry G-stage TLB, inside the walker pool
   * - ``hs_shootdown``
     - 1
     - fence intake, epochs, broadcast, acknowledge collection and the
       cross-cluster port
   * - ``hs_ram_1p``, ``hs_ram_2p``
     - many
     - RAM wrappers

Lookup path
-----------

The L1 entries are flops in groups of eight. Stage 1 compares every entry,
checks the lookup's access against every entry beside the compare, and
registers the matches and one flag per group. Every four entries read their
own copy of the probe through a select register of their own, and the same
select gives them the request that their access checks read, so no probe,
request or select bit drives more than a few entries. A copy stays on the port's lookup
while its four entries hold no valid entry, because no probe changes their
compare. Stage 2 takes the first match of the first group with a match, reads that
entry and registers the answer, so an L1 hit is answered two cycles after it
is accepted.

A miss takes an MSHR keyed by page and translation context. A second miss on
the same key waits on that MSHR. Privilege, SUM, MXR, HLVX and the access type
stay with each waiting lookup, because a walk never depends on them. Each L1
keeps eight waiting lookups, two per MSHR, and one replay register for a
lookup that needs an MSHR when none is free. A lookup in stage 2 holds ready
low while no MSHR is free only if it can miss: it found no match, a
broadcast is being applied, or some match is denied by the G stage and may
have to be fetched again.

A fill is installed one cycle after it arrives, through the compare port of
that cycle, and the install removes the matching entries of its own size.
A fill kept in the arrival cycle of a broadcast is checked against that
broadcast when it is installed. If the broadcast covers it, the install is
dropped but still takes its entry, which is left invalid even when it is the
rotating victim of a full array.
Stage 2 takes the answer register for every hit and every local answer,
before it knows whether a broadcast covers the hit or the G stage denies it.
Such a hit leaves the register empty for that cycle. Fill answers use the
cycles that stage 2 leaves, so answers never collide.

The scheduler keeps a queue of four requests per port in age order. Each port
nominates its two oldest. A request's priority is its class exponent
(instruction 2, data 1, prefetch 0) plus the bit length of its wait counter,
which doubles the weight each time the counter sets a new high bit without a
divider. This follows the inter-arrival biasing of "Traffic Scheduling
Solutions with QoS Support for an Input-Buffered MultiMedia Router"
(section V.C). The matching is its Candidate-Conflict Arbiter (section VI.B):
banks are taken in increasing order of candidates, and each takes its best
candidate from the ports not yet matched. We split it into three stages so
that it closes at 600 MHz. The first stage starts from registers only. Each
queue slot keeps its place in age order as a one-hot register, which moves a
cycle after a dequeue, and its priority, which is computed a cycle ahead from
its next wait. Nomination is then a select of registers followed by the key
compares. Requests granted in the two cycles before are
still among the registered nominations. Each port queue marks a nominee
granted in the cycle before on its dequeue, so the second stage drops it
before ranking, and the third stage masks the request granted in the cycle
before from its lists.

A request whose wait counter reaches 16 is urgent. It takes a priority that
no class weight reaches, so urgent requests go first and, among themselves,
oldest first. The rotating port order only breaks ties between equal waits.
The class weights and their doubling still order every request through its
first 16 cycles, which is above the mean wait under the throughput load. Two
more rules keep an urgent request from being passed over:

* A port whose oldest request is urgent nominates that request alone.
  Otherwise a younger nominee of the same port could be matched at a bank
  with fewer candidates in every cycle and take the port away from it.
* After a fill, a bank that an urgent request waits for keeps its next
  usable slot for a lookup. The scheduler holds walk answers for that bank
  for that one slot and releases them after it, whether or not a lookup took
  it, so an answer on offer is placed at the latest in the second usable
  slot of its home bank. The hold and the write-slot mask share one register
  per bank, so the hold adds no gate level to the walk answer's ready.

Grant bound
~~~~~~~~~~~

The specification's bound is 64 cycles, counted from the first cycle a
request spends in its queue (cycle 1) to the cycle it is at the bank input,
under its own load of uniform random L2 hits on every port. Under other
traffic the scheduler keeps the urgent rule of the interface specification
(Where requests meet), which its assertions check on every input, and no
cycle count is promised. An urgent request waits only for older
requests to its bank or in its own port, for slots that its bank does not
offer, and for cycles in which a placed walk answer names its port. The
bound therefore holds when the load that reaches one bank fits the slots
that bank offers. We rely on these conditions:

* Every bank opens its slot at least every other cycle. Set reads keep every
  other bank cycle for lookups, and a sweep reads only the sets that hold a
  valid way.
* Walk answers are rare next to lookups. After a fill, a bank that an urgent
  request waits for keeps its next usable slot for a lookup. The hold ends
  after that one slot, so an answer on offer is placed at the latest in the
  second usable slot of its home bank and waits at most four cycles while
  the bank opens every other cycle (``a_answer_second_slot`` in the
  scheduler, and the hold phase of ``sched:1``).
* The misses of the sixteen ports are spread over the banks, as with uniform
  random L2 hits.

The hold phase of the unit test sends every miss of three ports to one bank,
so urgent requests wait for it without end, while walk answers for that bank
are always on offer and the bank opens at random but never closes twice in
a row. Every answer is placed within two usable slots, and every request
still reaches the bank within the bound.

The formal task ``sched-head`` proves by k-induction, at four ports, two
banks and queues of four, that a request that is urgent and older than
every other queued request leaves its queue within 11 cycles. It assumes
these conditions on the scheduler's inputs, which a proof of the whole
block has to discharge:

* Reset is asserted in the first cycle and may return in any later cycle.
* Each L1 sends a miss only while it holds a credit, with four after reset.
* No bank drives ``o_slot_open`` low in two cycles in a row.
* The tracker holds an offered answer until it is taken, with the same bank,
  and its waiters only grow.
* No walk answer is offered in the seven cycles after one is placed.
* While the followed request waits, at most three placed answers name its
  port, one for each other miss that its L1 can have outstanding.

The harness invariants that ``sched-credits`` proves without these
conditions are assumed in the task.

The formal task ``sched-bound`` proves by k-induction, at the same size but
with one miss per port, that a request reaches its bank within 71 cycles
when a bank's offer is closed for at most five cycles in a row and walk
answers come at any time. ``doc/verification.rst`` (Grant bound) derives
that figure and lists which unit proofs discharge the task's conditions.

After a reset the banks' sweeps read only the sets that hold a valid way, so
a sweep after reset costs almost nothing and the banks open every cycle.
The misses that the sixteen ports send together after a reset then meet
the first condition of the bound, and ``top:corner_4`` passes. A full
bank under a sweep still opens only every other cycle, and a full L2 miss
queue closes more slots. A bank open every other cycle takes about 30
requests in 64 cycles, and each further closed slot costs two cycles. The
unit case ``sched:sweep`` scripts that slot pattern with 27 requests for one
bank, where the last one is at the bank in its 72nd cycle under any order.
It stays a known failure and checks that the scheduler leaves no slot empty
and reaches the least worst wait.

With every port on one bank the bound cannot hold in general. Sixteen ports
with four credits each keep 64 requests waiting for that bank, and a bank
takes at most one lookup per cycle. A credit returns in its grant cycle and
the next miss of that port enters the queue two cycles later. With the bank
open in every cycle and strict oldest-first service, each request is at the
bank in its 63rd cycle, and when all 64 misses arrive together the last one
is there in exactly its 64th. Any reordering of requests that entered in
different cycles, such as the class weights make in the first 16 cycles,
can push the request served last past the bound. A bank that is closed in a
fraction f of its cycles takes 1 - f lookups per cycle, and the mean wait
becomes 64 / (1 - f) - 1 cycles, which is over the bound for any f above
1/65. With the bank open every other cycle it is 127 cycles. The one-bank
round of the scheduler's stress run, with every slot open and no walk
answers, puts its last request at the bank in exactly its 64th cycle
(``make test``, ``sched:stress``).

.. list-table:: L2 hit latency
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - L1 drives the miss from a register
   * - 1
     - request in its port queue, nomination, priorities and conflict counts
   * - 2
     - bank order and the per-bank ranking of the best candidates
   * - 3
     - resolution, grants registered
   * - 4
     - request at the bank, RAM read launched, superpage compare
   * - 5
     - tag compare, hit select, invalidation filter, answer registered
   * - 6
     - response network register
   * - 7
     - fill at the L1, answer registered by the L1

Every signal between units starts at a register, with the exceptions that
the interface specification lists with their budgets. A bank decides one
cycle ahead whether it takes the slot after next, and drives that offer
(``o_slot_open_next``) to the scheduler, which registers it beside the
bank's own copy (``o_slot_open``). The scheduler folds the write slot of
its last fill and the answer hold into the same registers, one for lookups
and one for walk answers per bank, so the bank-order resolution and the
walk answer ready start from its own flops and the bank's signal passes a
single gate before them. The bank does not close the slot that follows a
fill. The scheduler knows which fills it placed, so it closes that bank
itself in the cycle after a fill that can be cached. A set read is planned
two cycles ahead, so it still takes the slot two cycles after the
broadcast. A sweep registers in the broadcast cycle which sets hold a valid
4 KiB entry and searches that register for the lowest set left, so its
first read takes the slot three cycles after the broadcast. A fill that can
be cached and lands in the slot before a planned read writes in that slot,
and the read moves to the next slot, which the bank closes in the cycle of
the fill. The read cannot move twice, because the slot after that fill was
already closed for the read. The bank keeps the slot after next open only
while the queued misses, the lookups in its compare stage and at its input,
one lookup for the slot already offered and the new lookup fit in
``BANK_MISS_DEPTH``. The room is counted from registers for both values of
the lookup valid, which only selects.

The bank compares a fill with its stored broadcasts and with the broadcast of
its arrival cycle as the fill arrives, and combines the results in the
compare stage. The valid, V-copy and splintered bits of a 4 KiB fill are set
one cycle after the RAM write, and the clears of a set read one cycle after
its compare. A read of that set in between takes them from the pending
registers. The set of these late updates, and of a pseudo-LRU touch, is
decoded into a one-hot register per set a cycle early, so no set register
drives a compare in every set of the flop copies. A superpage fill writes the live entry of its tag and level, else
the lowest empty entry, else the rotating victim, as seen in its compare
cycle.

A fill that can be cached takes two slots. A 4 KiB fill reads its set first
and writes the same-tag way, else an empty way, else the pseudo-LRU victim in
the next slot. A superpage fill compares in the first slot and writes in the
second. Every bank
answers at the same depth. The scheduler places at most one walk
answer per cycle, and leaves the ports that wait on it out of that cycle's
matching, so an L1 never receives two fills in one cycle and the response
network needs no arbitration.

Miss path
---------

Each bank queues its misses and the tracker takes one per cycle from the
banks in turn. A miss that matches an entry whose answer has not been sent
joins it as a waiter (one slot per port). Otherwise it takes a free entry or
waits in the pending queue. Entries plus pending slots cover every L1 MSHR,
so the bank queues always drain. The tracker's round-robin searches (the
bank intake and the answer pick) work in groups of four entries, so that no
search signal drives all 32. The tracker registers an incoming miss
before its 32-entry key compare. The pending queue keeps a 167-bit miss
(port, MSHR, page and normalized context) in flops, because every stored
word is compared with the key of each newly allocated entry. The walker pool
picks a ready context round robin each cycle, checks its returned PTE and
issues its next read or finishes. Its pipeline is pick, check and compute,
look, and write back, with a round-robin read register in front of the AR
port. Both walk caches
compare their tags in the look cycle, the write-back cycle encodes the match
and takes the decision, and the data RAM is read in the next cycle, and a
cached PTE returns to its walk as if it were a memory beat. The VS-stage walk
cache keeps 64 lines of eight PTEs with a valid bit per slot, set only for a
valid non-leaf PTE, and reserves a line when its burst is issued. The G-stage
TLB keeps 128 G-stage PTEs and returns the leaf, or else the deepest non-leaf
entry. Both take a free entry first and otherwise replace by tree
pseudo-LRU, through one shared victim-choice module (``hs_victim_choice``).
The next victim is chosen a cycle ahead from registers alone, so an entry
freed in one cycle counts as free from the next choice on.

A broadcast drops a walk-cache fill only when it covers the filled entry
under the cache's own invalidation rule. Dropping fills on every broadcast
left the caches empty under fences a few cycles apart, and every walk then
read all its PTEs. The rules are these:

* The VS-stage walk cache marks a line being filled when a broadcast covers
  its key, from the cycle after the allocation to the commit, and does not
  make a marked line valid. A broadcast in the allocation cycle is not
  counted, because the line's read is issued later.
* The G-stage TLB takes a fill only from a walk that no broadcast overtook
  after its read was issued. Every HFENCE.GVMA of the walk's VMID overtakes
  it. A broadcast in the fill cycle itself is judged by the TLB, which does
  not keep a fill that the broadcast covers.
* Lookups, allocations and fills are decided in the look cycle and are not
  cancelled by a later broadcast. A step overtaken in the look or write-back
  cycle gets no cached PTE, and a line that it allocated is released in the
  next cycle, when its context is seen back in the ready state.
* A walk that a first-stage address fence overtakes can still fill entries
  that the fence does not cover, because an address fence covers leaf PTEs
  only. Its answer is never filled, and it is walked again.

A walk answer goes through the scheduler to its home bank, which writes it
and answers every waiter. The answer carries the walker pool's epoch at the
finish, and fences that land before the fill would drop it under a plain
epoch compare. So each bank keeps its last four broadcasts and keeps an older
fill when it can see every broadcast since the fill's epoch and none of them
covers the fill. A kept fill is written and answered with the bank's current
epoch. A fault answer is judged by the fault rule below. Otherwise the
bank drops the fill and the tracker walks again. Without the history, two
cores fencing unrelated pages back to back kept a cold walk from ever being
answered (top-level test ``walk_fence_loop``).

Invalidation and epochs
-----------------------

Every agent keeps the epoch of the last broadcast. Bank answers carry the
bank's epoch and walk answers the walker pool's, and a receiver that has
moved on drops them. A walk in flight is snooped by every broadcast, with the
same coverage compare (``hs_fence_cover``) that the L1s, banks and tracker
apply to its answer. Until the walk knows its first-stage leaf it is compared
as a fault at the level of the first-stage PTE it has reached, because the
PTE can still turn out to be a leaf of that size. A walk that holds its
leaf compares as a translation at the guest leaf size. An address fence
covers leaf PTEs only, and PTE reads issued after the broadcast already see
the new memory. A walk with a first-stage read outstanding therefore only
marks a covering address fence, and replays only if the step stops there: a
first-stage leaf, an invalid PTE or any fault. An address fence during the
G-stage reads of a first-stage PTE's address is ignored. The PTE itself is
read after the broadcast, and a G-stage fault of those reads is decided by
G-stage PTEs, which only HFENCE.GVMA covers. Every HFENCE.GVMA overtakes every walk of its VMID, because the walk's own
page-table reads depend on G-stage translations.

A fence that names an ASID and no address does not cover a global
translation, and a walk learns whether it is global only from its PTEs. The
walk follows the G bit down the first stage, since a global pointer makes
everything below it global. A walk that holds its first-stage leaf is judged
by that bit. One still reading its first stage is only marked by such a
fence, and the step that settles it (its first-stage leaf, or a fault)
restarts the walk only if the result is not global. A restarted walk clears
its global bit. Restarting on every such fence let a stream of them keep a
global walk from ever finishing (design review row R25).

A fault answer names the PTE where its walk stopped (``fault_level``,
``fault_g_stage``) and whether a first-stage PTE decides the fault
(``fault_s1_leaf``). That PTE is the one that failed, or the leaf whose
final guest physical address the G stage failed. The walker pool, tracker,
banks and L1s judge fault answers with one rule:

* An SFENCE.VMA or HFENCE.VVMA with an address covers a fault only when
  ``fault_s1_leaf`` is set and the address falls in the region that the
  stopping PTE maps. The region matters for correctness, because software
  can turn an invalid level-1 PTE into a 2 MiB leaf and fence any page of
  it.
* A fence without address covers a fault by V, ASID and VMID, and
  HFENCE.GVMA by VMID, as for a translation.
* A fault is global when a first-stage pointer above the stopping PTE is,
  or, for a fault of the final address, when the first-stage leaf is. A
  fence that names an ASID then misses it, as it misses the walk in the
  pool's snoop.

Implicit faults and G-stage faults of table reads change only with a
G-stage PTE or a first-stage pointer, which need HFENCE.GVMA or a fence
without address. Taking them as covered by address fences, or taking a
global final G-stage fault as covered by ASID fences, let a stream of such
fences drop every answer while the walker pool rightly did not restart the
walk (design review rows R28 and R29).

HFENCE.VVMA orders VS-stage translation only, and a Bare VS stage (V=1,
``vsatp`` Bare) has none. Its translations and faults change only with
G-stage PTEs, so only HFENCE.GVMA of their VMID covers them. The compare
takes a Bare flag beside V: the ``vs_bare`` bit of an entry tag, or V and
the first-stage mode of the context where an L1 MSHR or a held answer
keeps no tag. The walker pool already ignored first-stage fences over such
a walk. Taking its answers as covered by HFENCE.VVMA let a stream of them
that named the VMID, each landing just after the walk ended, drop every
answer, and the lookup was never answered.

A bank removes what a fence covers in one of three ways. SFENCE.VMA
without address and ASID, HFENCE.VVMA without address, ASID and VMID, and
HFENCE.GVMA without VMID clear through the flop copies and are acknowledged
two cycles after the broadcast. The V=1 clear of that HFENCE.VVMA also
removes the Bare VS 4 KiB entries, which it does not cover, and they count
as covered for hits while it runs. An SFENCE.VMA or HFENCE.VVMA address fence
reads its set at its home bank. Every other fence
(ASID-wide, VMID-wide, and HFENCE.GVMA by address) is swept. The sweep reads
only the sets that held a valid 4 KiB entry at the broadcast, lowest first,
one every other cycle, so lookups and fills keep every other slot. With n
such sets the first read is three cycles after the broadcast (B+3) and the
acknowledge is at B+2n+3, and a bank that holds none acknowledges at B+2
and closes no slot. Fills during a sweep are judged by the fill check as
at any other time. A set that is filled during the sweep is not read,
because the bank writes no fill that the fence covers before it
acknowledges. After a reset the banks hold nothing, so the sweeps of that
time cost no slot. A full L2 still needs 2 x 128 + 3 = 259 cycles for a
sweep; the README's Measured results give the ASID-wide fence's time in
``top:measure_sync`` with every bank at least 90 % full.

The protocol was model-checked in Murphi before the engine was written
(Protocol models). The models settled these points:

* A walk with an address fence pending clears it on a valid non-leaf PTE and
  replays only when its leaf page contains the fenced address. The walk's
  epoch moves forward when the mark is set. Under a stream of unrelated
  address fences the walk then completes, where replaying on every address
  fence starves it.
* Walk-cache and G-stage TLB fills are dropped when the pool's epoch has
  changed since their read was issued. The RTL drops only the fills that a
  broadcast covers (Miss path). In the model's single walk context every
  fence that covers a cached entry also overtakes the walk, and the model
  still compares epochs.
* A fill that reaches a bank in the broadcast cycle is checked against the
  incoming epoch, because one checked against the registered epoch can be
  written in the same cycle as the one-cycle clear of the V copy and
  survive it. A hit compared in the broadcast cycle carries the registered
  epoch, so the L1 drops it.
* A set read takes the slot two cycles after the broadcast and the first
  sweep read three cycles after it, so the slot already promised to the
  scheduler is kept. The bank model sweeps only the sets held at the
  broadcast, as the bank does.
* A local fence is sent to the far end independently of its local
  broadcast, and completes when both are done.

Epoch limits
------------

Epochs are four bits wide and wrap, so an agent can only judge a translation
by its epoch while fewer than sixteen broadcasts separate the two. Every
place that holds a translation for an unbounded time therefore follows the
broadcasts itself.

* The miss tracker compares every broadcast with the walk answers it holds
  (done or on offer) under the bank's coverage rules, as the walker pool
  does with its walks. The compare is registered, so a broadcast is applied
  two cycles after it arrives. A broadcast that covers an answer sets its
  ``age`` to seven. A done entry is then walked again, and an answer on offer
  is dropped by the bank, which reports it dropped. Any other broadcast moves
  the answer's epoch forward to its own, on offer as well as done, so the
  epoch of an answer on offer may change while it waits. ``age`` counts,
  saturating at seven, the broadcasts not yet applied, which is at most one
  while broadcasts are two cycles apart. An answer that no broadcast covers
  therefore stays under ``ANSWER_AGE_LIMIT`` (3) and is never walked again,
  however long it waits on offer.
* Broadcasts are at least two cycles apart, and a fill reaches the bank's
  epoch check in the cycle after the scheduler takes it. A fill with an
  ``age`` under the limit is therefore at most four broadcasts old at the
  check, which the bank's history of four covers. The bank asserts it.
* Each L1 keeps its last ``L1_HISTORY`` (2) broadcasts. A bank answer or a
  walk answer whose epoch is older than the L1's is kept when the L1 still
  holds every broadcast since that epoch and none of them covers the answer,
  under the coverage rules of the L1's entries and the fault rule above. A
  bank answer is stamped two cycles
  before the L1 sees it. A broadcast can land in the stamp cycle and another
  in the arrival cycle, so an answer can be two broadcasts old, which the
  history covers. A fill that arrives in a broadcast cycle is judged by the
  history before that broadcast, and the broadcast then removes its entry and
  held answers in the next cycle, as it removes cached entries. Any other
  answer is dropped and the miss sent again. A lookup is
  therefore sent again only when a broadcast that covers its translation
  lands while its answer is in flight.
* A bank knows its own index (``BANK_INDEX``), so only the home bank of an
  address fence reads the fenced set. Another bank clears its covered
  superpage entries, and for a V=1 fence its splintered entries, in the cycle
  after the broadcast and acknowledges one cycle later. The home bank
  acknowledges after its set read, at the earliest four cycles after the
  broadcast.

Reset returns every epoch to zero. After a reset the engine serves the
incoming port first and then the cores from core 0 upwards, so frequent
resets cannot starve the incoming port. Fences held across a reset are taken
in one cycle and leave for the far end in core order. Core c's fence
therefore completes within any reset interval that holds c + 2 broadcasts
and, with a far end, c + 2 round trips to it. Resets closer than that can
still starve the highest cores.

RAMs
----

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Implementation
   * - L2 4 KiB ways
     - 4 per bank, 128 words of at most 128 bits
     - two ``fakeram7_128x64`` per way
   * - tracker pending queue
     - 32 words of 167 bits
     - flops, every word compared with each allocated key
   * - VS-stage walk cache data
     - eight RAMs of 64 words of 45 bits, one per PTE slot
     - flops through ``hs_ram_2p``, each under 4,096 bits
   * - G-stage TLB data
     - 128 words of 64 bits
     - one ``fakeram7_128x64`` through ``hs_ram_1p``
   * - L1 entries, superpage arrays, valid, LRU, V copy and splintered bits
     - small or searched every cycle
     - flops
