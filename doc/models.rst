Protocol models
===============

We check the invalidation protocol in two Murphi models before the
shootdown engine is written. ``model/epoch.m`` holds the messages between the
engine, the agents and the far cluster. ``model/bank.m`` holds one L2 bank
cycle by cycle. Each model is run in several configurations, one small file
each in ``model/config/``, which sets the constants and names the verdict
we expect. ``make model`` runs them all with rumur on two verifier threads
and fails if a configuration gives another verdict or none within 300
seconds. It is not part of CI.

Epoch and acknowledge model
---------------------------

The near cluster has the shootdown engine, two cores on the fence bus, one
L1 with one MSHR, one bank, a miss tracker with one entry and the walker pool
with one walk context, a VS-stage walk cache line and a G-stage TLB entry. The
far cluster has only its engine, one core and an abstract set of agents that
finish some time after each broadcast. The cross-cluster port carries the
toggle and resync bits both ways, and acknowledges travel in order through a
link of three places. Acknowledges that the link still holds when a cluster
is reset either die there, as the link rule requires, or survive it. A
surviving acknowledge also stands for an answer that a far end still owes
for a request the reset withdrew and sends late. Each configuration also
sets whether a receiver still answers a request that was withdrawn before
its acknowledge, or leaves it unanswered as the engine does.

Memory holds one non-leaf PTE, a leaf PTE for each of two guest pages, and the
G-stage leaf of the guest page-table page. A page-table write bumps one of
them. Every translation carries the versions it was built from. A fence
records memory when its core raises it, and when it completes it raises the
oldest version that a later lookup may return, for the fields it covers:

* an address fence covers the leaf of its page,
* a fence without address covers the non-leaf and both leaves,
* HFENCE.GVMA covers the G-stage leaf.

A walk translates the table page, reads the non-leaf PTE and then the leaf,
each through a read that samples memory when it is issued. It follows the
snoop rules of the architecture (Invalidation and epochs) with the adopted
address rule: an address fence during an outstanding first-stage read marks
the walk pending, a non-leaf answer clears the mark, and a leaf of the fenced
page replays the walk. Epochs count modulo eight.

A message that its receiver does not expect stops the run. The model checks:

* an L1 hit, an answer accepted by the L1 and every valid L1 or unfiltered
  bank entry are no older than the completed fences;
* a local fence completes only after the far end has finished exactly that
  request (not an earlier one from the same core);
* every fence retires, every miss is answered, and every queue, walk and
  port drains, from every reachable state (rumur liveness);
* no acknowledge queue overflows and no MSHR sends a second miss.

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
* Sizes. One MSHR, one tracker entry and one walk context, so coalescing and
  the pending queue are not modelled. Two guest pages of one 2 MiB region,
  one table page and one VMID and ASID. No superpage array, no global bit and
  no faults.
* The scheduler's walk answer placement and its one-answer-per-L1 rule.
* The far cluster's translations. Its agents are one flag.
* Epoch wrap. Fences are few enough between resets that epochs never wrap,
  except in the storm configurations, where walk answers are delivered
  before the next broadcast.
* The engine's turn between local and remote requests. It picks any waiting
  request, so liveness shows a path to retirement, not fairness. The turn
  after reset is tested in the engine's unit test instead.
* The far end as a pipeline. The model's far engine takes one request at a
  time, like the engine, and a far end that takes a request while it still owes an
  answer is stood in for by acknowledges that survive the near reset
  (``epoch_xc_late_answer``).
* Resets. Only ``epoch_xc_late_answer`` and ``epoch_xc_near_twice`` reset
  one cluster twice, and only the near one.
* The bank's sizes. The model keeps two broadcasts of history and an age
  limit of two (one and one in ``bank_sweep``), where the bank keeps four
  and the limit is three. The rule checked is the same: an answer under the
  limit meets at most one more broadcast at the check in the model, and at
  most two in the block (in the walk-done's path to the tracker and in the
  cycle after the scheduler takes it), so the history reaches back far
  enough in both.
* Faults and the L1's history. Fills carry no fault, so the rule that every
  fence of a fault's context covers it is not modelled, and the L1 drops
  every answer of an older epoch instead of checking its own two broadcasts.
* The bank model was cut down to finish within 300 seconds. With the fill
  history, the age limit and every kind of fence in one run it passed 2.4
  million states with half a million still queued after 229 seconds on two
  threads. The runs therefore split the fences: ``bank`` has the V=1 address
  fence and the fence covering every V=1 entry, and ``bank_sweep`` has the
  sweep and the V=0 address fence. A sweep or a V=0 fence never meets a V=1
  fence in one run. With two broadcasts of history, and a sweep that read
  every set, ``bank_sweep`` passed once in 262 seconds (2,417,715 states) and gave no verdict within 300
  seconds in the next run, so it keeps one broadcast and an age limit of
  one, and only ``bank`` checks a fill against two broadcasts.
* The tracker's own age check. An answer that reaches the limit is dropped
  at the bank input, which is where the model's tracker would also give it
  up.
* The tracker's snoop of answers on offer. The tracker moves the epoch of an
  answer on offer forward when a broadcast does not cover it, and counts only
  the broadcasts it has not yet applied. The model's answer keeps the epoch
  of its walk and counts every broadcast while it waits, so it reaches the
  bank older than the tracker lets it. The tracker's rule is checked in its
  unit testbench and its formal harness instead (Verification).
* The epoch model was cut down to finish within 300 seconds. With two
  fencing cores, three kinds of fence and every write in one run it passed
  48 million states without finishing, so the runs split the traffic:
  leaf and non-leaf writes with address and wide fences in ``epoch_leaf``,
  G-stage remaps with address fences and HFENCE.GVMA in ``epoch_gvma``, far
  fences against local traffic in ``epoch_remote``, and the port protocol
  with two cores and wide fences but no lookups in ``epoch_xc``. There is one
  reset per cluster in each, except ``epoch_remote``, which has none because
  with a reset it did not finish within 300 seconds.

Results
-------

The figures below are from ``make model`` on two verifier threads, on an
eight-core machine that other jobs kept at a load average of 10 to 20.
Seconds are the verifier's own time, liveness included. A run that takes
more than about 200 seconds here may miss the limit on a busier machine.

The six bank configurations were run again after the sweep was changed to
read only the sets held at the broadcast, on the same two threads under a
heavier load, with the time limit raised above 300 seconds. Their rows give
that run. ``bank`` took 333 seconds and ``bank_sweep`` 394, so under that
load ``make model`` with its limit of 300 seconds fails both for giving no
verdict in time. We put this down to the load and not to the model,
because the bank model before the change took 457 seconds under the same
load. Neither has been run at the earlier load.

The last full ``make model`` on the release tree ran beside layout,
synthesis and the test suite, at a load average of 15 to 27. It passed 15
of the 19 configurations and failed four for giving no verdict within 300
seconds: ``bank``, ``bank_sweep``, ``epoch_gvma`` and ``epoch_leaf``.
``bank`` was run again alone on four verifier threads at the same load and
again gave no verdict in time. The other passing runs matched their rows
below. So ``make model`` is not a pass on this tree, and the four runs are
not decided at the 300-second limit.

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
     - 1,391,242
     - 333, over the limit
   * - ``bank_sweep``
     - as bank with sweeps of the held sets and the V=0 address fence, history of one and age limit of one
     - no error
     - 2,135,181
     - 394, over the limit
   * - ``bank_answer_incoming``
     - hit in the broadcast cycle stamped with the incoming epoch
     - counterexample, as expected
     - 258,678
     - 12
   * - ``bank_fill_registered``
     - fill in the broadcast cycle checked against the registered epoch
     - counterexample, as expected
     - 12,836
     - 1
   * - ``bank_history_short``
     - history of one broadcast under an age limit of two
     - counterexample, as expected
     - 27,202
     - 1
   * - ``bank_history_uncovered``
     - older fill kept without checking the broadcasts since its epoch
     - counterexample, as expected
     - 12,162
     - 0
   * - ``epoch_gvma``
     - G-stage remap, address fences and HFENCE.GVMA, one reset
     - no error
     - 4,266,074
     - 193
   * - ``epoch_leaf``
     - leaf and non-leaf writes, address and wide fences, one reset
     - no error
     - 4,778,311
     - 173
   * - ``epoch_remote``
     - far fences against local lookups, walks and leaf writes, no reset
     - no error
     - 1,510,328
     - 91
   * - ``epoch_xc``
     - port protocol with resync, acknowledges lost at the receiving reset
     - no error
     - 1,611,642
     - 94
   * - ``epoch_xc_late_answer``
     - two near resets, answers to withdrawn requests arriving late
     - counterexample, as expected
     - 248,169
     - 5
   * - ``epoch_xc_near``
     - resync, only the near cluster reset
     - no error
     - 297,532
     - 15
   * - ``epoch_xc_near_twice``
     - two near resets, withdrawn requests unanswered
     - no error
     - 1,227,063
     - 62
   * - ``epoch_xc_resync_only``
     - resync, acknowledges kept across the receiving reset
     - counterexample, as expected
     - 393,994
     - 8
   * - ``epoch_xc_suppress``
     - as above, acknowledge dropped once its request is withdrawn
     - counterexample, as expected
     - 446,438
     - 7
   * - ``epoch_xc_toggle``
     - toggle bit alone
     - counterexample, as expected
     - 11,141
     - 0
   * - ``epoch_xc_toggle_die``
     - toggle bit alone, acknowledges lost at the receiving reset
     - counterexample, as expected
     - 25,466
     - 0
   * - ``storm``
     - unrelated address fences during every walk read
     - no error
     - 1,589
     - 0
   * - ``storm_replay``
     - as storm, replay on every address fence before the leaf
     - counterexample, as expected
     - 1,237
     - 1

In an earlier full run, at a load average near 20, ``epoch_gvma`` gave no
verdict within 300 seconds and passed in 174 seconds when run alone. It is
the run most likely to miss the limit.

Findings
--------

* The resync request alone does not protect against stale acknowledges. If
  the far end is reset while it holds a request that it has already
  acknowledged, it takes the request again and acknowledges it twice. A near
  reset that follows, with that duplicate still in the link, lets a resync
  take the duplicate as its own acknowledge, and the next fence then retires
  on an acknowledge meant for the request before the reset
  (``epoch_xc_resync_only``). Dropping an acknowledge whose request was
  withdrawn does not help, because the duplicate is already in flight
  (``epoch_xc_suppress``). The protocol holds once every acknowledge launched
  before a cluster's reset reaches it while it is still in reset
  (``epoch_xc``), so the acknowledge path between the clusters must be
  shorter than the reset pulse. With only the near cluster reset the resync
  rule holds as specified (``epoch_xc_near``), and the toggle bit alone fails
  even with that link rule (``epoch_xc_toggle_die``).
* Two near resets defeat the resync when the far end answers requests that
  a reset withdrew. The first resync after the second reset is matched by
  the late answer to the resync before it, so its own answer is still owed.
  A fence that leaves next is taken by the far end, and a third reset then
  withdraws it. The owed resync answer matches the resync after that reset,
  and the fence answer matches the next fence, which retires although the
  far end never saw it (``epoch_xc_late_answer``). One near reset is not
  enough (``epoch_xc_near``). The protocol holds with two near resets once a
  receiver leaves a request withdrawn before its acknowledge unanswered and
  acknowledges in flight die at the reset (``epoch_xc_near_twice``).
* The bank's fill history must reach back as far as the age limit lets a
  fill through. With one broadcast of history and an age limit of two, an
  answer that has seen one broadcast meets a second in its fill cycle and is
  older than the history (``bank_history_short``).
* An older fill kept without checking the broadcasts since its epoch writes
  a translation that a completed fence removed (``bank_history_uncovered``).
* With the leaf-only address rule a walk completes under an endless stream
  of unrelated address fences, one landing during each of its reads
  (``storm``). Replaying on every address fence before the leaf is known
  starves it (``storm_replay``).
* In the broadcast cycle a fill must be checked against the incoming epoch.
  Checked against the registered epoch, an old fill is written in the same
  cycle as the one-cycle clear of the V copy and survives it
  (``bank_fill_registered``).
* A hit compared in the broadcast cycle must carry the registered epoch,
  because the filter only sees the invalidation from the next cycle on.
  Stamped with the incoming epoch it reaches the L1 as current
  (``bank_answer_incoming``).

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
  replays only when its leaf page contains a fenced address. The walk's
  epoch moves forward when the mark is set.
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
