Verification
============

Top-level testbench
-------------------

The top-level testbench (``tb_top``) drives every port of ``hs_tlb``. Each
lookup port has its own agent, each core a fence agent, the cross-cluster
port a far end with its own reset and link delay, and the AXI4 master a slave
that answers from a page-table memory. The memory keeps every write that a
test makes while traffic runs, with the cycle in which the fence that covers
it completed.

The scoreboard takes each accepted lookup and checks its answer against the
reference model, which walks the page tables in memory as the privileged
specification and the interface specification define. A word written
between the lookup's acceptance and the completion of a covering fence has
two legal values, and the model accepts the answer of either. An answer
without a lookup outstanding, a second answer for one tag, an answer that
the L1 gives alone later than two cycles after acceptance, and a lookup left
unanswered for ``no_answer_cycles`` each fail the test. The whole-block
properties of ``tb_top_props.sv`` repeat the answer checks as concurrent
assertions and add the scheduler's urgent rule for every miss (see Grant
bound under other traffic).

The model takes the scope of each page-table write from the tables that the
testbench builds, not from the test. Every table page records its stage,
ASID, VMID, level and the first address it maps, so the model knows which
region a written PTE maps. An address fence retires a write to a leaf or
invalid level-L PTE when its address falls in the 2^(12+9L) bytes that the
PTE maps, as the privileged specification's rule for fences by address
gives. A fault therefore stays legal until a fence covering the PTE where
its walk stopped has completed, and an invalid level-1 PTE that becomes a
2 MiB leaf is retired by a fence of any page of that region. A write that
replaces a pointer, or writes a pointer over an invalid PTE, is retired only
by a fence without an address, because the specification lets an
implementation cache a PTE whose V bit is clear and asks for such a fence
after a change to a non-leaf PTE. The scopes that the older tests passed
matched the derived ones in ``fence_basic``, ``fence_global``,
``fence_guest_superpage``, ``fence_gvma_table``, ``fence_walk_cache_line``,
``access_fault_final``, ``l1_dropped_install`` and ``corner_1``, which all
passed with the derived scopes.

The privileged specification lets either mapping be used when software marks
a page global that another address space maps otherwise. The random worlds
make such pages, since 15 % of their first-stage leaves have G set and a
mutation changes the leaf of one address space only. The model therefore
also accepts the translation through a global leaf of another ASID of the
same VMID (or of V=0) that covers the address. The L1 does return such
translations: ``scenario_1`` on seed 1021 failed 19 checks before the model
had this rule and passes with it, and the wrong answers that it printed were
L1 hits.

The block's nets are declared once, in ``dv/top/tb_top_nets.svh``, which
``tb_top`` and the reset check of the netlist (``dv/gate/tb_reset_x.sv``)
include inside their module bodies after importing ``hs_pkg``.

Constrained-random scenarios
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``scenario_1`` to ``scenario_3`` draw a ``tb_scenario`` (contexts, page-size
mix, memory latency and back-pressure, cross-cluster port, phases). Each
phase draws a ``tb_phase_item`` (page-table mutations, fences, far-end
fences, bursts, a reset point) and a ``tb_lookup_mix`` within whose ranges
the agents draw lookups procedurally, because ``randomize()`` per lookup is
too slow in Verilator.

``corner_1`` to ``corner_3`` run the same phases and add the corner cases of
the specification. Their world gets the pages below at build time, and each
phase draws a ``tb_corner_phase`` with two to six races, up to two global
rounds and two to six synchronized bursts, run while the phase's traffic
continues. Every answer goes through the scoreboard.

.. list-table::
   :header-rows: 1

   * - Corner case
     - Stimulus
     - Covergroup
   * - an invalidation between a walk's last PTE read and its fill
     - ``tb_race_item``: a leaf is fenced so that nothing holds it, one to
       four ports look it up, and 0 to 16 cycles after the walk's read of
       the leaf has returned the leaf is changed and a covering fence raised.
       Every port then looks the page up again and must see the new value.
     - ``cg_race``: delay, whether the leaf was the walk's last read (V=0 or
       a Bare G stage), and whether the raced lookups were answered before
       the write or with the new mapping after it
   * - global pages across an ASID fence
     - ``tb_global_item``: six global pages mapped alike in two ASIDs, and
       six non-global pages of the first, in V=0 and in a guest. Every port
       caches them, a global and a non-global leaf may change, and a fence of
       the first ASID (with or without an address) is raised. A fence of
       every ASID follows when the global leaf changed.
     - ``cg_global``: an unchanged global page answered from the L1 after an
       SFENCE.VMA or HFENCE.VVMA of its ASID
   * - a guest superpage over smaller host pages
     - ``tb_split_item``: a guest 2 MiB page over host 4 KiB pages and guest
       1 GiB pages over host 4 KiB and 2 MiB pages, with 32 to 512 pieces of
       their own frames, some missing and some read-only
     - ``cg_split``: a translation past the first host page, by guest and
       host size
   * - two cores missing on one page in one cycle
     - ``tb_burst_item``: two to six ports of a stride that keeps them on
       different cores hold their traffic, then present lookups of one cold
       page (``tb_lookup_item``) in the same cycle
     - ``cg_burst``: lookups accepted in one cycle, from two cores or more,
       beside ``cg_coalesce`` for the access pairs of one walk
   * - a misaligned superpage faulting in its own stage
     - ``tb_misaligned_item``: a 2 MiB and a 1 GiB misaligned leaf in each of
       V=0, the VS stage, the G stage of the final address and the G stage
       of a VS page-table page
     - ``cg_misaligned``: stage by size, sampled on answers whose model
       fault is the misaligned superpage, with the ``gpa`` and ``implicit``
       fields checked by the scoreboard

Longer runs set the phase count on the command line (``+phases=N``).

Coalescing and forward progress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scoreboard sees only the answers at the ports, so a second walk of a
page that returns the right translation passes it. The walk monitor
(``tb_walk_monitor``) watches the tracker instead. It follows the misses
that the tracker takes from the banks, the walk requests, the answers that
leave the tracker, the fill reports and the broadcasts, and keeps a record
per page and context. A miss on a page whose walk is in flight, or whose
first miss still waits for a walk, counts as joined. Where the test enforces
the rules, each of these fails it:

* a second walk of a page while its walk is in flight,
* a walk of a page with no miss taken since its last walk,
* a second walk for lookups that two cores presented in one cycle.

A walk is excused after a dropped fill report of its entry, or after a
broadcast that may cover the page at any leaf size, global or not (every
HFENCE.GVMA of the walk's VMID counts). A second miss that the tracker
takes while it may be full can wait in the pending queue behind other
pages, and it may then walk on its own once its page's answer has gone,
except for a burst of two cores.

Once the scheduler has taken a page's answer, the monitor judges each
miss of that page again in the cycle of its tracker decision, two cycles
after intake, by the late-miss rules of the interface specification (Where
requests meet). Up to the cycle of the page's written fill report, a miss
decided while no miss waits in the tracker's pending queue joins the taken
answer and allows no walk. A miss decided while one waits there goes to the
queue, so the page may walk once more for it. A miss decided after the
written fill report may walk. The monitor reads the queue through one probe
of the tracker (``pending_empty`` of ``dut.u_miss_tracker``), placed with
the other block probes of the testbench and left out of netlist runs
(``GATE_NETLIST``). Misses that join a taken answer keep the page open to
the broadcast excuse until its next walk, because a covering broadcast
sends the answer offered to them back to walk. Two cases stay looser than
the rule. A miss decided while the answer is offered again to late waiters
may walk in the monitor, and when a second miss arrives before the first
one's decision, both keep the page's walk allowed. With these rules
``coalesce``, ``coalesce_storm`` and ``corner_1`` to ``corner_4`` pass on
the seeds of ``dv/top/tests.txt`` (``make test-one TEST=top:NAME``), and
their walk summaries count 8 misses queued behind a taken answer and 5
that joined one.

The monitor is enforced in ``coalesce``, ``coalesce_storm``,
``corner_1`` to ``corner_4`` and the progress tests, and each test names
the least number of joined misses that it must see, so that it cannot pass
with no coalescing at all.

The progress tests check that walk answers and L2 hits keep moving under
broadcasts that cover nothing of them. Core 7's data port looks up 3,000
pages that hit in the L2 and its instruction port fetches from 300 cold
pages of the walk workload, each page once. Cores 0 to 6 keep a fence
queued at all times, at pages, ASIDs or a VMID that hold nothing of core 7,
and the testbench fails any fence that would cover a translation of core 7.
Memory answers in 30 cycles, give or take 10. The test fails unless every
lookup is sent, accepted and answered within 150,000 cycles, enough
broadcasts land during the load, and every cold page is walked exactly
once. While it runs, the walk-answer properties of ``tb_top_props.sv``
check every answer that the tracker offers: it is held until taken, it
never lets its second usable slot at its home bank pass (the walk answer
row of the interface specification), and it is taken by its fifth cycle on
offer (``WALK_ANSWER_CYCLES``) while the home bank is never closed two
cycles running. The test also fails if
fewer answers were placed than there are cold pages, or fewer than 150 with
the home bank open at least every other cycle, because the properties would
then have checked too little.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``coalesce``
     - pairs of ports on two cores miss on one cold page in one cycle, with
       a store and a load on a clean page, a fetch and a load on an
       execute-only page, and the same in a guest, four rounds
     - each lookup against its own access, at least 16 of the 32 pairs with
       both misses at the tracker and 16 joined misses, walk monitor
   * - ``coalesce_storm``
     - 16 rounds of six lookups on every port to eight pages of one context,
       with random access types, SUM, MXR and HLVX, memory at 50 cycles
     - scoreboard, at least 128 joined misses, walk monitor
   * - ``corner_1`` to ``corner_4``
     - the corner-case phases above
     - scoreboard, at least one joined miss, walk monitor
   * - ``progress_storm``
     - fences of every kind that cover nothing of core 7, a quarter of them
       ASID-wide
     - progress, one walk per cold page, walk-answer properties, at least
       100 broadcasts
   * - ``progress_storm_dense``
     - single-address fences only, so broadcasts come as fast as the engine
       sends them
     - as above, at least 1,000 broadcasts
   * - ``progress_storm_bank``
     - a tenth of the fences ASID-wide, and every page of core 7 and every
       fenced address on bank 0
     - as above, at least 150 broadcasts
   * - ``progress_storm_loaded``
     - single-address fences, while the other cores' data ports add uniform
       random L2 hits and their instruction ports walk cold pages, so answers
       come several at a time
     - as above, at least 1,000 broadcasts
   * - ``progress_storm_sweeps``
     - as loaded, with half the fences ASID-wide, so the banks sweep and
       requests turn urgent while answers are on offer
     - as above, at least 60 broadcasts

The fence mix, the page strides and the load can be set on the command
line (``+progress_wide``, ``+progress_stride``, ``+progress_walk_stride``,
``+progress_load``).

These tests are in ``dv/top/tests.txt`` and none of them is a listed known
failure, so ``make test`` runs each on its seed and it must pass. Each
prints the walk monitor's summary (misses, walks, joined misses, held,
overlapping and excused walks, walks without a miss and bursts walked
apart), and the progress tests also print the walk answers placed, those
placed after letting a usable slot pass and the longest offer.

A tracker that never joins, as a deliberate test bug
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

To see whether these checks catch a tracker that walks every miss alone, we
changed the join condition in ``rtl/hs_miss_tracker.sv`` on a copy of the
tree so that no entry is ever open to a join (``open[entry] = 1'b0``), as a
deliberate test bug that was never committed. The unit test and three
top-level tests were run on the copy, and each failed.

.. list-table:: Tracker that never joins
   :header-rows: 1

   * - Run
     - Result
     - How it was caught
   * - ``miss_tracker:1``
     - 8,301 checks failed
     - The one-walk-per-page check failed on new walks of pages already in
       flight (for example "entry 17 walks a page that entry 3 walks"), and
       no answer was coalesced.
   * - ``top:coalesce``
     - 64 of 285 checks failed
     - The first failure, in cycle 22, was a second walk of a page while its
       walk from cycle 21 was in flight. Each same-cycle pair then reported
       two walks where one is expected.
   * - ``top:coalesce_storm``
     - 882 of 3,586 checks failed
     - Second walks of pages in flight, from cycle 25 on.
   * - ``top:corner_1``
     - 820 of 14,493 checks failed
     - Walks of pages with no miss taken since their last walk, from cycle
       570 on.

Joins around the walk answer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counts given in this section come from runs made before these tests
moved into initial blocks of their own (``dv/top/tb_top_tests.svh``, Test
selection), which gave them other random draws. Since then they pass in
``make test``, with other counts that were not read back here.

The ``join_*`` tests (``dv/top/tb_top_join_tests.svh``) place misses of one
page at every point of its walk: queued, walking, on offer, in the cycle the
scheduler takes the answer, between the take and the fill report, and after
it. Their ledger follows each test page at the tracker's intake and decision
(two cycles later), the walk requests, the answers taken, the fill reports
and the broadcasts, and grants a page a walk only for a miss that the
interface specification lets walk (Where requests meet): the first miss of
an idle page, a miss decided after a written fill report, or one decided
from the take on while the pending queue holds a miss (the same
``pending_empty`` probe as the walk monitor). A dropped fill or a broadcast
that may cover the page grants one more. Any other walk fails the test, and
so does a page with fewer reads of its leaf PTE at the AXI port than walks.
Every test page has its own PTE line, and the walk cache keeps no leaves, so
for a page that no broadcast or dropped fill touched the reads must equal
the walks. Every answer goes through the scoreboard and must come within the
test's bound from acceptance, and the walk monitor is enforced as well.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``join_offer``
     - 640 rounds of one cold page missed by three to six ports of different
       cores, data and instruction ports. The first port misses at once and
       the others 0 to 12 cycles after a base of 0 to 18 cycles from the
       walk request. Memory at 2 to 24 cycles. In two rounds of three the
       other ports load the home bank with L2 hits and two companion pages
       of that bank are walked first, so their fills hold the answer on offer
     - ledger, reads equal walks, answers within 400 cycles, no dropped fill,
       at least 10 misses decided on offer, 5 in the take cycle, 20 after the
       take, 20 answers taken again and 20 offers of two cycles or more
   * - ``join_pending``
     - 12 rounds of 48 cold pages, four on each of twelve ports, so the
       tracker fills and its pending queue holds misses, while four ports
       look up pages of the set, mostly ones whose walk should be ending.
       Memory at 60 to 150 cycles, AR and R back-pressure in some rounds
     - ledger, reads equal walks, answers within 6,000 cycles, no dropped
       fill, at least 500 cycles with the pending queue in use and 10
       misses decided from the take on
   * - ``join_random``
     - 5,000 lookups in overlapping bursts of two to six ports on one to
       three pages of any bank, late misses for pages whose walk should be
       ending, L2 hits on a changing bank, AXI back-pressure, and now and
       then an address, ASID or VMID fence or a remapped and fenced page
     - ledger, reads at least the walks (equal where no broadcast touched
       the page), answers within 3,000 cycles, at least 20 broadcasts

On the current RTL the three pass on the seeds of ``dv/top/tests.txt``
(``make test-one TEST=top:NAME``). ``join_offer`` decided 13 misses on offer,
30 in the take cycle and 44 between the take and the fill report, took 84
answers again for late waiters and walked 17 of its 1,494 pages a second time
for misses decided after a fill report. ``join_pending`` kept a miss in the
pending queue for 4,351 cycles. Its late misses are the thinnest part: 11
misses were decided from the take on, and only 2 of them while the queue held
a miss. ``join_random`` answered 14,260 lookups with 44 broadcasts and 10
dropped fills. None of them has decided a miss while an answer was offered
again to late waiters. The answer bounds are the tests' own limits, because
the specification gives no cycle count under this traffic.

Faults and address fences
~~~~~~~~~~~~~~~~~~~~~~~~~

A fault answer goes stale only with a fence that covers the PTE where its
walk stopped, and an address fence covers that PTE when its address falls
in the region the PTE maps. Two kinds of test follow from this.

``fault_region`` checks that a fault is not kept past a fence of its region.
Core 7's data port looks up a page whose walk stops at an invalid level-1
PTE. When the read of that PTE is at the AXI port, and 0 to 11 cycles later,
the testbench writes the PTE as a 2 MiB leaf and fences another page of the
same 2 MiB region. Three other ports look the page up while the fence is in
flight, and four ports (core 7's data port among them) again as soon as it
completes. The model must then allow the new leaf alone, which the test
asserts beside the scoreboard's checks, and every answer must match it. A
first round of each kind checks the model by itself: a fence of a page in
the next region leaves the fault legal, and one inside the region leaves only
the leaf. The test runs in V=0, in the VS stage of a guest, and with a
guest-page fault whose G-stage level-1 PTE becomes a 2 MiB leaf under an
HFENCE.GVMA of another guest page of the region. At least a third of the
rounds must complete the fence while the first lookup is still unanswered.
On this RTL it passed with 582 checks in 7,820 cycles, 27 s
(``make test-one TEST=top:fault_region``), and 8 of the 12 rounds of each
kind completed the fence with the fault in flight.

The ``fault_progress`` tests run the stream of design review row R24. Core
7's data port looks up a page whose walk faults. Each time the read of the
stopping PTE is at the AXI port, each of cores 0 to 6 is given an address
fence of another page of the same address space, outside the region of the
stopping PTE (a page one to four regions away). The fences are put on the
cores' queues an offset of 0 to 8 cycles after that read and reach the
block in the next cycle. No fence covers the fault, so the lookup must be
answered within

  bound = reads x (latency + 8) + 2 x 10 + 7 x 40 cycles,

where reads is the number of PTE reads of the walk with nothing cached (from
the model), the latency is the memory's 30 cycles, 8 cycles per read are
allowed for the walker's step and the AXI handshakes, twice the L2 hit time
of 10 cycles covers the way from the L1 to the walker and back, and each of
the seven fences queued ahead may take the single-address sync target of
40 cycles. The bounds run from 338 cycles (one read) to 1,060 (a nested walk
of 20 reads). A lookup still unanswered at its bound fails the test by the
testbench's cycle watchdog, the fences stop, and the next trial starts once
the lookup has drained. Each answered lookup must also have been walked
exactly once. Four more tests fence pages inside the stopping PTE's region,
or send no address, with fences that still cover nothing under the
privileged specification: ``fault_progress_global`` (HFENCE.VVMA with the
lookup's ASID, and with another ASID as a control, over a guest-page fault
under a global 2 MiB VS leaf), ``fault_progress_implicit`` (with the ASID,
over an implicit guest-page fault at a VS-stage level-2 PTE),
``fault_progress_bare`` (with the VMID and no ASID, over a Bare VS stage
whose G-stage level-1 PTE is invalid) and ``fault_progress_bare_vvma``
(with the VMID and no address, over a Bare VS translation and a G-stage
fault). The same bound and single walk apply, and all four passed on this
RTL in under 10 s each, build included (``make test-one TEST=top:NAME``).

.. list-table::
   :header-rows: 1

   * - Test
     - Faults
     - Fences
   * - ``fault_progress``
     - V=0 Sv48, an invalid PTE at each of levels 0 to 3
     - SFENCE.VMA with the address and the ASID
   * - ``fault_progress_vs``
     - V=1, an invalid VS-stage PTE at each of levels 0 to 3, Sv48 over
       Sv48x4
     - HFENCE.VVMA with the address, the ASID and the VMID
   * - ``fault_progress_guest``
     - guest-page faults on the final address (G-stage level 0 under a
       4 KiB VS leaf, level 1 under a 2 MiB VS leaf) and on the implicit
       read of a VS-stage PTE at levels 2 and 3
     - as above, outside the region of the VS-stage PTE that the walk had
       reached

We ran each once on the RTL before the fault-region rule, which covered a
fault by every fence of its V, ASID and VMID (``make test-one
TEST=top:NAME``, two runs at a time, times include the build). Each failed
by the cycle watchdog, and none ran into the wall-clock limit of the test
target, as the table below shows. On the current RTL all three pass (for
example ``fault_progress``: 36 of 36 trials answered after one walk, 370
checks), and they are not listed as known failures.

.. list-table::
   :header-rows: 1

   * - Test, seed
     - Result
     - Seen
   * - ``fault_progress``, 72
     - 32 of 36 trials failed, 13,837 cycles, 61 s
     - Every level at offsets 0 to 7 hit the watchdog, for example "level 0
       offset 0: cycle watchdog, lookup of 00002000000097aa (walk of 4
       reads stops at 00000100003048) not answered within 452 cycles, 5
       fence bursts". At offset 8 the fences came too late and every level
       was answered once walked, in 62 to 77 cycles.
   * - ``fault_progress_vs``, 73
     - 32 of 36 trials failed, 23,444 cycles, 72 s
     - The same pattern, for example "level 2 offset 7: ... walk of 8 reads
       stops at 00000480001028 ... not answered within 604 cycles, 8 fence
       bursts". Offset 8 was answered in 67 to 82 cycles.
   * - ``fault_progress_guest``, 74
     - 32 of 36 trials failed, 24,884 cycles, 123 s
     - The same pattern for all four faults, for example "final 4k offset 0:
       ... walk of 20 reads stops at 00000110008028 ... not answered within
       1060 cycles, 6 fence bursts". Offset 8 was answered in 67 to 125
       cycles.

Permission checks on L1 hits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``perm_mix`` checks that every L1 hit is judged with its own access fields
while the lookups around it on the port carry others. It maps six contexts:
Sv39 and Sv48 at V=0, Sv39 over Sv39x4, Sv48 over Sv48x4, a Bare VS stage
over Sv39x4 and Sv39 over a Bare G stage. Their leaves take only legal
encodings (R, RW, X, RX or RWX, A set, U and D mixed, U set in the G stage).
The six warm pages of each context take each of the five permission sets in
both stages, with D set and clear and, in the first stage, U set and clear.
Some 2 MiB pages are added, and the cold pages draw their leaves at random.

Ports 0 to 7 first look up every warm page once. Then 60 rounds give each
port ten or more lookups: warm pages, cold pages looked up one to four times
in a row, and every fourth round a run of five cold pages, one more than the
MSHRs, followed by a warm page with fields that its G stage denies where it
can. Memory answers in 50 to 70 cycles, so lookups are held and the L1s send
refetches. Cores 4 to 7 in turn fence a warm page, an ASID or a VMID, at
most one fence a round. Memory never changes, so each answer has one legal
value. The fields of each lookup differ from the previous lookup's on its
port, and out of eight random draws the
test prefers fields under which either of the two lookups would be answered
otherwise, outcomes that it has planned least, and loads that SUM, MXR or the
VS stage's MXR decide.

The scoreboard checks every answer. At the end the test counts each answer
by the model's outcome (granted, page fault or guest-page fault), access
type, V, and whether it came two cycles after acceptance (an L1 hit). For
each L1 hit it also asks the model whether flipping one field, or taking the
previous or next lookup's fields, would change the answer. The test fails
unless each class below is reached the given number of times.

.. list-table::
   :header-rows: 1

   * - Class
     - Least count
   * - granted and page fault on an L1 hit, for load, store, AMO and fetch at
       V=0 and V=1 and HLVX at V=1
     - 3 each
   * - guest-page fault on a page that the port had translated, each access
       type
     - 3 each
   * - L1 hits that priv_s, sum, mxr or the access type decides, at V=0 and
       V=1, and that vs_mxr or hlvx decides at V=1
     - 10 each
   * - V=0 loads that vs_mxr does not grant, and V=1 G-stage load denials
       with vs_mxr set
     - 3 each
   * - L1 hits that the previous or the next lookup's fields would change
     - 100 each
   * - such an L1 hit accepted in the cycle after its neighbour
     - 20
   * - a pair across a stall whose first lookup was still unanswered
     - 10, and 3 with the second an L1 hit
   * - two lookups of a page being filled, answered differently
     - 10
   * - a third lookup of a page in a row that the previous fields would
       change
     - 5
   * - a G-stage denial accepted behind four unanswered lookups of its port
       that the next lookup's fields would change
     - 1
   * - an L1 hit with a fence in flight
     - 10
   * - refetch misses of ports 0 to 7 at the scheduler's miss port
     - 10

On seed 101 the test reaches every class (5,681 lookups after the warm-up,
1,915 L1 hits, 1,243 and 1,221 L1 hits that the previous and the next
lookup's fields would change, 227 refetches, 60 fences) in 18,645 cycles
and 28 s with the build (``make test-one TEST=top:perm_mix``).

Walk answers against fences
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counts given in this section come from runs made before these tests
moved into initial blocks of their own (``dv/top/tb_top_tests.svh``, Test
selection), which gave them other random draws. Since then they pass in
``make test``, with other counts that were not read back here.

The ``ansfence`` tests raise fences while a walk answer is on its way from
the tracker to its home bank. Each changes a leaf first and then fences it,
as software does, and the scoreboard then allows the old mapping only to
lookups accepted up to the cycle of ``o_fence_done``. Each test also asks the
model directly that a lookup accepted in the next cycle has the new answer
alone. A small monitor follows the page's answer through the tracker's
offer, the scheduler's take and the bank's fill report, so that each
broadcast can be placed against it.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks
   * - ``ansfence_sweep``
     - one miss, then a fence raised 0 to 20 cycles after the AXI beat of
       the walk's last PTE (the V=0 leaf or the final G-stage leaf), for
       SFENCE.VMA by address, by ASID and of everything, HFENCE.GVMA by
       address and of everything, and HFENCE.VVMA by address. Each covering
       fence follows a change of the leaf, and each kind also runs with a
       fence of another page, ASID, VMID or mode. Three other ports look the
       page up from the fence until 8 cycles after its acknowledge.
     - scoreboard, every port after the fence. A covering broadcast that
       finds the answer on offer drops the first fill. A fence that covers
       nothing leaves one walk and no dropped fill. The offsets must give a
       dropped fill and a broadcast after the fill for each kind.
   * - ``ansfence_held``
     - cores 1 to 3 keep bank 0 busy with L2 hits, a page of bank 0 misses
       on four ports of three cores, cores 1 to 6 keep fences queued that
       cover nothing of it, and core 0 changes the leaf and raises a
       covering fence 0 to 15 cycles after the last read, 40 rounds
     - scoreboard, walk-answer properties, the first fill dropped when the
       covering broadcast finds the answer on offer, and at least 10 rounds
       with a broadcast while the answer is on offer
   * - ``ansfence_random``
     - every port looks up 16 pages of a V=0 and 16 of a guest context,
       cores 0 to 3 change leaves in all three stages and fence them with a
       random kind, or raise fences that cover nothing, and memory holds
       back AR and R
     - scoreboard, walk-answer properties, one legal answer per page at the
       end, at least 4,800 answers and 120 changed leaves

Only four cores fence in ``ansfence_random``, and wide fences are a fifth of
them, because every covering fence restarts a walk that is not global, and
with eight cores fencing every 30 cycles the nested walks never finished
(the starvation that the privileged specification allows). Only cores 1 to 3
carry the hits in ``ansfence_held``, because with all seven cores some
requests waited more than 127 cycles. The scheduler counts waits only up to
127, so equal counts may go in any order, and ``a_urgent_order`` then
compared the full waits and failed on such grants. It now compares the
waits as the specification counts them, up to 127 cycles. The test was not
run again with seven hit cores.

On the current RTL ``ansfence_sweep`` passes with 7,507 checks in 43,136
cycles, ``ansfence_held`` with 7,707 checks in 10,439 cycles and
``ansfence_random`` with 29,683 checks, 26,140 answers and 120 changed
leaves in 16,457 cycles (``make test-one TEST=top:NAME``). In the sweep the covering broadcast lands before
the offer at offsets 0 to 3, on offer at offset 4, after the take at 5 to 7
and after the fill report from 8 on, the same for every kind. In the held
test 4 of the 40 covering broadcasts found the answer on offer, 4 after the
take, and the longest offer was 5 cycles.

Grant bound under other traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 64-cycle grant bound is a target under the load of the Targets table
only, so ``tb_top_props.sv`` checks it (``a_grant_bound``) while
``measure_l2_throughput`` counts its window and at no other time. In every
test it checks the urgent rule of the interface specification (Where
requests meet) instead, at the scheduler's miss ports and the bank inputs.
A request is followed in a cycle when all of these hold:

* it is in its cycle 19 or later in the queue, counted at the resolution
  one cycle before the bank input, because from then on it is ranked by age
  among the urgent requests (Grant bound),
* it has been the oldest request of its port for three cycles, because a
  port nominates its new oldest request only once the dequeue of the one
  before has passed the scheduler's stages,
* no walk answer placed in that cycle names its port, because such a port
  is left out of that cycle's matching.

While a followed request waits for a bank, a lookup that the bank takes must
have waited at least as long as every other followed request for it
(``a_urgent_order``), and the bank must not let two usable slots in a row
pass without a lookup (``a_urgent_slot``). The count of usable slots starts
again after a cycle with no followed request for the bank. A usable slot follows an open
offer and is not the write slot of a fill, as in the walk answer checks.
The bound of Grant bound rests on these two rules, and neither check needs
the longest run of closed slots, which the specification leaves open while
the tracker's intake is closed. Each lookup is still answered within the test's
``no_answer_cycles``.

Three tests load the scheduler far past what 64 cycles allow. Each checks
every answer against the model, that every accepted lookup is answered once,
and that it is answered within 8 cycles per lookup of the test (of a round
in ``bound_walk_rounds``) plus 400 cycles. That limit gives each lookup four
cycles for each of its two uses of a bank (its miss and the fill of its
walk), as if every lookup went to one bank, and 400 cycles for the walks.
Each test prints the longest wait from queue to bank and from acceptance to
answer.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beside the above
   * - ``bound_one_bank``
     - one Sv39 context with 64 pages 16 KiB apart, each on its own frame,
       so every page is in bank 0. Sixteen loads are queued on every port
       before reset ends (port i mod 16 takes pages (i + 7k) mod 64, k = 0
       to 3), so every port fills its MSHRs with misses for bank 0 at once.
       Memory latency 2 to 6 cycles
     - some grant is made while a followed request waits, so the urgent
       rule was checked
   * - ``bound_after_sweep``
     - 1,920 consecutive pages of one context fill the banks. A dozen pages
       of bank 1 per port get new frames, an ASID-wide SFENCE.VMA sweeps
       every bank, and each port looks up its pages as soon as the fence
       completes. Memory latency 2 to 6 cycles
     - every bank holds at least 80 % of its entries before the fence (a
       second lookup of every page from another port must not walk), and
       all 192 answers give the new mappings
   * - ``bound_walk_rounds``
     - eight rounds of 96 lookups of pages not looked up before, dealt to
       the ports in turn, each round drained before the next. Even rounds
       spread over the banks, odd rounds go to one bank. Memory latency 4
       to 8 cycles
     - every page was walked

Walk answer placement
~~~~~~~~~~~~~~~~~~~~~

The counts given in this section come from runs made before these tests
moved into initial blocks of their own (``dv/top/tb_top_tests.svh``, Test
selection), which gave them other random draws. Since then they pass in
``make test``, with other counts that were not read back here.

The placement tests check walk answers and lookups that compete for the same
bank slots. Beside the scoreboard and the walk-answer and urgent-rule
properties of ``tb_top_props.sv``, each test watches the scheduler's side of
the walk answer and bank slot rows of the interface specification. An
answer on offer must carry the one-hot ``bank`` of its ``tag.vpn``, an
answer taken in cycle N must be the fill of cycle N+1 at its home bank and
unchanged, no fill may appear without a take, and no bank may get a lookup
or fill in a slot it did not offer, in the write slot of a fill, or both in
one slot. Each test also fails unless every accepted lookup is answered
once and enough answers were placed for the properties to mean something.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beside the above
   * - ``place_banks``
     - every port offers uniform random L2 hits to 1,024 warm pages. In
       each of 40 rounds eight ports look up two cold pages of every bank
       in one cycle, with memory at a fixed 20 cycles
     - every request at its bank by its 64th cycle and every L2 hit
       answered within 73 cycles (the grant bound of the Targets table),
       each cold page walked once, and at least half of the rounds offering
       their eight answers within 24 cycles
   * - ``place_one_bank``
     - every page on bank 0. The instruction ports walk cold pages back to
       back while the data ports hit in the L2, first with one lookup per
       port, then with four ports walking and twelve hitting on every MSHR
     - with one lookup per port, every request at its bank within
       19 + 16 x 11 = 195 cycles (Grant bound, C = 4), and in both phases
       no run of more than 4 closed slots at bank 0, some grant made while
       an urgent request waited and some answer held past a usable slot
   * - ``place_random``
     - 6,400 lookups of two address spaces, 60 to 85 % on one bank drawn
       from the seed, hits and misses, memory back-pressure, address and
       ASID-wide fences and leaves changed under covering fences
     - the skewed bank takes the most lookups

No cycle count is promised for lookups under the last two loads, apart from
the one-request phase, so there the urgent rule and the test's
``no_answer_cycles`` stand for it. On the seeds of ``dv/top/tests.txt`` all
three pass (``make test-one TEST=top:NAME``), and so did ``place_banks`` on seed 8, ``place_one_bank`` on seed 9 and ``place_random`` on seed 7, run with the simulator command of the test target. ``place_banks`` waited at most
27 cycles from queue to bank and answered L2 hits within 49 cycles, and the
longest offer of a walk answer was 3 cycles. With every MSHR busy on one
bank, requests waited up to 90 cycles, so the 64-cycle figure is not met
there, which the specification allows. We also ran the tests on a copy of
the testbench that forces the scheduler's answer ready, once high while the
scheduler did not place the answer (``place_banks``) and, in another run,
low for three cycles at 20 offers (``place_one_bank``). Both runs failed on
the take and fill check, and the first also by the unanswered lookup.

Seed sweeps
~~~~~~~~~~~

The Makefile runs each top-level test on the one seed of ``dv/top/tests.txt``,
so we ran the scenario tests on further seeds with the simulator command of
the test target, one or two runs at a time. Two runs (``scenario_1`` on seed
1021, and ``corner_2`` on seed 51) first failed on answers through a global
page of another ASID, and were run again once the model accepted them. After
that no scoreboard check failed in any run, and no answer was wrong, lost or
given twice. Every failing run failed only on the whole-block grant bound,
on the RTL before the scheduler's aging cap, which has since removed the
known failure of ``sched:stress``.
The corner-case sweeps ran on an earlier draw, with one to four races and
bursts a phase and the race delay weighted through a variable. Seed 4004
first stopped at the watchdog of 400,000 cycles after 18 of its 20 phases,
and passed once long runs raised the watchdog with the phase count.

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds
     - Phases
     - Passed
     - Failed on the grant bound only
   * - ``scenario_1``
     - 1001 to 1040
     - 3 to 6
     - 33
     - 7 (1001, 1002, 1003, 1006, 1024, 1031, 1034)
   * - ``scenario_1``
     - 4001 to 4004
     - 20
     - 2
     - 2 (4001, 4002)
   * - ``random``
     - 2001 to 2020
     - one run
     - 20
     - 0
   * - ``corner_1``
     - 3001 to 3030
     - 3 to 6
     - 24
     - 6 (3001, 3002, 3011, 3018, 3020, 3028)
   * - ``corner_1``
     - 5001 to 5004
     - 20
     - 2
     - 2 (5001, 5004)

``scenario_4`` (seed 1001) and ``corner_4`` (seed 3011) keep in the test
list one seed of each kind that failed on the grant bound. Neither is a
known failure any longer. ``scenario_4`` passes since the scheduler's aging
cap. ``corner_4`` failed after a reset, when about 30 misses met bank 0
while the sweeps of that time opened it only every other cycle. Since the
banks sweep only the sets they hold, and hold nothing after a reset, those
sweeps close no slot and the test passes on its seed
(``make test-one TEST=top:corner_4``).

Measurements
------------

The top-level tests ``measure_l2_latency``, ``measure_l2_throughput``,
``measure_walk`` and ``measure_sync`` measure the figures of the Targets
table of the interface specification. Each prints one line per figure,
``FIGURE name value target make test``, and fails when a figure misses its
target. A figure that could not be measured is printed as ``none`` and fails
too. A figure printed with ``no target`` is information only.

Where a figure is taken inside the block, we take it at the unit interfaces
of the interface specification and match each request by port and MSHR:

* a miss enters its scheduler queue in a cycle where ``u_sched.i_miss_valid``
  is high for its port,
* it reaches its bank in the cycle where ``u_sched.o_lookup_valid`` is high
  with its port and MSHR in ``u_sched.o_lookup``,
* its fill is at the L1 in the cycle where ``u_resp_net.o_fill_valid`` is
  high for its port and MSHR.

The conditions of each test are these:

* ``measure_l2_latency`` walks each of 64 pages once from port 0, then looks
  the page up alone from another core, so the lookup misses in the L1 and
  hits in the L2.
* ``measure_l2_throughput`` warms 1,024 pages into the L2, then all sixteen
  ports offer loads to uniformly random pages among them, without idle
  cycles, and we count over a window of 2,000 cycles. Misses still queued when
  the window closes count with their wait so far. The test checks lookups
  accepted while their L1 has a free MSHR against the 73 cycles from
  acceptance to answer of the Targets table in the interface specification.
  It holds every lookup accepted in the window and answered later than an L1
  hit to that figure, also after the window closes, and also one accepted
  without a free MSHR, so the check is at least as strict as the target.
* ``measure_walk`` runs the walk workload of the interface specification for
  2,000 cycles to warm the walk caches and counts over the next 8,000.
* ``measure_sync`` raises 100 fences of each kind under the walk workload,
  with the cross-cluster port enabled and a far end that acknowledges 16
  cycles after it takes a request. One fence is in flight at a time, from
  the cores in turn, raised 0 to 16 cycles after the previous one is done, so
  none has a fence queued ahead. Every fence is measured with every bank at
  least 90 % full of 4 KiB entries of the workload.

A sweep reads only the sets that hold a valid 4 KiB entry, so the ASID-wide
and VMID-wide figures depend on how full the banks are. The test therefore
fills them first. 64 address spaces (32 VMIDs with two ASIDs each) share
the workload's page tables, and each looks up 32 consecutive pages, so four
spaces meet in every set and one space never puts two pages in one set,
provided the set index is taken from the VPN bits above the bank bits. The
interface specification does not state the index, so the test checks the
fill at the ports. After the fill, every page is looked up again from another core with no
other traffic, and a page that is walked again counts as not kept. Each
bank must keep 90 % of its 512 pages. The test then tracks which pages each
fence removes (a page, a space, or the two spaces of a VMID) and counts the
pages left in each bank. The walk workload's own traffic, of another ASID
and VMID, runs beside it and is never fenced wide, so its fills can replace
these entries but never leave a way empty, and the count is a lower bound
of what each bank holds. Before a fence that would find a bank under 90 %,
the workload stops sending, the removed pages are looked up again with
memory at 10 cycles, and the workload then runs at 100 cycles for 300
cycles before the fence. These are the fences:

* single-address: HFENCE.VVMA of one page of a space with its ASID and
  VMID, or (one in six) SFENCE.VMA of a V=0 page,
* ASID-wide: HFENCE.VVMA of a space's ASID and VMID (one in three), of an
  ASID that holds nothing in a space's VMID (one in three), or SFENCE.VMA of
  a V=0 ASID,
* GVMA by address: HFENCE.GVMA with a guest physical address of the
  workload and the VMID of a space (one in six) or of a VMID that holds
  nothing, which is swept all the same.

The test fails when a bank holds under 90 % at a measured fence. A full
bank takes about 2 x 128 + 3 = 259 cycles to sweep, so the wide figures lie
near that, within the 400-cycle target.

The figures that these tests measure are in the README's table (Measured
results), each with its make target.

Formal proofs
-------------

We prove with SymbiYosys the properties that random simulation is least
likely to hit: exclusive use of a bank slot, nothing lost or duplicated,
ordering of the cross-cluster handshake and progress within a bound. Each
unit is proved alone in a harness of its own (``formal/hs_<unit>_formal.sv``)
at the formal size of the interface specification, two cores, two banks and
two walkers. The whole block is checked at that size in
``formal/hs_tlb_formal.sv``, one task per invariant, as bounded searches
from reset (see the results for the depth each one reaches).
``make formal`` runs every task listed in ``formal/formal.mk`` and records
one result per task in ``build/formal/``. A task passes only when
SymbiYosys reports PASS. A failed property, an undecided induction, an
error and the time limit of ``FORMAL_TIMEOUT`` (600 s) each fail it.

The harnesses read the RTL through Yosys' slang front end, which defines
``SYNTHESIS``, so the concurrent assertions of the RTL are not part of the
proofs. Every property is written again in the harness as an immediate
assertion in a clocked block, and each harness keeps its own models of the
neighbouring units:

* Reset is asserted in the first cycle. In the unit harnesses it may return
  in any later cycle, in the middle of traffic.
* Payload fields that no property reads are tied to zero in the harness, so
  the solver does not carry them. The fields that steer the unit (bank bits,
  page bits, ports, MSHRs, prefetch hints, the fence operands that name a
  core) stay free.
* Valid and ready interfaces hold their payload until taken, as the
  interface specification requires. The harness only assumes what the
  specification promises about a neighbour.
* To check that each request is served exactly once, the harness marks one
  request, chosen freely by the solver, and follows it.

A full proof is a k-induction (``smtbmc`` with Yices or Bitwuzla) or a
property directed reachability run (``abc pdr``). Where the plain
properties are not inductive, the harness adds invariants over the unit's
own registers (queue order, credit count, the place of every miss). They
are proved with the rest and are part of the result. The walker pool, L1
and shootdown harnesses include their unit's instance from one file each
(``formal/hs_<unit>_dut.svh``), so a port change is made once. The two
shootdown harnesses also share their free inputs
(``formal/hs_shootdown_inputs.svh``), and the two walker pool harnesses
their pipeline and walk cache invariants (``formal/hs_walker_pool_inv.svh``). A bounded run
(``smtbmc`` or ``abc bmc3``) checks every trace from reset up to its depth,
and it counts only where the depth exceeds the bound it checks.

The whole-block properties are also written as concurrent assertions in
``dv/top/tb_top_props.sv``, which every top-level test runs. There the
expected answers come from the testbench's reference model, and the answer
bound is the test's own limit (``no_answer_cycles``, 20,000 cycles unless a
test sets another).

Environment of each harness
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``hs_sched`` (4 ports, 2 banks, queue depth 4): every L1 starts with four
  credits and sends a miss only with a credit in hand. Slots may close in
  any cycle. A walk answer is held until taken with a fixed bank, and only
  its waiters may grow. The oldest-request task (``sched-head``) closes no
  bank two cycles in a row, offers no walk answer within 8 cycles of the
  last one placed, and places at most three answers naming the followed
  request's port. The grant bound task (``sched-bound``) gives each port one
  miss in the scheduler at most, closes a bank's offer for at most 5 cycles
  in a row, offers walk answers at any time and never with a waiter whose
  miss is in the scheduler (see Grant bound). Misses may come as the
  credits allow.
* ``hs_resp_net`` (4 ports, 2 banks): at most one bank answer names a port
  in a cycle, which is the scheduler's placement rule.
* ``hs_miss_tracker`` (2 banks, 2 entries, 2 pending slots, 4 ports with 2
  MSHRs each): one context and four pages. A bank holds a miss until taken,
  offers one only for a free MSHR, never for a page its port already waits
  on, and never beyond the tracker's capacity (entries plus pending slots),
  which covers every MSHR at full size. Walks end once, for an entry that
  was sent to walk. The answer's bank reports the fill three cycles after
  the scheduler takes it, and the report may be dropped, which sends the
  entry to walk again. Broadcasts with any operands may come in any cycle,
  so answers, done, on offer or taken, age, may be covered and may be
  walked again. Misses may join a taken answer and get it offered again,
  and pending misses join the entry that a miss of their page allocates.
  The bound
  task adds that a walk ends in every cycle in which some walk has run for
  2 cycles (one walk ends per cycle, so it may be the other walk), that the
  scheduler takes an answer after at most 2 cycles on offer, and that no
  report is dropped and no broadcast comes.
* ``hs_shootdown`` (2 cores, 2 banks, so 7 agents): every agent acknowledges
  every broadcast once, at least a cycle after it. A core holds its fence
  until done and drops valid in the next cycle. The far end holds its own
  requests until acknowledged, alternates their toggle and is never reset.
  Acknowledges from the far end are free, with any toggle or resync bit at
  any time, so stale ones are included. The bound task adds agents that
  answer within 3 cycles and a far end that answers the request in flight
  within 3 cycles. It asserts only the bound, because its environment is a
  case of the prove task's, which already proves the other properties. Its
  invariants state that the agents' owed flags and the far end's request
  agree with the engine, that one source is served at a time, that every
  agent and the far end answer within their wait, and that a fence with an
  age is held by the engine, so the bound closes by k-induction.
* ``hs_axi_rd`` (2 IDs): the slave ends each read with RLAST on its last
  beat and may send beats for IDs with nothing outstanding. The walker pool
  holds a request until ready, names its own IDs and aligns its addresses.
* ``hs_tlb`` (2 cores so 4 ports, 2 banks, 2 walkers): the sizes that the
  invariants do not depend on are cut to the smallest the RTL accepts, and
  the specification's rules still hold at that size. L1s have 2 entries
  and 1 MSHR, banks 2 sets of 2 ways, 2 superpage entries and a 2-deep miss
  queue, and the tracker 2 entries and 2 pending slots, which cover the 4
  MSHRs. The walk cache and the G-stage TLB have 4 entries each, the least
  their pseudo-LRU takes. Reset is
  only at the start. Lookups use one Sv39 context (ASID 0, S mode, loads
  on data ports and fetches on instruction ports) on two pages, one per
  bank. A lookup is held until taken and carries the lowest tag of its
  port with no answer outstanding. The block only hands tags back, so the
  choice of free tag does not matter, and 1-bit tags give each port two
  lookups in flight. Memory is one page table: a root and a second-level
  table at fixed frames, a leaf for page 0 that is watched and may change
  once from frame 1 to frame 2, a fixed leaf with frame 3 for page 1, and
  zero everywhere else. Every leaf is valid with R, W, X, A and D set.
  The memory takes an address whenever no read is open and sends one beat
  per cycle after it, so every read ends within nine cycles of its
  address. Core 0 raises one SFENCE.VMA without operands, only after the
  change, and holds it until done. The far end is disabled.

The leaf frames are fixed values rather than free ones. The block never
computes with a leaf frame of a 4 KiB page: it is stored and passed on,
and only a superpage has frame bits that are checked or cleared. Any three
distinct frames therefore give the same traces up to renaming, and 1, 2
and 3 stand for all of them. No leaf frame is zero, so an answer built from
a register that was never written shows up as a wrong frame.

Each task reads the harness with its own property enabled (``-D
TLB_STALE``, ``TLB_ANSWER``, ``TLB_GRANT`` or ``TLB_BOUND``) and ties
off what it does not need. The stale and answer tasks send lookups on the
two data ports only (``FETCH_PORTS=0``), which keeps both cores. The
bound task raises no fence and never changes the page table
(``FENCES=0``), because a walk overtaken by a fence is walked again and
the bound then grows by a whole walk. After ``prep`` the script maps the
memories to registers and gives every register that reset does not set an
initial value of zero (``setundef -zero -init``). Reset in the first cycle
sets every control register, so this only fixes what data registers hold
before their first write. ABC then removes the registers that stay
constant or equal to another one (``&scl``, ``scorr``) before the search.

The harness has these flip-flops after ``prep``, ``memory_map`` and
``opt -fast``, counted bit by bit with all four properties enabled. The
first column is the harness as it stood before the cuts (L1s of 4 entries
and 4 MSHRs, banks of 4 sets, 4 ways and 32 superpage entries, tracker of
4 entries and 12 pending slots, full walk caches, 2-bit tags). The second
column was counted with walk caches of 2 entries, before they were set to
4, and was not counted again.

.. list-table::
   :header-rows: 1

   * - Unit
     - Walk caches 64 and 128, L1 4 entries and 4 MSHRs
     - Reduced sizes
   * - Walker pool with walk caches
     - 49,075
     - 4,379
   * - L2 banks (2)
     - 17,459
     - 3,921
   * - L1 TLBs (4)
     - 11,906
     - 6,382
   * - Miss tracker
     - 4,514
     - 2,126
   * - Scheduler
     - 3,593
     - 3,576
   * - Response network, AXI read master, shootdown engine, harness
     - 1,137
     - 853
   * - Total
     - 87,684
     - 21,237

Most of what remains is payload (contexts, roots and page numbers) that
the harness holds constant. With the zero initial values ABC removes it,
and the models that the searches run on have 1,067 (stale) to 1,233
(grant) registers and 6,079 to 8,548 AND gates.

The whole-block model leaves out: resets after the first cycle, faults and
superpages (every leaf is a valid 4 KiB page), stores, AMOs and U-mode
lookups, the G stage and every context but one, ASID and address fences,
fences from core 1 and the far end, read errors, reads answered late, out
of order or in parallel, prefetch hints, a second MSHR per L1, more than
two lookups in flight per port, and any read of a data register before its
first write (such registers start at zero). The stale and answer tasks
leave out lookups on the instruction ports, and the bound task leaves out
fences.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Size
     - Kind
     - Depth
     - Result
   * - Slots quiet in reset, at most one grant per port per cycle, a credit
       with every grant, the lookup on its own bank
     - ``hs_sched``
     - 4 ports, 2 banks
     - k-induction (``sched-slots``)
     - 7
     - pass
   * - No lookup or fill on a bank whose slot was closed the cycle before
     - ``hs_sched``
     - 4 ports, 2 banks
     - k-induction (``sched-slots``)
     - 7
     - pass
   * - At most one fill per cycle, never with a lookup on its bank, on the
       answer's own bank, and no lookup to a waiter of the placed fill
     - ``hs_sched``
     - 4 ports, 2 banks
     - k-induction (``sched-slots``)
     - 7
     - pass
   * - Credits returned never exceed requests taken, and every queued request
       is granted at most once, from its own port and bank
     - ``hs_sched``
     - 4 ports, 2 banks
     - k-induction (``sched-credits``)
     - 7
     - pass
   * - A request reaches its bank within 71 cycles of the miss, with one
       miss per port, offers closed for at most 5 cycles in a row and walk
       answers at any time
     - ``hs_sched``
     - 4 ports, 2 banks
     - k-induction, harness invariants assumed from ``sched-credits``
       (``sched-bound``)
     - 8
     - pass
   * - A bank's offer is closed for at most 5 cycles in a row when the
       tracker takes a waiting miss within 2 cycles, with broadcasts,
       sweeps and fills
     - ``hs_l2_bank``
     - 2 sets of 2 ways, 2-deep miss queue
     - pdr (``l2_bank-slots``)
     - unbounded
     - pass (fails with a limit of 4)
   * - An urgent request older than every other queued request leaves its
       queue within 11 cycles, under the same condition
     - ``hs_sched``
     - 4 ports, 2 banks
     - k-induction, harness invariants assumed from ``sched-credits``
       (``sched-head``)
     - 14
     - pass
   * - A bank answer reaches exactly its waiters one cycle later, with its
       own MSHR, epoch and result, and nothing in reset
     - ``hs_resp_net``
     - 4 ports, 2 banks
     - k-induction (``resp_net-prove``)
     - 4
     - pass
   * - An answer names only misses that wait for it, on its page, never a
       miss already answered, and never an empty waiter set; the pending
       queue never overflows
     - ``hs_miss_tracker``
     - 2 banks, 2 entries, 2 pending
     - k-induction (``miss_tracker-prove``)
     - 3
     - pass
   * - An entry is walked again only after a broadcast that covers its page
       since its walk-done, or after a dropped fill, and an answer on offer
       reaches the age limit only after such a broadcast
     - ``hs_miss_tracker``
     - 2 banks, 2 entries, 2 pending
     - k-induction (``miss_tracker-prove``)
     - 3
     - pass
   * - Every miss is answered within 40 cycles when walks, takes and
       reports come in time
     - ``hs_miss_tracker``
     - 2 banks, 2 entries, 2 pending
     - k-induction (``miss_tracker-bound``)
     - 3
     - pass
   * - One broadcast outstanding; a fence is done only after every agent
       acknowledged its broadcast and, with the far end enabled, after an
       acknowledge matching its own request; done once per fence; the
       outgoing request is held until a matching acknowledge
     - ``hs_shootdown``
     - 2 cores, 2 banks
     - pdr (``shootdown-prove``)
     - unbounded
     - pass
   * - A fence is done within 24 cycles of being raised when agents and far
       end answer within 3 cycles
     - ``hs_shootdown``
     - 2 cores, 2 banks
     - k-induction, depth 28 (``shootdown-bound``)
     - unbounded
     - pass
   * - One read per ID on the bus, ARVALID held until ARREADY with a stable
       payload, RREADY high outside reset, every beat of an open read passed
       on once and a stray beat dropped
     - ``hs_axi_rd``
     - 2 IDs
     - pdr (``axi_rd-prove``)
     - unbounded
     - pass
   * - Every answer names a lookup of its port that is still without one, so
       each lookup gets at most one answer, and it is the page table's
       translation
     - unit contracts and their composition
     - 2 cores, 2 banks, 2 walkers
     - pdr, see the answer and grant proofs
     - unbounded
     - at most one answer: pass. The translation: follows from the walker
       pool's contract (``walker_pool-prove``), with the two links read in
       the RTL that the contracts list
   * - Every miss reaches its bank within the small block's 71 cycles,
       and an L1 never sends a miss for an MSHR whose miss is still waiting
     - ``hs_tlb``
     - 2 cores, 2 banks, 2 walkers
     - bounded search from reset, ``abc bmc3`` (``tlb-grant``)
     - 76 asked
     - not decided within the time limit (README, Measured results)
   * - Every accepted lookup is answered within 80 cycles when memory takes
       each address at once and raises no fence
     - ``hs_tlb``
     - 2 cores, 2 banks, 2 walkers
     - bounded search from reset, ``abc bmc3`` (``tlb-bound``)
     - 84
     - pass, bounded only

The credits task proves that the harness's age of every queued request
equals the scheduler's wait counter and that each queue keeps its requests
in order, and the head task proves that the oldest urgent request leaves
within 11 cycles. The grant bound task proves the small block's figure of
the formula in Grant bound. The 64-cycle bound at four requests per port
is not a guarantee of the scheduler, so no task asks for it.

The tracker's safety properties are a full proof. The harness states
where every L1 miss is held (a bank offer, the two intake registers, the
pending head, the word behind it, the stored pending words, the waiters of
an open entry, or the late waiters of a taken one), that an answered miss
has exactly one fill report on its way, that the registered key matches
agree with the keys of busy entries, that the words compared in an
allocate cycle hold the allocated key, and that the request, answer, pick
and push registers agree with the entry and word states. A pending word
that joined an entry holds no miss. With these the properties are
3-inductive, and Bitwuzla closes them in 35 s.

The harness also keeps its own record of which broadcasts since an entry's
walk-done cover that entry's page, with the coverage rule written out for
the harness's one context. The tracker may walk an entry again only after
such a broadcast or a dropped fill, and an answer on offer may reach the
age limit only after such a broadcast. The record lasts until the entry
is freed, because a taken answer may be offered again. Invariants tie each
held answer's age to the broadcasts that the snoop has not yet applied.

The tracker's answer bound of 40 cycles is proved by 3-induction on top of
the same invariants. Under the bound task's environment every entry state
has a longest stay, so each entry gets a rank, an upper bound on its cycles
until it is free:

* 15 cycles when queued and 14 in the request register;
* 13 when its walk starts, because a walk ends within four cycles when the
  other walk may end first;
* 7 when done and fetched now, plus the cycles until the offer ahead of it
  is taken; a done entry that is not yet the pick is fetched at the take
  of the other entry's offer, which covers an answer offered again beside
  a walked one;
* 6 when offered and 3 when the fill report is on its way, plus 10 when
  the entry has late waiters, for the offer made to them.

A miss held in an entry is free with it, except that an answered miss is
free with its own fill report. Misses that are not in an entry
stand in line (pending head, next word, the two stored words, older
first, the registered and the compared miss) and take entries in order,
words that joined an entry excluded: the first two as the busy
entries come free, the next two 16 cycles after the first two were
allocated. Each place also has its own trip to the pending head. A bank
offer waits out a closed intake, which clears within two cycles, and one
grant of the other bank when that bank has the turn, and then follows the
line. The invariant is that every busy miss's age plus its remaining cycles
stays under the bound, and the remaining cycles fall by at least one every
cycle. The ranks also need the walk ages of two walking entries to differ,
at most one queued entry, at most one done entry while an answer is on
offer, and no answer age without broadcasts. A taken answer takes late
waiters only while the pending queue is empty, so no entry is kept busy
by them while a miss waits for one. They are written for two entries, two banks and two pending
slots, and the harness stops with an error at other sizes in the bound
task. The bound task runs Bitwuzla, which closes the induction step in
about two minutes where Yices had not finished after five.

The whole-block searches are bounded, and none of them is a full proof.
PDR was tried on the stale property of the reduced model, and on the
answer property of a larger cut, and was stopped after about two minutes
at frame 12 to 13 with no output of an active port proved. K-induction
would need invariants over the registers of every unit, which the unit
harnesses state only for the tracker. The depths follow the bounds. The
bound task reaches step 83, where a lookup taken in the first three cycles
has lived its 80 cycles. The same task with a bound of 64 cycles fails at
step 68, so for lookups taken in the first cycles the answer time without
fences lies between 65 and 80 cycles. The grant task asks for 76 steps, so
that a miss at the scheduler from step 3 has waited its 71 cycles. The
step it reaches within the time limit is given in the README's table.

The ``stale``, ``answer`` and ``late`` tasks of ``formal/tlb.sby`` are not
part of ``make formal``. The stale and answer tasks ask for 84 steps, the
bound of the answer time, and a bounded search does not get there within
the time limit. A lookup accepted after the fence's done still needs a
whole walk after the fence, so a shallower search may hold no late answer
at all. The answer property is proved from the unit contracts instead, and
the stale invariant rests on the unit proofs (Stale-answer proofs) and on
the simulator's assertions in ``dv/top/tb_top_props.sv``.

The run times of the slowest formal tasks are given in the README (Known
issues).

Every unit harness also has cover points (the ``-cover`` tasks), so that a
proof cannot pass because its assumptions rule out all traffic. Every one
of them is reached. The whole-block harness keeps cover points for an
answer, a completed fence and a late answer in its ``cover`` task, which is
not part of ``make formal`` because it runs on the model without the
reductions and does not reach them within the time limit. That the
whole-block environment lets traffic through is shown by the failing
bound of 64 cycles instead: its trace takes lookups on all four ports,
answers lookups of three ports at steps 67 and 68 after their walks,
while the lookup that breaks the bound is still waiting at step 68.

Answer and grant proofs
~~~~~~~~~~~~~~~~~~~~~~~

The whole-block searches do not reach the depth that the answer property
needs, so we prove it by assume-guarantee reasoning at the small size (two
cores, two banks, two walkers). Each unit is proved alone against a contract
stated at its ports in the interface specification, in a harness whose
environment assumes only what the neighbouring units' contracts promise. A
composition model then replaces every unit by a small machine that keeps its
contract and nothing more, and proves that the block gives every accepted
lookup at most one answer, equal to the page table's translation or fault.
It also checks the environment assumptions of the unit proofs on the
answer path against the other units' contracts, so that the reasoning is
not circular. The assumptions that it does not check are listed below.

Translations are checked against a fixed page table with symbolic pages.
Frames are stored and passed on but never computed with (only a superpage's
frame bits are checked), so fixed distinct frames stand for any. The
harnesses give each page a different frame, and one page a walk fault, so a
translation delivered to the wrong page or a fault taken for a frame shows up.

The contracts:

.. list-table::
   :header-rows: 1

   * - Unit
     - Contract
     - Task
   * - ``hs_l1_tlb``
     - Given that each miss it sends gets one fill with its page's
       translation, every answer names a lookup still outstanding and
       carries its page's translation or fault, so no lookup is answered
       twice. A miss is sent only with a credit in hand, only for an MSHR
       whose miss is not out, and never for a page that another MSHR of
       the port has out.
     - ``l1_tlb-prove`` (1 MSHR), ``l1_tlb-mshrs`` (2 MSHRs),
       ``l1_tlb-mshrs4`` (4 MSHRs)
   * - ``hs_l1_tlb``
     - Without broadcasts, a lookup is outstanding for at most 8 cycles in
       which no miss of its port is out.
     - ``l1_tlb-bound``
   * - ``hs_l2_bank``
     - A lookup at the bank input in cycle N is answered in cycle N+2 to
       exactly its port and MSHR with its page's translation, or is offered
       once to the tracker with its port, page and refetch bit and held
       until taken. A refetch never hits. Each fill is reported once, two
       cycles after it, with its entry, and unless dropped it is answered in
       that cycle to exactly its waiters with its own result.
     - ``l2_bank-prove``
   * - ``hs_l2_bank``
     - When the tracker takes every miss at once and no broadcast comes, a
       lookup leaves the bank within 8 cycles, and from reset on the slot is
       never closed for more than 3 cycles in a row.
     - ``l2_bank-bound``
   * - ``hs_miss_tracker``
     - An answer names only misses that wait for it, on its page, never a
       miss already answered and never an empty set (existing proof).
     - ``miss_tracker-prove``
   * - ``hs_miss_tracker``
     - Given walks that return the page table's translation of the
       requested page, every walk answer carries the translation of its own
       tag's page.
     - ``tracker_value-prove``
   * - ``hs_walker_pool``
     - Every walk ends once, for an entry that was sent to walk, with the
       reference walk's fault and the level at which it stopped, or its
       frame, size and permissions.
     - ``walker_pool-prove``
   * - ``hs_sched``
     - A queued request is granted at most once, from its own port and
       bank, with one credit back in its grant cycle. A fill goes alone to
       its answer's bank, and no waiter of the placed fill gets a lookup in
       that cycle (existing proofs).
     - ``sched-credits``, ``sched-slots``
   * - ``hs_resp_net``
     - A bank answer reaches exactly its waiters one cycle later, with its
       own MSHR, epoch and result (existing proof).
     - ``resp_net-prove``

Two links of the value chain are read in the RTL rather than proved. The
scheduler places a walk answer by loading ``o_fill`` from the answer it
takes (``hs_sched_resolve``), and it stores and selects a request's whole
payload with the same slot index as the port, bank and prefetch bits that
``sched-credits`` follows.

Environment of each new harness:

* ``hs_l1_tlb`` (2 entries, 1 or 2 MSHRs, 4 credits): one Sv39 context in S
  mode, loads and fetches on two pages, the second of which faults in the
  walk, and 1-bit tags, so two lookups can be outstanding. The credit of a
  miss comes back at any time and its fill at any time after the credit,
  with the epoch of the miss or the current one. Broadcasts (SFENCE.VMA of
  everything or of one page) come at least two cycles apart, each with the
  next epoch, so fills are dropped and sent again. The bound task has no
  broadcasts.
* ``hs_l2_bank`` (bank 0 of 2, 2 sets of 2 ways, 2 superpage entries, a
  2-deep miss queue, 4 ports of 1 MSHR, 4 pages of which one faults):
  lookups and fills come only in the cycle after an open slot and never
  right after a fill without fault, and a port has at most one miss beyond
  its L1. A fill names ports whose miss the tracker holds for the fill's
  page, with the current epoch or the one before and any age. The tracker
  takes misses when it likes (at once in the bound task, within two cycles
  in the slots task). Broadcasts wait for the bank's acknowledge, and the
  bound task has none.
* ``hs_walker_pool`` (2 walkers, walk caches and G-stage TLB of 4 entries,
  2 tracker entries): one Sv39 context with ASID 0. The page's bits are bit
  0 of each VPN field, so of the eight pages two have leaves and six fault
  at some level. Memory is the table of the whole-block harness with one
  read open at a time, and the address and every beat may wait. Broadcasts
  (SFENCE.VMA of every page or of one page, for every ASID or for ASID 0)
  wait for the acknowledge of the one before.
* ``hs_miss_tracker`` for the value (2 banks, 2 entries, 2 pending slots, 4
  ports of 1 MSHR, 4 pages): banks hold a miss until taken and a port has at
  most one miss in the tracker. A walk ends once, for a walking entry, with
  the translation of the requested page. The scheduler takes answers when
  it likes and the bank reports the fill three cycles later, dropped or
  written. No broadcast comes, because a covered answer is walked again
  through the same path as a dropped fill. The harness also states where
  the value is kept (the stored result of every entry past its walk, the
  walk request register, the answer registers) and that the entry states
  agree with the request, answer and pick registers. These invariants are
  proved with the property.

The contracts that need no reference model also run as concurrent
assertions in every top-level test (``dv/top/tb_contract_props.sv``, bound
into every L1, bank, tracker and walker pool): an L1 answer names an
outstanding tag, a miss goes out with a credit and for a free MSHR, a bank
hit names the lookup of two cycles before and a fill answer its own waiters
and result, a bank miss is held until taken, a walk answer carries its
walk's result, and a walk ends once per request. The page-table values,
the bounds and the composition are checked by the proofs only.

Composition
^^^^^^^^^^^

``formal/hs_tlb_compose_formal.sv`` follows every L1 MSHR through the
block: free, in the scheduler's queue, at the bank input, in the compare
stage, in the bank's miss queue, held by the tracker, named by a placed
walk answer, in the response network and at its L1. Each step is free in
time and allowed only where the unit's contract allows it: a bank answers
a lookup exactly two cycles after its input or queues it, the tracker names
only misses it holds on the answer's page, a fill is reported two cycles
after the bank input and returns its waiters to the tracker when dropped,
and the network delivers one cycle later. A value bit travels with each
answer. The walker and tracker contracts set it for walk answers and the
bank contract for hits, and the L1 answers a waiting lookup with the value
of the fill of its page and a lookup settled alone with the values of the
fills that wrote its entries.

The model proves (``tlb_compose-prove``, four ports of one MSHR):

* every answer carries the page table's translation;
* a fill reaches an L1 only for a miss that is out and once (the model
  allows nothing else), and with a correct value, which is the L1
  contract's assumption;
* a port with a miss at the bank input has no other miss beyond its L1,
  and at most one bank answer names a port in a cycle, which are the
  bank's and the response network's assumptions;
* the tracker never holds more misses than its entries and pending slots.

These assumptions of the unit harnesses are not checked by any proof here:

* the epochs and ages that fills carry (the L1 and bank harnesses allow the
  miss's or the current epoch, and the bank harness any age), which the
  stale property is about;
* that the tracker holds a walk answer until taken and only adds waiters,
  which the scheduler's harness assumes from the interface specification;
* that a walk request is held until taken, which the walker pool's harness
  assumes;
* the walker pool's memory, one read open at a time, where the block's
  AXI read master allows one per walker.

Together with the unit proofs this gives the first half of the
specification's invariant: no accepted lookup is answered twice, and none
with a wrong translation. The walker pool's contract (``walker_pool-prove``)
and the L1 contract at two and four MSHRs (``l1_tlb-mshrs``,
``l1_tlb-mshrs4``) are proved by k-induction (see the results). That every
lookup is answered at
all is a bound, and it is not decided at the block. The L1 adds at most 8 cycles of its own
(``l1_tlb-bound``), the bank at most 8 when the tracker takes at once
(``l2_bank-bound``), and the tracker at most 40 when walks end within 2
cycles (``miss_tracker-bound``). Walks of the small block take longer than
that: a walk without walk-cache hits reads three lines of eight beats with
one read open at a time, so it takes more than 24 cycles, and no walk
bound is proved. The scheduler's grant bound is not decided either (see
below). The answer bound therefore still rests on ``tlb-bound``, a bounded
search from reset that reaches step 83 with an 80-cycle bound and no fences,
and on the simulator.

Grant bound
^^^^^^^^^^^

The 64-cycle figure of the Targets table holds under its own load, sixteen
ports of uniform random L2 hits (``top:measure_l2_throughput``). Under any
traffic the scheduler gives a longer bound, which follows from its
parameters and from the longest run of closed slots at a bank. We derive it
for a queued request F for bank b, counting F's first cycle in the queue as
its cycle 1.

* F turns urgent when its wait counter reaches ``URGENT_WAIT`` (U = 16).
  The keys are compared a cycle ahead of the ranking and the lists are
  registered, so S = 2 cycles later bank b's list ranks F among the urgent
  requests by age. F is settled from its cycle U + S + 1 = 19.
* From then on only requests queued for bank b with a wait at least F's
  can reach bank b first. New requests are younger, and an urgent port
  nominates only its oldest request. A port holds at most M requests, the
  MSHRs of its L1 or the queue depth if smaller, so at most P·M - 1 such
  requests exist, where P is the number of ports. With M = 1 they are one
  per other port.
* While an urgent request waits, bank b takes a lookup within W = 2C + 3
  cycles, where C is the longest run of cycles in which the bank's offer
  is closed: at most C closed cycles, a usable slot that a walk answer may
  take, the fill's write slot, at most C closed cycles again, and then the
  usable slot that the answer hold keeps for a lookup. That lookup goes to
  the top of bank b's list, which is F or a request ahead of it.

F therefore leaves its queue by its cycle U + S + 1 + P·M·W - 1 and is at
the bank input one cycle later, so the bound is

  B = U + S + 1 + P·M·(2C + 3).

In simulation the scheduler checks the steps of this derivation, not B,
because C has no bound at full size. ``a_urgent_in_order`` (each port
queue) checks that no younger request of a port is granted once a request
has waited U + S = 18 cycles, and ``a_ranked_first`` and ``a_ranked_slot``
(``hs_sched``) check the two rules for ranked requests of the interface
specification (Where requests meet). No assertion checks a cycle count,
since 64 requests for one bank, four from every port, cannot all reach a
bank that takes one lookup a cycle within 64 cycles. The proofs read the
RTL with ``SYNTHESIS`` defined and so read none of these assertions. The
scheduler's harness states the same rules, and ``sched-rule`` proves them
by k-induction at four ports, two banks and queues of four, for any slot
offers, walk answers and misses up to the credits. Its answers carry no
fault, so a fill without a write slot is checked only in simulation.

Every cause that closes an offer has its longest run in the bank slot row
of the interface specification. At the small size (two banks, a 2-deep
miss queue) the bank's offer is closed for at most C = 5 cycles in a row
when the tracker takes a waiting miss within two cycles (``l2_bank-slots``,
a full proof, which fails with a limit of four: two lookups that miss fill
the queue, the tracker takes their misses in turn and an address fence's
set read follows the miss path's run). The whole-block harness has four
ports of one MSHR, so B = 19 + 4·13 = 71 cycles, and 19 + 4·17 = 87 cycles
with the tracker's four-cycle wait (C = 7, see below). At full size the interface
specification gives runs of at most C = 4 while the tracker's intake is
open, which with one request per port would give 19 + 16·11 = 195 cycles.
Ports there hold four requests, and a port's older requests for other
banks also come first, each with its own bank's slot and a new
nomination, and a walk answer for another miss of a port keeps that port
out of the slot in which it is placed. The derivation above does not cover
M > 1, so no full-size figure is derived or proved.

The scheduler's part is proved by k-induction in ``sched-bound`` at four
ports, two banks and one request per port, with the bank's offers closed
for at most C cycles in a row and walk answers offered at any time. Its
harness follows the requests ahead of F once F is settled and asserts
that one of them or F reaches bank b within W cycles of the last one, and
that F's age less the cycles since then is at most 19 plus W for each
request that has gone. Both are proved with the bound, together with
invariants that tie the gap to the bank's state: without a walk answer
placed since the last grant the bank has been closed all along, and after
one it has been closed since that answer's slot. The task also assumes two
facts of one MSHR per port: an L1 has one miss in the scheduler at most,
and no walk answer, on offer or placed, names a port whose miss is still
in the scheduler.

The links of the composition at the small block are these:

.. list-table::
   :header-rows: 1

   * - Assumption of ``sched-bound``
     - Discharged by
   * - one miss per port in the scheduler
     - the L1 contract at one MSHR (``l1_tlb-prove``: a miss only for an
       MSHR whose miss is not out)
   * - no walk answer names a port whose miss is in the scheduler
     - ``tlb_compose-prove`` for the answers placed while the port's
       request waits, one MSHR per port. Answers on offer are not checked
   * - a walk answer is held until taken and its waiters only grow
     - the interface specification, not proved (see the composition)
   * - the bank's offer is closed for at most 5 cycles in a row
     - ``l2_bank-slots``, given that the tracker takes a waiting miss
       within two cycles
   * - the tracker takes a waiting miss within two cycles
     - not met. The tracker's own bound is four cycles, the condition of
       the four-cycle tasks, see below

The tracker takes from the banks in turn while its intake is open, and
its round-robin pointer moves only past a bank that it granted, so a bank
that waits through a grant to the other bank has the next turn. The intake
is closed while the stored pending words and the two intake registers
could overflow the pending queue. A bank that waited through a closed
cycle has no priority over a miss that the other bank offers in the next
open cycle. The cover trace of the fourth-cycle take shows this: the
intake is closed, the other bank's new miss is granted, the intake is
closed again for that miss, and the waiting miss is taken. Giving the
waiting bank priority was not tried. We expect it would not shorten the
worst case, because a grant closes the intake for the two cycles that its
miss spends in the registers whenever the queue is one word short of
full. A third closed cycle needs a full queue. We expect no such third cycle while a bank's
miss waits, at any size, but this is an argument and not a proof: the
capacity that covers every MSHR then leaves an entry free (each busy
entry holds a miss of its own), so the pending head takes or joins an
entry and a stored word moves up in every cycle, without waiting for a
walk. The small block's tracker has 8 entries and 8 pending slots, which
cover its 16 MSHRs (4 ports of 4) as the full size covers its own.

The slot contract, that a bank's waiting miss is taken by its fourth
cycle (``TAKE_WAIT`` = 3 cycles of wait), is written in
``formal/hs_tracker_slot_formal.sv`` on top of the tracker harness. It
adds no assumption to that harness, so it assumes the harness's place and
state invariants, which ``miss_tracker-prove`` proves on every trace, and
checks only the wait. At the tracker harness's size (2 banks, 2 entries,
2 pending slots, 4 ports of 2 MSHRs, at most 4 misses held) it is proved
by k-induction at depth 8 in ``tracker_slot-prove``. A take within two
cycles, the condition of the 71-cycle chain, does not hold, because
``tracker_slot-cover`` reaches a bank miss taken only in its fourth cycle.
With the four-cycle wait the bank's offer is closed for at most C = 7
cycles in a row (``l2_bank-slots_wait4``, pdr, fails with a limit of 6), and the
scheduler's bound task with C = 7 proves B = 19 + 4·17 = 87 cycles
(``sched-bound_wait4``, k-induction at depth 8). With a wait of three
cycles the bank's run is at most 6 (pdr, run once outside ``make
formal``).

The chain is therefore closed for 87 cycles only where the tracker proof
holds, at 2 entries and 2 pending slots, which are the tracker's sizes in
the whole-block harness (4 MSHRs, one per port). At the small block's 8
and 8 the four-cycle wait is checked only by bounded searches from reset,
run once outside ``make formal`` with every assertion but the wait
removed: no longer wait was found in steps 0 to 20 at 4 entries, 4
pending slots and 8 MSHRs, nor in steps 0 to 16 at 8 entries, 8 pending
slots and 16 MSHRs. The harness offers four pages, so at 8 entries few
misses reach the pending queue. With sixteen pages (a copy of the harness
with two more page bits) the search at 8 and 8 checked steps 0 to 22 and
had not finished step 23 after ten minutes. The intake's wait is not bounded by construction. It
rests on how fast the pending queue drains into free entries, and it is
proved only at the harness's size. The 71
cycles of ``sched-bound`` and ``l2_bank-slots`` hold only under a tracker
condition that the tracker does not meet.

The whole-block check (``tlb-grant``) asks for the 71 cycles of the small
block. A miss is first at the scheduler in step 3 at the earliest, so the
search needs 75 steps to see one wait its whole bound, and it asks for 76.
It does not get there within the time limit (README, Measured results), so
the bound is not decided at the block.

Results of the contract and bound tasks, each run alone with ``make
test-one`` while other solver runs shared the eight-core machine:

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - Result
     - Time
   * - ``l1_tlb-prove``
     - k-induction, depth 4
     - pass
     - 4 s
   * - ``l1_tlb-mshrs``
     - k-induction, depth 4
     - pass
     - 6 s
   * - ``l1_tlb-mshrs4``
     - k-induction, depth 4
     - pass
     - 47 s
   * - ``l1_tlb-spans`` (8 entries, two groups of four)
     - k-induction, depth 4
     - pass
     - 5 s
   * - ``l1_tlb-bound``
     - pdr
     - pass (fails with a limit of 4 cycles)
     - 25 s
   * - ``l2_bank-prove``
     - pdr
     - pass
     - 20 s
   * - ``l2_bank-bound``
     - pdr
     - pass (fails with a limit of 2 closed cycles)
     - 26 s
   * - ``tracker_value-prove``
     - pdr
     - pass
     - 87 s
   * - ``walker_pool-prove``
     - k-induction, depth 4
     - pass
     - 23 s
   * - ``tlb_compose-prove``
     - pdr
     - pass
     - 3 s
   * - ``tlb_compose-named``
     - pdr
     - pass
     - 39 s
   * - ``l2_bank-slots``
     - pdr
     - pass (fails with a limit of 4 closed cycles)
     - 18 s
   * - ``sched-bound`` (71 cycles)
     - k-induction, depth 8
     - pass
     - 171 s, two tasks at a time
   * - ``l2_bank-slots_wait4``
     - pdr
     - pass (fails with a limit of 6 closed cycles)
     - 18 s
   * - ``sched-bound_wait4`` (87 cycles)
     - k-induction, depth 8
     - pass
     - 152 s
   * - ``tracker_slot-prove`` (taken by the fourth cycle)
     - k-induction, depth 8
     - pass
     - 25 s
   * - ``tracker_slot-cover``
     - cover, depth 20
     - 5 points reached, a bank miss that waited 3 cycles among them
     - see the README
   * - ``sched-bound_cover``
     - cover, depth 28
     - 4 points reached, a settled request that had others ahead of it
       granted at step 23
     - 57 s
   * - ``sched-rule``
     - k-induction, depth 6
     - pass
     - 29 s to 41 s

Each harness has a cover task, and every point in it is reached
(``tlb_compose-cover`` 32 s, ``l1_tlb-cover`` 36 s, ``l2_bank-cover``
12 s, ``tracker_value-cover`` 49 s, ``walker_pool-cover`` 15 s). The bank
and walker pool cover tasks write no VCD traces, because writing them took
longer than the search.

A leaf answer and two walk ends close together lie too deep for the walker
pool's cover search, so the ``leaf`` and ``close`` tasks of
``formal/walker_pool.sby`` assert that neither happens and let a bounded
search (``abc bmc3``) find the first trace. ``close`` finds two walk ends
two cycles apart, at steps 20 and 22, in a trace where the memory holds
back one address and one beat, as an AXI slave may. ``leaf``, run with
``STALLS=0`` and ``BROADCASTS=0``, finds a walk that ends in a leaf at step
42, since a walk without walk-cache hits reads three lines of eight beats
one after another. With stalls and broadcasts it had checked steps 0 to 38
after 15 minutes without one. Both tasks fail by design when they find
their trace, and neither is part of ``make formal``.

PDR found no invariant for two contracts: the L1 at two MSHRs reached
frame 16 in 20 minutes, and the walker pool frame 18 or 19 in 600 s (frame
36 after 27 minutes with one walker, no stalls and no broadcasts). A walk
without walk-cache hits spans more than 24 cycles, so a bounded search from
reset cannot stand in for either. We therefore wrote the invariants into
both harnesses as assertions and prove them together with the contract by
k-induction (``smtbmc`` with Yices). Both close at depth 4 at the full
harness size, and the one-MSHR task ``l1_tlb-prove`` closes the same
way. The same L1 harness with 4 MSHRs, 2-bit tags and 4 pages
(``l1_tlb-mshrs4``) closes at depth 4 too, so the contract also holds at
the block's 4 MSHRs. ``l1_tlb-mshrs4`` is in the task list of ``make formal``.

* Walker pool (2 walkers, walk caches of 4 entries, 2 tracker entries).
  Every busy entry is held by exactly one running context or by the walk
  answer, and a running context walks its entry's page in the one context,
  at a level its walk reaches, with the table address of that level.
  A context waiting for memory has exactly one read, queued in the read
  register or open at the memory, and the memory's address and beats left
  agree with the context's address, line flag and beat count. A beat
  register, the PTE on its way from the walk cache and the check stage's
  PTE hold the table's word at the context's address. Each step in the
  look and write-back stages keeps its walk, reads the next table or ends
  it with the reference result. Every line of the walk cache that is valid
  or being filled has a key of the one context above the last level, its
  valid slots and the fill and write registers hold the table's pointers,
  no two contexts fill one line, and a hit in flight reads the right word.
  The G-stage TLB stays empty.
* L1 (2 entries, 2 or 4 MSHRs, 4 credits, 1-bit or 2-bit tags). Each
  outstanding tag is held in exactly one place: the lookup stage, the
  replay register, a waiter or the answer register, and a lookup held at
  the port carries a free tag. An MSHR waits for its fill exactly while its miss is in the
  miss port's register or out, the credits of the port plus the misses not
  yet credited equal the depth of 4, and busy MSHRs hold distinct pages. A
  waiter belongs to a busy MSHR on its tag's page, every busy MSHR has one,
  and a draining MSHR has an unflagged one. Held fills, entries and the
  install register hold the page's translation.

A deliberate wrong answer in a copy of each harness (the reference frame
of the other page, or a frame one higher in the L1) was caught by the
induction step, and a wrong stopping level of a faulting walk in a copy of
the walker pool's harness was caught as well.

Not decided:

* That every accepted lookup is answered (the answer bound), at the block,
  as above.
* The grant bound at the block, whose composition lacks the tracker's slot
  contract (see Grant bound).
* Answers around a change of the page table and its fence. The unit
  harnesses keep the table fixed, and the stale-answer proofs cover that
  case (Stale-answer proofs).
* The scheduler's payload and fill register, which are read in the RTL.
* Faults other than a page fault, superpages, the G stage, more than one
  context, and fences other than SFENCE.VMA of everything or of one page,
  which no new harness drives.

Stale-answer proofs
~~~~~~~~~~~~~~~~~~~

The invariant is that no translation older than a completed sync is returned.
Between a page-table write and the completion of the fence that covers it
either mapping is legal, and afterwards only the new one. A whole-block
search (the ``stale`` task of ``formal/tlb.sby``) does not reach the depth
this needs, so we prove it assume-guarantee instead. Each unit that holds or passes translations is
proved alone against a contract, and a small composition model replaces every
unit by its contract and proves the invariant from them. The harnesses are
``formal/hs_<unit>_stale_formal.sv`` and the composition
``formal/hs_tlb_compose_stale_formal.sv``, all run from ``formal/stale.sby``.

The L1, bank, tracker and walker harnesses share these abstractions:

* A symbolic page, chosen by the solver and held constant, and one other
  page. The watched page fills with an old frame (1) or a new frame (2), the
  other page always with frame 3. Frames are only carried, never computed
  with, so an answer with frame 1 is an old translation and nothing else.
* A watched broadcast B, chosen by the solver among the broadcasts that
  cover the page. Broadcasts step the epoch by one and at most one is
  outstanding, which is the engine's contract below.
* Two counters describe every epoch the harness sees. The distance of an
  epoch is the last broadcast's epoch minus it, modulo 16, and ``since`` is
  the number of broadcasts after B, saturating at 3 or 4. An epoch is older
  than B exactly when its distance exceeds ``since``. Because every contract
  also bounds the distance (at most 1 to 3), an old translation can only be
  judged while ``since`` is small, and the saturation loses nothing. The
  contracts therefore hold for any number of broadcasts, epoch wrap included.
* Data fields that no contract reads are tied to one value: one Sv39
  context (ASID 0, S mode, loads), 4 KiB leaves with R, W, X, A and D set and
  no fault, and fences of kind SFENCE.VMA with or without the address of one
  of the pages and with or without ASID 0 or 1.
* Reset is asserted in the first cycle only.

The contracts, from the walker pool down to the L1, are these. Cycle counts
refer to the cycle in which a value is on the unit's port.

.. list-table::
   :header-rows: 1

   * - Unit
     - Assumes
     - Guarantees
   * - Shootdown engine
     - Any inputs, and reset in any cycle.
     - Every broadcast carries the previous broadcast's epoch plus one, the
       first after reset epoch 1. A fence is done only after every agent has
       acknowledged a broadcast that carried it and was sent while the fence
       was raised, and one broadcast is outstanding at a time
       (``shootdown-prove``).
   * - Walker pool
     - Memory answers reads in order. A read accepted after the page-table
       write sees the new leaf, one answered before it the old leaf, and one
       in flight over it either. B follows the write.
     - Every walk-done carries the last broadcast's epoch. From the cycle
       after B no walk-done has the old leaf.
   * - Miss tracker
     - The pool's guarantee, with banks, scheduler and fill reports as in the
       tracker's own harness.
     - An answer on offer below the age limit is at most two broadcasts old.
       From the cycle after B one with the old frame is offered only with an
       epoch older than B.
   * - L2 bank
     - A fill below the age limit arrives at most three broadcasts old. From
       the cycle after B one with the old frame arrives only with an epoch
       older than B.
     - Every answer is at most one broadcast old. From the cycle after B an
       answer with the old frame carries an epoch older than B.
   * - L1 TLB
     - A fill arrives at most two broadcasts old. From the cycle after B one
       with the old frame arrives only with an epoch older than B.
     - From the cycle after its acknowledge of B no answer has the old
       frame.

The engine's epoch step is the new task ``stale-engine``. The rest of its
contract is the existing ``shootdown-prove`` result, which was read for this
and is not repeated. The response network's one-cycle stage with unchanged
epoch and result is ``resp_net-prove``. The scheduler is modelled as the RTL
places an answer (a taken answer reaches its home bank in the next cycle,
unchanged). That copy is read from ``hs_sched_resolve``, not proved.

Unit proofs
^^^^^^^^^^^

Each unit harness states the guarantee as assertions and adds invariants over
the unit's registers until the guarantee is inductive. The invariants are
proved with it.

* L1 (``hs_l1_stale_formal.sv``, 2 entries, 1 MSHR, 2 credits): lookups are
  held until taken, credits come back one per miss, a fill comes once per
  miss sent, for that miss's page, at least a cycle later. The invariants tie
  the harness's broadcast, credit and miss bookkeeping to the L1's
  registers, state that every entry, held fill, install and stage-1 lookup
  holds the harness's context and pages, that the L1's history keeps B while
  it is among the last two broadcasts, and that once B is applied no valid
  entry, held fill, install or answer register holds the old frame.
* L2 bank (``hs_l2_bank_stale_formal.sv``, bank 0 of 2, 2 sets, 2 ways,
  2 superpage entries, miss queue of 2): lookups and fills only in offered
  slots, never both, nothing in the slot after a fill without fault. Fills
  carry any age, so fills at the age limit are included. The address fences
  name one of the two pages or a page of the other bank, so the home set
  read, the remote cleanup, the sweep (ASID fences) and the V=0 clear can
  all run. The invariants state that every valid way word and pending write is a
  translation the harness can give, that the superpage array stays empty,
  that the history holds B while it is among the last four broadcasts, and
  that a valid way with the old frame exists after B only while B's cleanup
  is active or its set clear is due in that cycle. A sweep reads only the
  sets held at its broadcast, so during a sweep such a way must lie in a set
  still held, planned or being read, compared or cleared.
* Miss tracker (``hs_miss_tracker_stale_formal.sv``, 2 banks, 2 entries,
  2 pending slots, 4 ports with 2 MSHRs): the bank, walker and scheduler
  environment of ``hs_miss_tracker_formal.sv`` (capacity, one walk-done per
  walk, reports three cycles after a take, dropped or not), with broadcasts
  at least two cycles apart. The pending RAM is not reset, so its words are
  assumed to start as misses the banks could send, which changes nothing
  because a word is read only after it is written. The invariants state the
  entry states against the walk and report bookkeeping, that every stored
  result is the walk's and an old one belongs to the page, and that a done
  or offered answer below the age limit is behind the broadcasts by exactly
  its age, which equals the broadcasts the snoop has not yet applied.
* Walker pool (``hs_walker_pool_stale_formal.sv``, 2 contexts, walk cache
  and G-stage TLB of 4 entries): both pages lie in one 2 MiB region and
  share the root, middle and last-level tables, and only the watched page's
  leaf changes, once. The memory takes a read when it likes and returns its
  beats in order after any delay. The invariants state that the old leaf can
  sit only in a read accepted before the write, in the beat register of a
  context reading the last level, or in the step pipeline, and that after B
  such a context is marked overtaken or has the fence pending. Further
  invariants tie the reads, statuses, addresses, beat registers and
  walk-cache lines to the page table, and state that no two contexts fill
  one walk-cache line. Those of the walker pool's contract harness are
  added: each step in the look and write-back stages keeps its walk and
  reads the next table, a finished step's frame belongs to its page, the
  check stage holds the word at its address, a walk-cache hit in flight
  reads the right word and a walk-cache PTE lies above the last level.
  Each step in flight also reads the level after its context's, or ends at
  it, and a step that ends a walk stops and settles it. The end or release
  of one walk-cache line never meets the fill of another. With these the
  induction closes at depth 3 instead of 8.

A deliberate test bug was applied to a copy of the RTL for each unit, to
check that its harness can fail. Each one was found by a bounded run of the
harness without its invariants:

.. list-table::
   :header-rows: 1

   * - Test bug (copy only)
     - Found
   * - L1 keeps every fill regardless of the history
     - old answer after the acknowledge, step 6
   * - L1 does not ask again for a held fill that the broadcast covers
     - old answer after the acknowledge, step 8
   * - bank keeps an older fill without checking the history for cover
     - old answer with an epoch not older than B, step 6
   * - bank hits on covered entries during cleanup
     - old answer with an epoch not older than B, step 8
   * - tracker treats a covering broadcast as one that misses
     - old answer offered with an epoch not older than B, step 13
   * - tracker does not count a broadcast in the walk-done cycle
     - answer below the age limit offered more than two broadcasts old, step 12

The walker pool's test bug (a fence without an address does not overtake a
walk) was not found this way. The bounded run reached step 27 in 17 minutes
and was stopped, while a walk needs 36 steps from reset. With its
invariants the proof of that copy fails its induction step, on the
invariant that a context which may hold the old leaf after B is marked, but
no trace of an old walk-done was produced.

Composition
^^^^^^^^^^^

The composition model (``stale-compose``) has no RTL. Core 0 raises one
fence after the page-table write and holds it until done, and B is the first
broadcast that carries it. Each unit's outputs are free but for its
guarantee, and the model asserts every unit's assumptions on what reaches it
and the invariant itself: a lookup accepted at an L1 after the fence's done
never gets the old frame. It models two L1s, two banks, the pool, the tracker
and the response network, and follows one lookup.

The offsets between units are what the composition checks. A bank answer of
cycle t reaches the L1 in t+1, and a taken answer reaches the bank in t+1. A
broadcast in cycle t raises distance and ``since`` alike in t+1, so a
guarantee stated at the sender is the receiver's assumption one cycle later.
When the broadcast in between is B itself, ``since`` is 0 at the receiver
and the distance is at least 1, because the sender's epoch predates B. The
tracker's bound of two becomes the bank's bound of three in this way, and
the bank's bound of one the L1's bound of two. The L1's acknowledge of B
comes before the engine's done, and the followed lookup is accepted after
the done and answered at least a cycle later, so its answer falls in the
L1's guarantee.

Results of the stale-answer tasks
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Run times are the wall-clock seconds that ``make test-one
TEST=formal:stale-<task>`` recorded, one task at a time on the shared
machine, with two other solver runs beside it. The cover tasks were run
with ``sby`` directly. The engine, L1 and walker rows were run again on the
RTL with fault stopping levels, two of our tasks at a time while other
work loaded the machine (load average 7 to 16).

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - Depth
     - Time
     - Result
   * - ``stale-engine``
     - pdr
     - unbounded
     - 1
     - pass
   * - ``stale-l1``
     - k-induction, Yices
     - 6
     - 6
     - pass
   * - ``stale-bank``
     - k-induction, Yices
     - 8
     - 43
     - pass
   * - ``stale-tracker``
     - k-induction, Yices
     - 6
     - 5
     - pass
   * - ``stale-compose``
     - k-induction, Yices
     - 4
     - 0
     - pass
   * - ``stale-walker``
     - k-induction, Yices
     - 3
     - 99 (287 at depth 8)
     - pass
   * - ``stale-l1_cover``, ``stale-bank_cover``, ``stale-tracker_cover``,
       ``stale-compose_cover``
     - cover
     - 16 to 24
     - 8, 15, 13 and 1
     - every cover point reached
   * - ``stale-walker_cover``
     - cover
     - 40
     - 757
     - every cover point reached (step 36), beyond the time limit

The cover points show that each environment lets the watched case through:
an old answer before B and a new one after the acknowledge at the L1, an old
fill arriving after B at the L1 and the bank, an old answer offered by the
tracker after B, and a lookup answered after the done in the composition.

What is not covered
^^^^^^^^^^^^^^^^^^^

Every contract above is proved, and so is their composition. The walker
pool's induction closed only after about twenty runs, each adding the
invariants that the failing induction trace showed missing (walk states and
addresses, reads in flight, beat registers, walk-cache lines and reads, and
no two contexts filling one walk-cache line). Its base case alone says
little, because a walk from reset needs 36 steps to finish
(``stale-walker_cover`` reaches the first walk-done at step 36, in 757 s,
which is beyond the time limit, so that task is not for ``make formal``).
PDR on the pool without the invariants ran for 25 minutes, reached frame 23
with one of the two assertions proved, and was stopped.

The proofs leave out:

* resets after the first cycle, faults, superpages and splintered entries,
  global leaves, the G stage, V=1 contexts, HFENCE kinds, read errors and
  prefetch hints,
* changes of non-leaf PTEs, because only the leaf changes in the walker
  harness, so walk-cache lines never hold a changed PTE,
* the scheduler's copy of a taken answer, which is modelled from the RTL,
* more than one watched page or sync at a time, and the far end.

These tasks carry the stale-answer property in place of a whole-block
search. The simulator still checks the whole-block invariant
in every top-level test (``dv/top/tb_top_props.sv``). The concurrent forms of the unit contracts
are written in each harness under ```ifndef SYNTHESIS``, but no simulation
reads the harnesses.

Coverage
--------

Line and branch coverage comes from Verilator, because the simulator that
runs the test suite counts neither. ``make coverage`` builds each testbench
once with ``--coverage-line --coverage-user`` and runs all of its tests: the
top-level tests with their listed seeds, and each unit testbench with seeds
1 and 2 and the runs listed in its own ``tests.txt``. Every run starts from
random register values. The data of all runs is merged with
``verilator_coverage``, and ``cov/report.py`` reports the files in ``rtl/``,
one row per file and a total. Testbench code is not counted.

Verilator places a point on every procedural block and on every arm of an
``if``, ``case`` or conditional operator, the implied ``else`` of an ``if``
included. We count:

* a line for each statement line of a block or arm, covered when one of
  them ran,
* a branch for each arm, covered when it ran.

The points of all instances and parameter sets of a module are added up, so
an arm is covered when it ran in any of them. A continuous assignment without
a conditional operator has no point, and toggle and expression coverage are
not collected. Note that a combinational block counts as run whenever it is
evaluated, so the figure shows which code was reached and not how well its
results were checked. The mutants measure the checks.

The target fails when lines or branches are under 90 %, when a build fails,
or when a run fails without being listed as a known failure. A failed run
writes no coverage data, so the result line says how many runs the figure
comes from. The covergroups of the top-level testbench are read from the
merged data and printed bin by bin, with the empty bins named. They do not
decide the result. Per-file figures are written to ``build/cov/report.txt``,
the missed lines and arms to ``build/cov/uncovered.txt``, and annotated
sources to ``build/cov/annotate/``.

Exclusions
~~~~~~~~~~

``cov/exclusions`` holds one rule per line: the file, the arm (``*`` for
every arm), the text of the source line on which the point starts, and the
reason, separated by ``|``. Code is excluded only where it cannot be reached
by design. A rule must match points on exactly one source line, or the
target fails, so a rule cannot outlive its code or spread to new code.

.. list-table::
   :header-rows: 1

   * - Excluded point
     - Reason
   * - Implied ``else`` of the ``$isunknown`` guard of the assertions in
       ``hs_walk_pte_check``, ``hs_walk_snoop`` and ``hs_walk_step``
     - The guards are simulation-only code under ```ifndef SYNTHESIS``.
       Verilator simulates two states, so ``$isunknown`` is never true.
   * - ``default`` arm of the fence kind ``case`` in ``hs_pwc``
     - ``fence_kind_e`` names three of the four codes of its field and the
       other arms take all three. The fourth code is not a fence kind that
       any port may carry.

Results
~~~~~~~

The figures of the last ``.ci/run`` in a clean clone are in the README's
measured results. They come from 87 of 88 runs. The run without data is the
known failure ``sched:sweep``, which ends on its failing checks. The lines
and arms never taken are listed in the README (Known issues). Four files
have no point: the two
packages, ``hs_l2_entry_match`` and ``hs_tlb``, which hold only continuous
assignments and instances.

The top-level covergroups, with the corner-case covergroups
(``cg_misaligned``, ``cg_split``, ``cg_race``, ``cg_global`` and
``cg_burst``), have 185 bins, and the README gives how many of them the
last run hit. The bin of a guest 512 GiB page over a host 1 GiB page
(``cg_answer.cp_levels``) is reached only by some random draws. The tests
``access_fault_final`` and ``guest_512g_host_2m`` reach the bins that the
random tests may leave empty: an AMO or HLVX lookup answered with an
access fault on the final G-stage read, HFENCE.GVMA with an address and
without a VMID, and a guest 512 GiB page over host 2 MiB pages.

L1 TLB
------

The L1 unit testbench (``tb_l1_tlb``) plays the scheduler, the banks and the
shootdown engine around one ``hs_l1_tlb`` with 48 entries. Its translations
come from a table of regions, and a broadcast that changes a region adds a
version of it. The scoreboard checks every answer in two ways:

* against the versions of its region that are live when it is answered. A
  version that a covering broadcast replaced stops being live in the cycle of
  that broadcast's acknowledge. A version that is a fault with
  ``fault_s1_leaf`` clear is replaced only under a fence without an address,
  because an address fence covers such a fault only when a first-stage leaf
  decided it.
* against a model of what the L1 may hold. Every answer that the L1 does not
  settle alone must be the answer of an entry of the model that matches the
  lookup's page and context.

A fill enters the model when the L1 must keep it, that is, when its epoch is
the L1's or when the last ``L1_HISTORY`` broadcasts are all those since its
epoch and none of them covers it. A fill that arrives in a broadcast cycle is
judged before that broadcast and is then covered by it like any entry. A
broadcast marks the entries it covers, and they leave the model in the cycle
of its acknowledge. We use the least coverage that the interface
specification asks for, so the model holds at least what the L1 holds. The
model fails a hit on an entry
that a completed broadcast removed, even when the page still gives the same
answer, and a hit on anything never filled. It reads none of the L1's state.

The directed case ``directed_full_drop`` fills the array, lets one lookup
miss on a page whose fill arrives with a broadcast that covers it, and looks
the page up again after the acknowledge. Where the region table of a seed
holds too few pages to fill all 48 entries, the case adds 4 KiB pages of its
own. Only one lookup waits on the miss.
With more, the broadcast removes their held answers, the L1 sends the miss
again, and that install replaces a stale entry before the page is looked up.

The top-level test ``l1_dropped_install`` builds the same case through the
whole block. Port 0's L1 is filled with 48 pages that it has not seen, and
one lookup misses on a new page. Once the walk has read the new page's leaf,
the leaf is remapped and core 3 fences the page by address. The fence is
first valid 2 to 25 cycles after the leaf read, one offset a round. The test
watches the fill net at the L1 (``u_resp_net.o_fill_valid``) and the L1's
``i_inv_valid``, and it fails unless some round has the fill and the
broadcast at the L1 in one cycle with no miss sent again. Each round then
looks up the new page and every page of the array, the victim's included,
and the scoreboard checks the answers against the reference model. On the
current RTL one round reaches the alignment, with the fence 10 cycles after
the leaf read (``make test-one TEST=top:l1_dropped_install``).

.. list-table:: Current RTL
   :header-rows: 1

   * - Run
     - Result
     - Content model
   * - ``l1_tlb:1``
     - 223,040 checks passed, none failed
     - 15,540 fills kept, 632 dropped, 11,574 hits checked
   * - ``l1_tlb:2``
     - 213,372 checks passed, none failed
     - 14,573 fills kept, 568 dropped, 11,689 hits checked
   * - ``top:l1_dropped_install``
     - 3,593 checks passed, none failed
     - alignment in 1 of 24 rounds

Dropped install as a deliberate test bug
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

To see whether these checks catch the fault of design review row R17, we
reverted its fix in ``rtl/hs_l1_array.sv`` on a copy of the tree, as a
deliberate test bug that was never committed, and ran the three runs there.
Every run failed.

.. list-table:: Fix reverted
   :header-rows: 1

   * - Run
     - Checks failed
     - How it was caught
   * - ``l1_tlb:1``
     - 21
     - In each of the four rounds of ``directed_full_drop`` the two lookups
       after the acknowledge hit the dropped translation and failed both the
       model ("no translation that the L1 may hold gives it") and the
       version check. The first, at cycle 3130, was accepted in cycle 3128.
       The valid-bit check failed five times, first at cycle 3126, once of
       them in the random traffic with no lookup of the page to follow.
   * - ``l1_tlb:2``
     - 22
     - As on seed 1, with the first failing hit at cycle 4869 and the
       valid-bit check failing four times. Two more hits on the last round's
       stale entry (cycles 10762 and 11622) were page faults that the new
       version gives as well, so only the model failed them.
   * - ``top:l1_dropped_install``
     - 1, and the assertions ``a_no_stale`` and ``a_answer_legal``
     - The round with the fence 10 cycles after the leaf read met the
       broadcast in cycle 8404. The new page's lookup, accepted in cycle
       8411 after the fence had completed, hit the L1 two cycles later and
       returned the old frame (``ppn`` 0x60001b8 where the model gives
       0x7000008).

The unit runs used the parameter of the data ports only, and the top-level
test fills a data port, so the 32-entry instruction array was not run with
the fix reverted.

Held-back lookups
~~~~~~~~~~~~~~~~~

The directed case ``directed_replay`` holds lookups back. Every MSHR is
filled with misses that answer 24 cycles later, and a lookup that needs
another MSHR is held back and repeated when one frees, while the next lookup
waits on the port with other access fields. It runs two kinds of rounds:

* Install rounds (72). The first miss is a page of a new 2 MiB region and
  the held-back lookup is another page of it, so the repeat hits the
  superpage that the first fill has just installed. After a flush these
  installs fill the array and then replace its entries.
* Resident rounds (two per group of four). The misses are unmapped pages,
  whose faults install nothing, and the held-back lookup makes an access
  that the G stage denies to a cached page in the chosen group. The repeat
  checks that entry again and refetches.

The waiting lookup goes to the same region, to another cached region or to
an unmapped page. Permissions and fields are drawn so that one field of the
waiting lookup (access type, priv, sum, mxr, vs_mxr, hlvx or V) would change
the model's answer for the held-back lookup, a different field each round.
A repeat is counted when the held-back lookup answers or sends its miss and
every lookup on the port since the hold had other access fields. The
testbench finds the held-back lookup from the L1's park strobe, one cycle
after acceptance, and the entries that the repeat matched from the installs
it has seen (install strobe and victim index). It fails unless some repeat
was counted, every group of four was reached and every field would have
changed some answer. These probes only place and count the cases. The
answers are checked by the scoreboard.

Three faults of the per-group request select were planted by hand as
deliberate test bugs, each on a copy of the repository with
``mutants/run.sh`` and a scratch row, and are not rows of the drawn table:
the select's arms swapped, every entry reading the first group's request
(``SPAN = 0``), and the G-stage paging flag read from ``s1_mode``.
``l1_tlb:2`` reports a wrong answer for each of them. The second survives
the unit test without this case, every top-level test and the L1 formal
tasks, whose lookups no entry denies, so a wrong request changes no answer
there. ``formal:l1_tlb-spans`` proves only that each group's request is the
stage-0 request, not which group's request an entry's check reads.

.. list-table:: Held-back lookups (``make test-one TEST=l1_tlb:1`` and ``TEST=l1_tlb:2``)
   :header-rows: 1

   * - Run
     - Repeats with other fields on the port
     - On a cached entry (resident)
     - Per group of four
     - Per deciding field (access, priv, sum, mxr, vs_mxr, hlvx, V)
   * - ``l1_tlb:1``
     - 96 of 96 holds
     - 96 (24)
     - 4 to 12
     - 47, 35, 20, 15, 12, 20, 23
   * - ``l1_tlb:2``
     - 96 of 96 holds
     - 96 (24)
     - 2 to 12
     - 59, 36, 19, 22, 14, 15, 22

Miss tracker
------------

The tracker unit testbench (``tb_miss_tracker``) runs two random
environments, one at full size (four banks, 32 entries, 32 pending slots)
and one small (two banks, four entries, eight pending slots), and a set of
directed cases at the small size. The random environments play the banks,
the walker pool, the scheduler and the broadcasts, and keep their own model
of every entry. Beside the answer checks they check in every cycle that the
offered answer carries the age and epoch of the model, that an answer is
never first offered at the age limit, that a fill report drops an answer
only after a broadcast that covers it, and that a new walk never takes a
page whose first walk is still in flight or on offer in another entry.

The directed cases are these:

* an answer held on offer through unrelated broadcasts, every cycle or
  every other cycle, follows their epoch, is placed once, is kept by the
  bank and its page is walked once,
* a covering broadcast while the answer is on offer makes exactly one new
  walk,
* misses on one page in one cycle, while its walk is in flight and while its
  answer is on offer, start one walk, and every waiter is answered,
* with the tracker full, misses on a page that waits in the pending queue,
  and on it once it has an entry, start one walk.

Two more cases run alone (``miss_tracker:coalesce_race``). In the first, a
miss arrives while its page's answer is on offer and the scheduler takes
the answer one, two or three cycles after the miss, before the tracker
decides the miss two cycles after its intake. In the second, two misses on
one page wait in the pending queue with other pages between them, and the
first one's answer leaves before the second reaches the head. Each page
must be walked once, under the one-walk-per-page rule of the interface
specification (Where requests meet). The run is in ``tests.txt`` and is
not a listed known failure, so it must pass in ``make test``. The top-level
walk monitor would not catch a second walk in the first case, as described
above.
