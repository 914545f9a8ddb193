Protocol models
===============

We check the invalidation protocol of the shootdown engine in two Murphi
models. ``model/epoch.m`` holds the messages between the
engine, the agents and the far cluster. ``model/bank.m`` holds one L2 bank
cycle by cycle. Each model is run in several configurations, one small file
each in ``model/config/``, which sets the constants and names the verdict
we expect. ``make model`` runs them all with rumur on two verifier threads
and fails if a configuration gives another verdict or none within 300
seconds. It is not part of CI.

Epoch and acknowledge model
---------------------------

The near cluster has the shootdown engine, two cores on the fence bus, one
L1 with one MSHR (two in the fault runs), one bank, a miss tracker with one
entry and the walker pool with one walk context, a VS-stage walk cache line
and a G-stage TLB entry. The far cluster has only its engine, one core and
an abstract set of agents that finish some time after each broadcast. The cross-cluster port carries the
toggle and resync bits both ways, and acknowledges travel in order through a
link of three places. Acknowledges that the link still holds when a cluster
is reset either die there, as the link rule requires, or survive it. A
surviving acknowledge also stands for an answer that a far end still owes
for a request the reset withdrew and sends late. Each configuration also
sets whether a receiver still answers a request that was withdrawn before
its acknowledge, or leaves it unanswered as the engine does.

Memory holds one level-1 PTE, a leaf PTE for each of two guest pages, and
the G-stage leaf of the guest page-table page. Both guest pages lie in the
2 MiB region of the level-1 PTE, and the fault runs add a third page
outside that region, which is only fenced. A page-table write bumps one of
them. Every
answer carries the versions it was built from, and the level of the PTE
where its walk stopped. A fence records memory when its core raises it, and
when it completes it raises the oldest version that a later lookup may
return, for the fields it covers:

* an address fence covers the leaf of its page, and the level-1 PTE when
  that PTE is not a pointer,
* a fence without address covers the level-1 PTE and both leaves,
* HFENCE.GVMA covers the G-stage leaf.

In the fault runs the level-1 PTE is invalid until its write, which turns
it into a 2 MiB leaf. A walk then stops at level 1 with a fault or a
translation, and every agent judges both by the region rule: an address
fence covers a fault or a 2 MiB leaf when the fenced address lies in the
level-1 region. A fence of the page outside the region misses them, so
such an answer keeps its place and its epoch moves forward. The walker
pool applies the rule to a walk in flight, the tracker to its answer, and
the bank to a fill it checks against its history. Faults are answered and
never cached.

A walk translates the table page, reads the level-1 PTE and then the leaf,
each through a read that samples memory when it is issued. It follows the
snoop rules of the architecture (Invalidation and epochs) with the adopted
address rule: an address fence during an outstanding first-stage read marks
the walk pending, a valid pointer clears the mark, and a leaf or fault whose
region holds a fenced address replays the walk. Epochs count modulo eight.

The tracker holds a finished walk as an answer on offer, which the bank
takes as a fill at any later step. A miss of the same page joins the walk
or the answer, and the answer goes to every waiter. The tracker compares
each broadcast with the answer, counts it in ``age`` and applies the result
in a later step, before the engine's next broadcast. A broadcast that misses
the answer moves its epoch to the broadcast's, and one that covers it sets
``age`` to seven. The bank drops a fill with ``age`` at the limit of three,
keeps one of its own epoch, and keeps one a broadcast older when its
history of one broadcast does not cover it. A dropped fill is walked again.
The L1 drops every answer of an older epoch and sends the miss again.

A message that its receiver does not expect stops the run. The model checks:

* an L1 hit, an answer accepted by the L1 and every valid L1 or unfiltered
  bank entry are no older than the completed fences;
* a local fence completes only after the far end has finished exactly that
  request (not an earlier one from the same core);
* every fence retires, every miss is answered, and every queue, walk and
  port drains, from every reachable state (rumur liveness);
* no acknowledge queue overflows, every answer goes to an MSHR that waits
  for it, and no fill reaches the bank older than its history.

Bank pipeline model
-------------------

One bank with two sets of two ways, advanced by one rule per clock. Pages 0
and 1 are 4 KiB pieces of one guest 2 MiB page (V=1, splintered) and sit in
different sets. Page 2 is a V=0 page in set 0. Valid, splintered and the V copy
are flops, page and version sit in the RAM. A slot is a lookup, a fill write,
or a cleanup read, and the bank closes the slot of a cleanup read. The stages
are the RAM access (cycle 4 of the latency table), the compare and filter
(cycle 5), the bank answer, and the response network register in front of the
L1. The invalidations are:

* an address fence at page 1 (V=1), which clears every splintered entry in
  the broadcast cycle and reads set 1 two cycles later,
* an address fence at page 2 (V=0), which reads set 0,
* a fence covering every V=1 entry, cleared through the V copy in the
  broadcast cycle,
* a sweep, which takes the sets that hold a valid way as the broadcast
  cycle begins and reads them lowest first, one every other cycle from the
  third cycle after the broadcast. With n held sets it acknowledges 2n + 3
  cycles after the broadcast, and after two cycles when it holds none.

The hit filter holds every covered hit back as a miss until the cleanup
acknowledges. A finished walk is abstracted as an answer that reads memory
when it finishes and carries the pool's epoch, and that waits any number of
cycles for a fill slot. While it waits it counts the broadcasts it sees, and
it is dropped and walked again once the count reaches the age limit.

The bank keeps the kinds of its last broadcasts. A fill of the bank's epoch
is written. An older fill is written when the history holds every broadcast
since the fill's epoch and none of them covers its page, and it is then
answered with the epoch it was checked against. Otherwise it is dropped. A
fill whose epoch is further back than the history stops the run, because
the age limit must keep it from reaching the check. In the broadcast cycle
the check sees the incoming broadcast as the newest of the history.

The model checks that no valid unfiltered entry and no answer the L1
accepts is older than a completed fence, that a page has at most one valid
way, and that every fence retires and every walk answer is written or
dropped.

What the models leave out
-------------------------

* Timing. Apart from the bank model, any number of steps may pass between
  two events, which covers every latency but says nothing of the targets.
  The epoch model keeps one timing rule of the block: the tracker applies a
  broadcast to its answer before the engine's next broadcast, because it
  applies it two cycles after the broadcast and broadcasts are at least two
  cycles apart. An answer on offer is therefore at most one broadcast
  behind, and the epoch model's bank keeps a history of one broadcast.
* Acknowledge delays of the L1 and the walker pool. Both act on a
  broadcast in the step of the broadcast and the engine waits only for the
  bank, so the model does not order their acknowledges against other
  events.
* Sizes. One tracker entry and one walk context, so the pending queue and
  two walks of one page are not modelled. One MSHR, and two in the fault
  runs, where only page 0 is looked up. Two guest pages of one 2 MiB
  region (and a third page outside it in the fault runs), one table page
  and one VMID and ASID. No superpage array and no global bit.
* Faults other than the invalid level-1 PTE. The fault runs have no leaf,
  G-stage or access fault and no leaf writes or G-stage remaps. The endless
  walks that a fault covered by every fence of its address space allowed
  are not checked, because no run has that rule or an endless stream of
  fences outside the region.
* The L1's history. The L1 drops every answer of an older epoch instead of
  checking its own last two broadcasts, so its keep decision and its cover
  compares for held answers and faults are not modelled.
* The scheduler's walk answer placement and its one-answer-per-L1 rule.
* The far cluster's translations. Its agents are one flag.
* Epoch wrap. Fences are few enough between resets that epochs never wrap,
  except in the storm configurations, where walk answers are delivered
  before the next broadcast.
* The engine's turn between local and remote requests. It picks any waiting
  request, so liveness shows a path to retirement, not fairness. The turn
  after reset is tested in the engine's unit test instead.
* The far end as a pipeline. The model's far engine takes one request at a
  time, like the engine, and a far end that takes a request while it still
  owes an answer is stood in for by acknowledges that survive the near
  reset (``epoch_xc_late_answer``).
* Resets. Only ``epoch_xc_late_answer`` and ``epoch_xc_near_twice`` reset
  one cluster twice, and only the near one. ``epoch_remote`` and the fault
  runs have no reset. With one near reset ``epoch_remote`` passed in 123
  seconds (2,277,440 states) at a load average of 6 to 9, which leaves too
  little margin under a heavier load.
* The bank's sizes. The bank model keeps two broadcasts of history and an
  age limit of two (one and one in ``bank_sweep``), where the bank keeps
  four and the limit is three. The rule checked is the same: an answer
  under the limit meets at most one more broadcast at the check in the
  model, and at most two in the block (in the walk-done's path to the
  tracker and in the cycle after the scheduler takes it), so the history
  reaches back far enough in both.
* Fences in one bank run. With the fill history, the age limit and every
  kind of fence in one run the bank model passed 2.4 million states with
  half a million still queued after 229 seconds, so the runs split the
  fences: ``bank`` has the V=1 address fence and the fence covering every
  V=1 entry, and ``bank_sweep`` has the sweep and the V=0 address fence. A
  sweep or a V=0 fence never meets a V=1 fence in one run. With two
  broadcasts of history ``bank_sweep`` came close to the limit, so it keeps
  one broadcast and an age limit of one, and only ``bank`` checks a fill
  against two broadcasts.
* The fill report in the bank model. A dropped fill only takes its slot.
  The tracker's own age check is left out too: an answer that reaches the
  limit is dropped at the bank input, where the tracker would also give it
  up.
* Traffic in one epoch run. Before the reductions below, with two fencing
  cores, three kinds of fence and every write in one run, the epoch model
  passed 48 million states without finishing, so the runs split the
  traffic: leaf and non-leaf
  writes with address and wide fences in ``epoch_leaf``, G-stage remaps
  with address fences and HFENCE.GVMA in ``epoch_gvma``, far fences against
  local traffic in ``epoch_remote``, the port protocol with two cores and
  wide fences but no lookups in ``epoch_xc``, and the fault region in
  ``epoch_fault``.

Both models forget state that no later step can read, which does not
change what they check. The bank model forgets the broadcasts of its
history that are older than the waiting answer's epoch, and the fields of
an answer that has reached the age limit. The epoch model keeps only the
fields of memory that a fence covers in its snapshot, and forgets what an
overtaken walk has read.

Results
-------

The figures below are from one ``make model`` run on two verifier threads,
on the eight-core machine that other jobs shared, at a load average of 4.4
to 10.0 during the run. Seconds are the verifier's own time, liveness
included. Every configuration gave its expected verdict within the 300-second
limit. The states explored before a counterexample vary from run to run on
two threads.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Contents
     - Verdict
     - States
     - Seconds
   * - ``bank``
     - bank pipeline with fill history (two broadcasts) and age limit (two), V=1 fences
     - no error
     - 613,455
     - 71
   * - ``bank_sweep``
     - as bank with sweeps of the held sets and the V=0 address fence, history of one and age limit of one
     - no error
     - 1,020,222
     - 90
   * - ``bank_answer_incoming``
     - hit in the broadcast cycle stamped with the incoming epoch
     - counterexample, as expected
     - 67,409
     - 1
   * - ``bank_fill_registered``
     - fill in the broadcast cycle checked against the registered epoch
     - counterexample, as expected
     - 6,307
     - 0
   * - ``bank_history_short``
     - history of one broadcast under an age limit of two
     - counterexample, as expected
     - 11,955
     - 0
   * - ``bank_history_uncovered``
     - older fill kept without checking the broadcasts since its epoch
     - counterexample, as expected
     - 10,805
     - 1
   * - ``epoch_fault``
     - fault at the invalid level-1 PTE, PTE made a 2 MiB leaf, three address fences inside and outside its region, two MSHRs
     - no error
     - 149,645
     - 7
   * - ``epoch_fault_page``
     - as epoch_fault, a fault covered only by a fence of its own page
     - counterexample, as expected
     - 62,480
     - 1
   * - ``epoch_gvma``
     - G-stage remap, address fences and HFENCE.GVMA, one reset
     - no error
     - 823,250
     - 29
   * - ``epoch_leaf``
     - leaf and non-leaf writes, address and wide fences, one reset
     - no error
     - 1,138,373
     - 40
   * - ``epoch_remote``
     - far fences against local lookups, walks and leaf writes, no reset
     - no error
     - 567,520
     - 25
   * - ``epoch_xc``
     - port protocol with resync, acknowledges lost at the receiving reset
     - no error
     - 1,279,878
     - 55
   * - ``epoch_xc_late_answer``
     - two near resets, answers to withdrawn requests arriving late
     - counterexample, as expected
     - 164,740
     - 1
   * - ``epoch_xc_near``
     - resync, only the near cluster reset
     - no error
     - 248,864
     - 10
   * - ``epoch_xc_near_twice``
     - two near resets, withdrawn requests unanswered
     - no error
     - 946,675
     - 41
   * - ``epoch_xc_resync_only``
     - resync, acknowledges kept across the receiving reset
     - counterexample, as expected
     - 311,278
     - 5
   * - ``epoch_xc_suppress``
     - as above, acknowledge dropped once its request is withdrawn
     - counterexample, as expected
     - 294,834
     - 4
   * - ``epoch_xc_toggle``
     - toggle bit alone
     - counterexample, as expected
     - 6,249
     - 0
   * - ``epoch_xc_toggle_die``
     - toggle bit alone, acknowledges lost at the receiving reset
     - counterexample, as expected
     - 7,576
     - 0
   * - ``storm``
     - unrelated address fences during every walk read
     - no error
     - 725
     - 0
   * - ``storm_replay``
     - as storm, replay on every address fence before the leaf
     - counterexample, as expected
     - 285
     - 0

Findings
--------

Each configuration that expects a counterexample holds a rule that the
models showed to be wrong. The table gives what the counterexample found
and the rule that the design follows instead, and the configuration that
passes with that rule. The last section turns them into top-level tests.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Found
     - Rule adopted (passing configuration)
   * - ``epoch_xc_toggle``, ``epoch_xc_toggle_die``
     - With the toggle bit alone, an acknowledge held across a near reset
       matches the first fence after it, which retires before the far end
       has seen it. Losing acknowledges at the receiving reset does not help.
     - After reset a cluster sends a resync request first, and an
       acknowledge must match both the toggle and the resync bit
       (``epoch_xc``, and ``epoch_xc_near`` with only the near cluster
       reset).
   * - ``epoch_xc_resync_only``
     - A far end reset while it holds an acknowledged request takes it again
       and acknowledges it twice. A near reset with the duplicate still in
       the link lets the resync take the duplicate, and the next fence
       retires on an acknowledge meant for the request before the reset.
     - Every acknowledge launched before a cluster's reset reaches it while
       it is still in reset, so the path between the clusters must be
       shorter than the reset pulse (``epoch_xc``).
   * - ``epoch_xc_suppress``
     - Dropping an acknowledge whose request was withdrawn does not cure
       ``epoch_xc_resync_only``, because the duplicate is already in flight.
     - As above (``epoch_xc``).
   * - ``epoch_xc_late_answer``
     - With two near resets, a far end that answers requests withdrawn by
       a reset matches the first resync after the second reset with the
       late answer to the one before. A fence taken next is withdrawn by a
       third reset, and its late answer retires the following fence,
       which the far end never saw.
     - A receiver leaves a request withdrawn before its acknowledge
       unanswered, and acknowledges in flight die at the reset
       (``epoch_xc_near_twice``).
   * - ``storm_replay``
     - A walk replayed by every address fence before its leaf is known
       starves under an endless stream of unrelated address fences, one
       landing during each read.
     - An address fence during a read marks the walk pending, a valid
       non-leaf PTE clears the mark, and only a leaf (or a fault) whose
       region holds the fenced address replays the walk (``storm``).
   * - ``epoch_fault_page``
     - A fault from an invalid level-1 PTE that is covered only by an
       address fence of its own page survives a fence of the other page
       after the PTE was made a 2 MiB leaf. A lookup accepted after that
       fence completed joins the held answer and gets the old fault.
     - A fault carries the level where its walk stopped and is covered by
       an address fence inside the region that PTE maps, in the walker
       pool, the tracker and the bank (``epoch_fault``).
   * - ``bank_fill_registered``
     - A fill in the broadcast cycle checked against the registered epoch
       is written in the cycle of the one-cycle clear of the V copy and
       survives it.
     - A fill in the broadcast cycle is checked against the incoming epoch
       (``bank``).
   * - ``bank_answer_incoming``
     - A hit compared in the broadcast cycle and stamped with the incoming
       epoch reaches the L1 as current, although the filter sees the
       invalidation only from the next cycle.
     - Such a hit carries the registered epoch and the L1 drops it
       (``bank``).
   * - ``bank_history_short``
     - With one broadcast of history and an age limit of two, an answer
       that has seen one broadcast meets a second in its fill cycle and is
       older than the history.
     - The bank's history reaches back as far as the age limit lets a fill
       through (``bank``, and four broadcasts against a limit of three in
       the block).
   * - ``bank_history_uncovered``
     - An older fill kept without checking the broadcasts since its epoch
       writes a translation that a completed fence removed.
     - An older fill is kept only when the history holds every broadcast
       since its epoch and none covers it (``bank``).

Decisions taken in the models
-----------------------------

* A sender leaves its request valid low for at least one cycle after a
  matching acknowledge, and the receiver takes a request when valid rises.
  The toggle bit then only matches acknowledges to requests.
* A resync request also toggles, so the first fence after it carries
  toggle 1.
* The far end acknowledges a resync as soon as it has no earlier request in
  progress, and acknowledges requests in the order it took them.
* A receiver never acknowledges a request whose valid fell before the
  acknowledge was sent. The sender is no longer waiting for it, whether a
  reset withdrew it or an older acknowledge matched it.
* A bank fill older than the bank's epoch is answered with the epoch it was
  checked against, which holds the incoming broadcast in the broadcast
  cycle.
* A local fence is sent to the far end independently of its local broadcast,
  and completes when both are done.
* A walk with an address fence pending clears it on a valid non-leaf PTE and
  replays only when the region of its leaf, or of the PTE where it faulted,
  contains a fenced address. The walk's epoch moves forward when the mark
  is set.
* An answer on offer follows the broadcasts like a walk in flight. One that
  misses it moves its epoch forward, one that covers it makes the bank drop
  the fill. A fill taken before the tracker applied a broadcast is judged by
  the bank's history.
* Walk-cache and G-stage TLB fills are dropped when the pool's epoch changed
  since the read was issued.
* A fill that arrives in the broadcast cycle is compared with the incoming
  epoch. A hit registered in the broadcast cycle carries the registered
  epoch, and the L1 drops it.
* A set read takes the slot two cycles after the broadcast, so the slot the
  scheduler was already promised is kept. The first read of a sweep takes the
  slot three cycles after it, because the bank searches the held sets from a
  register written in the broadcast cycle.

Counterexamples as top-level tests
----------------------------------

These tests need the shootdown engine and a far-end responder whose
acknowledge delay the test sets. In each, the check is the one the
testbench makes on every fence: ``o_fence_done`` of a local fence comes only
after the responder has acknowledged a request carrying that fence after it
was raised, and a lookup accepted after ``o_fence_done`` returns the new
mapping.

**Stale acknowledge after a near reset (toggle alone).**

1. Core 1 raises HFENCE.VVMA without address. The request leaves with
   toggle 0, and the responder takes it and holds its acknowledge.
2. ``i_rst_n`` is low for two cycles. Core 1 keeps its request.
3. In the first cycle after reset core 0 raises HFENCE.VVMA without
   address.
4. The responder now sends the acknowledge with toggle 0.
5. Expected: the block sends a resync request first and ignores the old
   acknowledge. Core 0's fence is done only after the responder has
   acknowledged a request carrying it.

**Duplicate acknowledge across two resets.**

1. Reset the block. It sends a resync request with toggle 0, which the
   responder takes and acknowledges at once.
2. Reset the responder's side while the request is still held, so that it
   takes the resync again and sends a second acknowledge.
3. The block takes the first acknowledge and sends core 0's fence with
   toggle 1. The responder finishes it and acknowledges.
4. Assert ``i_rst_n`` while both acknowledges are still in the responder's
   link, with the link shorter than the reset pulse.
5. After reset, core 1 raises a fence. Expected: both old acknowledges
   arrive during reset and are lost. Core 1's fence is done only after the
   responder has acknowledged the new resync and then core 1's request.

**Late answers across three resets** (``epoch_xc_late_answer``).

The responder takes requests while it still owes answers and answers them
in order, about 30 cycles after taking each. Acknowledges travel for fewer
cycles than a reset pulse.

1. Reset the block. The responder takes the resync request (toggle 0).
2. Reset the block again six cycles after the first reset ends, and raise a
   fence on core 0. The responder takes the second resync (toggle 0).
3. When an acknowledge matches the second resync, core 0's fence leaves
   with toggle 1 and the responder takes it.
4. Reset the block a third time while core 0's fence is out, and raise a
   fence on core 1 in the first cycle after it.
5. Expected: the responder sends no answer for a request that the block
   withdrew (the first resync, core 0's fence before the third reset, and a
   second resync matched by the first resync's answer). No core is done
   until the responder has answered a request carrying its fence after the
   third reset. A responder that answers withdrawn requests makes one of the
   fences retire on the answer to another request.

**Incoming fence withdrawn before its acknowledge.**

1. The responder raises a fence request to the block and the block starts
   its broadcast.
2. The responder drops valid before the block has acknowledged, as at its
   own reset, and raises a resync a few cycles later.
3. Expected: the block sends no acknowledge for the withdrawn fence and
   acknowledges the resync once its broadcast is done.

**Walk answer placed in a broadcast cycle after earlier broadcasts**
(``bank_history_short``).

1. A walk answer for a V=1 page waits for a fill slot (walk answer ready
   held low).
2. Two V=0 address fences are broadcast while it waits, so its ``age`` is
   two.
3. The scheduler places it in the broadcast cycle of a third V=0 address
   fence.
4. Expected: the fill is three broadcasts old at the check, which the
   bank's history of four still holds, so the bank's assertion holds. None
   of the fences covers it, so it is written and answered, and the lookup
   gets the mapping in memory without a second walk.

**Old fill across an unrelated and a covering fence**
(``bank_history_uncovered``).

1. Port 0 misses on a V=1 splintered page, and its walk answer waits for a
   fill slot (hold the scheduler's walk answer ready low).
2. The guest leaf of that page is rewritten.
3. A core raises HFENCE.VVMA without address, which covers every V=1 entry,
   and the fence completes.
4. The walk answer is then placed.
5. Expected: the bank drops the fill and reports it dropped, the tracker
   walks again, and port 0 and every later lookup of the page get the new
   mapping.

**Walk answer over the age limit.**

1. A walk answer waits for a fill slot (walk answer ready held low).
2. Three unrelated address fences are broadcast while it waits.
3. Expected: the tracker does not offer it with ``age`` 3 but walks again,
   and the lookup gets the mapping in memory. Placed with ``age`` 3 or more,
   the bank drops it and reports it dropped.

**Cold walk under an address-fence loop.**

1. Memory answers in 100 cycles. Port 0 misses on a cold guest page whose
   walk needs three reads.
2. Core 1 issues HFENCE.VVMA with an address in the same 2 MiB guest region
   but on another page, again each time the previous one is done, so that
   one lands during each read of the walk.
3. Expected: the walk finishes with its three reads and no replay, and
   port 0 is answered with the translation in memory.

**Fill in the broadcast cycle.**

1. A V=1 walk answer for a splintered page, made before a page-table write
   to its guest leaf, waits for a fill slot.
2. After the write a core raises HFENCE.VVMA without address and ASID,
   which covers every V=1 entry.
3. The fill takes its bank slot in the cycle of the broadcast.
4. Expected: the fill is dropped and reported, the tracker walks again, and a
   lookup accepted after the fence is done gets the new mapping.

**Hit in the broadcast cycle.**

1. A splintered V=1 entry is in the bank with the old mapping, after a
   page-table write to its guest leaf.
2. A lookup of that page is in the bank's compare stage in the cycle of the
   broadcast of a fence covering every V=1 entry.
3. Expected: the hit answer carries the old epoch and the L1 drops it and
   misses again, so it never caches the old mapping.

**Fault from an invalid level-1 PTE and a fence of another page**
(``epoch_fault_page``).

1. One address space (Sv39, V=0, one ASID). The level-1 PTE of a 2 MiB
   region is invalid. Page A and page B are two 4 KiB pages of that region.
2. Port 0 looks up page A. The walk stops at the level-1 PTE with a page
   fault (``fault_level`` 1), and the answer waits at the tracker (hold the
   scheduler's walk answer ready low).
3. The level-1 PTE is rewritten as a valid 2 MiB leaf.
4. A core raises SFENCE.VMA with the address of page B and the ASID, and
   waits for ``o_fence_done``.
5. After ``o_fence_done``, port 1 looks up page A. It misses and joins the
   waiting answer. The answer is then released.
6. Expected: the bank drops the fault fill and reports it dropped, the
   tracker walks again, and port 1 gets the translation of the 2 MiB leaf.
   Port 0, accepted before the fence completed, may get either. In the
   model with a fault covered only by a fence of its own page, port 1 got
   the page fault.
7. Run it also with the broadcast of step 4 landing while the walk of step
   2 still has its level-1 read outstanding, and while the walk is done but
   not yet handed to the tracker. The expected result is the same.
8. With the fence of step 4 at a page outside the 2 MiB region instead,
   the answer stays on offer and is not walked again, and port 1 may get
   the page fault, because no completed fence covers the rewritten PTE.

**Answer on offer and a covering fence.**

1. As above up to step 3, with the answer of step 2 on offer.
2. A core raises SFENCE.VMA with the address of page A and waits for
   ``o_fence_done``. The answer stays on offer across the broadcast and the
   two cycles after it.
3. After ``o_fence_done``, port 1 looks up page A and joins the answer,
   which is then released.
4. Expected: the tracker sets the answer's ``age`` to seven, the bank drops
   the fill, and port 1 gets the translation of the 2 MiB leaf. A tracker
   that moves the epoch of a covered answer forward (tried on a copy of the
   model) gives port 1 the page fault.
