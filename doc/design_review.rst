Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second reading of the plan against the
requirements added cases S1 to S6, and the protocol models added M1. Each row
gives the failing case, its severity, the fix or the reason for none, and the
test or run that covers it. A row whose test does not exist yet says so.

The later changes to the bank slot (``o_slot_open`` from a register, the
scheduler's own mask after a fill), the epoch limits (the walk answer's
``age``, the bank and L1 broadcast histories), the home bank's set read and
the engine's turn after reset were reviewed the same way, from the
specification and the architecture only, and added R11 to R14. We worked
these cases cycle by cycle and found them to hold: a walk-done or a take of a
walk answer in the cycle of a broadcast, a closed slot while answers queue,
the transit bound of four broadcasts at the bank's check, a fill as old as
the oldest broadcast in the history, epoch wrap at sixteen, an answer held
across a reset, an address fence whose home bank is not where a superpage
or splintered entry sits, and two resets within 20 cycles with a far end that
acknowledges the first resync after the second reset. The budget of the
combinational walk-answer ready was not part of this review, and was
reviewed with R18 to R24 below.

The sweep of held sets only, the walk-answer hold of one slot, the epoch
of an answer on offer and the rule of one walk per page were reviewed the
same way, from the requirements, the specification and the architecture
only, and added R18 to R24. We worked these cases and found them to hold:
a sweep of one held set (read at B+3, acknowledge at B+5) and of every set
(259 cycles, under the 400-cycle sync target), a fill checked in the
broadcast cycle, back-to-back sweeps, the second usable slot with one
offer channel, the ready budget of 500 ps in four gate levels, answers
taken in the cycle before, of or after a broadcast, the L1's two-broadcast
history, and an answer waiting on a closed bank with 32 entries and 32
pending slots behind 64 MSHRs. R25 was found by reading the walker pool.

The fault-region change and the bank slot offer a cycle ahead were reviewed
from the specification, the architecture and the RTL, and added R26 to R29.
R28 and R29 were shown by copies of the fault progress test whose fences
fall inside the region of the stopping PTE. Their fixes led to R30, shown
the same way. The fixes of R28 to R30 were then reviewed from the
specification, the privileged specification and the RTL by a reviewer who
had no part in them, and a probe on a copy of the walker pool unit test
added R31.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A guest 2 MiB page over host 4 KiB pages leaves 4 KiB combined entries
       in many banks, sets and L1 entries. One V=1 address fence cleared only
       the matching piece, and a walk in flight under the same guest leaf was
       not overtaken.
     - high
     - Entries keep their guest leaf size. L1s and superpage arrays compare
       V=1 address fences at that size. 4 KiB L2 entries made from a larger
       guest leaf are marked splintered, and any V=1 address fence clears
       them all in one cycle. The walk snoop compares at the guest leaf size.
     - L1 and bank unit tests for the guest-size compare and the
       splintered clear, and the top-level test ``fence_guest_superpage``.
   * - R2
     - The VS-stage walk cache filled all eight PTEs of a line as usable. A
       leaf or invalid PTE in the line, changed and fenced by address, was
       served after the fence.
     - high
     - A valid bit per slot, set only for a valid non-leaf PTE.
     - The walker pool unit test (lines mixing pointers, a leaf and an
       invalid PTE, changed under address fences) and the top-level test
       ``fence_walk_cache_line``.
   * - R3
     - A store and a load from two cores missing on one clean page share one
       walk, and the walker applied the store's D-bit rule to both.
     - high
     - Walk answers never depend on the access type. Entries keep both
       stages' permissions with W only where that stage's D is set, and each
       L1 checks its own access.
     - Top-level test ``coalesce`` (store and load on a clean page, fetch
       and load on an execute-only page, both orders).
   * - R4
     - Two walk answers for one port in different banks were placed in one
       slot, and one was lost.
     - high
     - The scheduler places at most one walk answer per slot and leaves its
       waiters out of that slot's matching. An assertion in the response
       network checks one fill per L1 per cycle in every test.
     - Scheduler unit test, the response network assertion in every test,
       and the top-level test ``fence_sweep_answers``.
   * - R5
     - With the tracker full, banks refused lookups, so L2 hits waited for
       walks and the grant bound depended on memory.
     - high
     - A 32-deep pending queue in front of the tracker covers every L1 MSHR.
     - Tracker unit test, and the top-level test ``mshr_flood``.
   * - R6
     - A walk translated its page-table address through the G-stage TLB, an
       HFENCE.GVMA at that address retired while the read was in flight, and
       the walk filled the old translation.
     - high
     - Every HFENCE.GVMA overtakes every walk of its VMID, or every V=1 walk
       when it names none.
     - Walker pool unit test, the Murphi message model (``epoch_gvma``) and
       the top-level test ``fence_gvma_table``.
   * - R7
     - A late acknowledge for a cross-cluster request dropped by a reset
       retired the next request.
     - high
     - A toggle bit echoed by the acknowledge, and see S4.
     - Shootdown unit test, the Murphi message model (``epoch_xc``) and the
       top-level test ``xc_reset``.
   * - R8
     - The matcher's four sequential bank steps over sixteen ports came to
       about 24 gate levels.
     - high
     - Three-stage matcher with a per-bank ranking of the best candidates and
       a short sequential resolution.
     - Scheduler unit test, the top-level test ``measure_l2_latency``, the
       synthesis estimate of ``make synth`` and the scheduler's layout in
       ``make pnr`` (``doc/implementation.rst``, Layout results).
   * - R9
     - HFENCE.GVMA with an address flushes the VMID's combined entries, so it
       sweeps and cannot meet the 40-cycle single-address target.
     - medium
     - None. The requirements make GVMA by address VMID-wide. It is held to
       the wide figure of 400 cycles.
     - The top-level test ``measure_sync`` reports GVMA by address against
       400 cycles.
   * - R10
     - A single-address fence queued behind an ASID-wide sweep took about
       290 cycles.
     - medium
     - None. The engine serializes. The targets hold with no fence queued
       ahead, and the specification gives the added wait.
     - The top-level tests ``measure_sync`` (no fence queued ahead) and
       ``fence_all_cores`` (every core fencing at once, none lost).
   * - S1
     - A loop of single-address fences on unrelated pages kept replaying a
       cold walk from the root, so the walk never finished.
     - high
     - An address fence covers leaf PTEs only, and reads issued after the
       broadcast see new memory. A walk with a first-stage read outstanding
       marks the fence and replays only if that PTE is a leaf (or invalid)
       whose page contains the address.
     - Walker pool unit test (walks under unrelated address fences), the
       Murphi message model (``storm`` passes, ``storm_replay`` shows the old
       rule starving) and the top-level test ``walk_fence_loop``. That test
       found the same starvation one step later, at the bank, which dropped
       a finished walk's fill for any later invalidation. The bank now keeps
       the last invalidations and accepts an older fill that none of them
       covers.
   * - S2
     - Guest physical addresses were cut to 50 bits, so a guest PTE with a
       high PPN reached the wrong page instead of faulting.
     - high
     - Guest physical addresses are 56 bits everywhere. Bits above the
       G-stage width fault as guest-page faults with the whole address.
     - Walker pool and L1 unit tests. No directed top-level test exists; the
       random top-level tests check the rule through the reference model.
   * - S3
     - A final G-stage fault hid the first-stage permission fault that comes
       before it (a store to a read-only guest page whose frame the host has
       unmapped).
     - high
     - A fault of the final G-stage translation carries the first-stage leaf
       permissions, and each L1 checks them first for each waiter.
     - L1 and walker pool unit tests. No directed top-level test exists; the
       random top-level tests check the rule through the reference model.
   * - S4
     - After a reset a stale cross-cluster acknowledge could carry the same
       toggle as the new request and retire it.
     - high
     - After reset the engine sends a resync request and sends no fence until
       its acknowledge returns. The far end answers in order.
     - Shootdown unit test, the Murphi message model and the top-level
       tests ``xc_stale_ack_toggle``, ``xc_reset`` and ``reset_fences``. See
       M1.
   * - S5
     - The fence request could not tell a guest's SFENCE.VMA from the host's.
     - medium
     - The specification makes a core send a VS-mode SFENCE.VMA as
       HFENCE.VVMA with its current VMID, which is the instruction's meaning.
     - Specification only. The engine treats FENCE_SFENCE_VMA as covering
       V=0 translations.
   * - S6
     - Matching misses on a context that included privilege, SUM and MXR
       either lost a miss in the tracker or prevented coalescing.
     - high
     - The translation context is V, both modes, ASID, VMID and both roots,
       normalized, for L1 MSHR and tracker matching. Privilege, SUM, MXR and
       HLVX stay with each waiting lookup.
     - L1 and tracker unit tests, and the top-level tests ``coalesce`` and
       ``context_alias``.
   * - M1
     - Found by the Murphi message model after S4 was adopted. A far end
       reset while it holds a request it has already acknowledged takes the
       request again and acknowledges it twice. A near reset that follows,
       with the duplicate still in the link, lets the resync request take the
       duplicate as its own acknowledge, and the next fence retires early.
     - high
     - The acknowledge path between two clusters must be shorter than a
       reset pulse, so every acknowledge launched before a cluster's reset
       reaches it while it is still in reset. The specification states the
       rule. The resync request is still needed, since the toggle bit alone
       fails even with that rule.
     - The Murphi message model (``epoch_xc_resync_only`` shows the failure,
       ``epoch_xc`` passes with the rule) and the top-level test
       ``xc_duplicate_ack``, whose far end is reset on its own with a link
       shorter than the block's reset pulse.
   * - R11
     - A fill and a cleanup read want one RAM cycle. Bank 0 registers
       ``o_slot_open`` high for cycle B before it sees the broadcast of an
       address fence homed on it (or of an ASID-wide fence) in B. The
       scheduler places a 4 KiB fill that the fence does not cover in B+1.
       The fill reads its set in B+1 and writes in B+2, and the set read or
       first sweep read also takes B+2. During a sweep every open slot is
       followed by a sweep read, so every cacheable fill collides. Either
       the write is lost or the set is never checked.
     - high
     - The bank moves its set read or next sweep read to the first slot
       from B+2 on that is not a fill's write slot. It sees the fill one
       cycle before the write, in time to close the following slot. The
       specification must state the rule and the cycle it adds to a fence.
     - The top-level tests ``sweep_fill_collision`` (fills of one context
       during the sweep of another whose every set holds a changed entry)
       and ``epoch_age_storm`` pass. No bank unit test of the collision
       exists yet, and the bank pipeline model has one-slot fills.
   * - R12
     - A fill checked in the cycle before a broadcast is written in the
       broadcast cycle. A V=0 fill reaches bank 0 in cycle N and is kept
       with the current epoch. In N+1 it is written while SFENCE.VMA
       without address and ASID clears every V=0 entry through the V copy,
       which does not yet hold the new way. The fence completes and a later
       lookup hits the old mapping. The same holds for a splintered fill
       under a V=1 address fence, and for an L1 fill installed in the
       broadcast cycle.
     - high
     - A fill that a bank writes, or an L1 installs, in the cycle of a
       broadcast that covers it is removed by that broadcast. The
       specification now states it beside the rule for a fill in the
       broadcast cycle.
     - The top-level test ``fill_write_broadcast``, which moves the fence
       one cycle at a time across the fill for all three cleanups. It
       passes, and no round returns the old mapping.
   * - R13
     - Two broadcasts can land in a bank answer's flight. A hit compared in
       cycle 5 of the latency table carries the old epoch while a broadcast
       lands, and a second broadcast lands in cycle 7 when the fill reaches
       the L1. The architecture says at most one. If the L1 does not count
       the broadcast of the arrival cycle among its two, an answer that
       neither broadcast covers is dropped and the lookup is sent again.
       Under fences that clean up in one cycle, broadcasts come every two
       cycles, so every new answer can be dropped in the same way.
     - medium
     - The architecture now says that an answer can be two broadcasts old,
       which the history covers, and the specification says how an L1
       judges a fill that arrives in a broadcast cycle.
     - The top-level test ``epoch_l1_storm_dense`` (L2 hits of core 0 while
       the other cores loop HFENCE.GVMA without operands, a broadcast
       every three cycles) and ``epoch_l1_storm`` and
       ``epoch_l1_storm_xc`` (address fences) check every L2 hit against
       17 cycles. Before the L1 kept older answers, the dense run left both
       ports' first L2 hits unanswered for 4,220 cycles. All three pass
       now.
   * - R14
     - Walk answers age out with no broadcast that covers them. Cores 1 to
       7 loop HFENCE.GVMA without operands, which covers no V=0 translation
       and cleans up in one cycle, so broadcasts come two or three cycles
       apart. Sixteen V=0 walks end together. The tracker counts age from
       each walk-done and places at most one answer per cycle, so most
       answers of the group see three broadcasts before they are placed,
       and are walked again, though no fence covers them. The rules bound
       neither the offer delay nor the number of repeats.
     - medium
     - The tracker compares every broadcast with the answers it holds under
       the bank's coverage rules, two cycles after the broadcast. A covering
       broadcast sets the answer's ``age`` to seven, so a done entry is
       walked again and an offered answer is dropped by the bank. Any other
       broadcast moves a done answer's epoch forward and is not counted in
       its age, so an answer that no broadcast covers is no longer walked
       again before its offer. An answer on offer keeps its epoch and still
       ages.
     - The unit test ``miss_tracker`` (seeds 1 and 2) drives fences aimed
       at the held answers (address and size, ASID and global, VMID,
       HFENCE.GVMA with and without operands, faults), before and during
       the offer, and checks every offered ``age`` and ``epoch``, that a done
       entry is walked again only after a covering broadcast, and every
       taken answer against the bank's fill rule. ``age_dense_broadcasts``
       passes its bound of 2,000 cycles with three reads per walk and a
       longest lookup of 779 cycles, the same as before the change. A count
       in a probe run showed no answer walked again in this test, before or
       after, so its extra reads do not come from the tracker. A later count
       found every walk-cache line fill dropped and 746 of 1,152 walk-cache
       lookups cancelled in broadcast cycles. Fills are now dropped only for
       a broadcast that covers them, and the test reads 1.08 PTEs per walk.
   * - R15
     - Under saturating misses with bank closures and walk answers, sixteen
       ports waited 73 to 80 cycles, because a data or prefetch miss passes an
       instruction miss only after two to four times its wait. Two more
       cases keep a miss out for good: a port whose younger miss is matched
       at a bank with fewer candidates in every cycle, and walk answers to
       one bank that alternate with their write slots. With every port on
       one bank, 64 requests share one lookup per cycle.
     - high
     - A request that has waited 16 cycles is urgent and is served ahead of
       the class weights, oldest first. A port whose oldest request is
       urgent nominates it alone, and a bank that an urgent request waits for
       takes a lookup between two walk answers. The one-bank case has no
       fix, because a bank closed in more than 1/65 of its cycles cannot
       serve 64 requests within the bound.
     - Scheduler unit test (``stress`` run: closure rounds and a one-bank
       round), the top-level tests ``measure_l2_throughput`` and
       ``reset_twice_late_resync``. The formal task ``sched-head`` proves
       that the oldest urgent request is served within 11 cycles at four
       ports and two banks. The formal task ``sched-bound`` proves the
       small block's 71 cycles at one miss per port, under the conditions
       of ``doc/verification.rst`` (Grant bound).
   * - R16
     - Fences two or three cycles apart that cover no walk-cache entry
       dropped every walk-cache line fill and cancelled lookups in
       broadcast cycles, so every walk read all its PTEs (three reads per
       walk against 1.08).
     - performance
     - A walk-cache line or G-stage TLB entry is dropped only for a
       broadcast that covers it, judged per line and per entry.
     - Walker pool unit test (dense cases under unrelated broadcasts, and
       sweeps of a covering broadcast across a line fill and a G-stage
       fill), ``top:age_dense_broadcasts``.
   * - R17
     - An L1 fill kept in the arrival cycle of a covering broadcast is
       installed as a drop in the next cycle. The drop held back only the
       new valid bit, so in a full array the rotating victim kept its old
       valid bit under the dropped translation's tag. Lookups of that page
       then hit the stale translation after the fence had completed, which
       breaks the first invariant. Found by ``top:corner_4``.
     - high
     - A dropped install leaves its entry invalid, also when it is the
       rotating victim of a full array (assertion ``a_drop_clears_victim``).
     - L1 unit test (``directed_full_drop``: a full array and a covering
       fence in the fill's own cycle, with a check of the victim's valid
       bit, and a content model that checks every hit), the top-level test
       ``l1_dropped_install``. Both fail with the fix reverted on a copy.
   * - R18
     - A sweep that reads only the sets held at its broadcast misses a
       covered 4 KiB fill that is written in the broadcast cycle, if the
       held list is taken from the valid bits as they stand during that
       cycle. The fill stays live after the fence completes.
     - high
     - The held list is taken from the valid bits at the end of the
       broadcast cycle, a fill written in that cycle included, and the
       bank writes no covered fill while its cleanup runs. Assertions check
       that every held set is read before the acknowledge and that no other
       set is read.
     - Bank unit test (``tb_l2_bank_sweep``: an empty bank, three held
       sets, fills in read, unread and unheld sets, one of them covered; a
       copy whose held list left out the written fill failed 30 checks),
       the top-level tests ``sweep_fill_collision``, ``corner_4`` and
       ``measure_sync``.
   * - R19
     - A reset in the middle of a sweep: the text did not say that the
       acknowledge is abandoned, so a late acknowledge could be counted
       against the first broadcast after the reset.
     - low
     - Text only. A reset abandons a cleanup and its acknowledge, and the
       engine is reset with the banks.
     - The top-level tests ``reset_traffic`` and ``reset_fences``.
   * - R20
     - An answer on offer that a broadcast covers has its ``age`` set to
       seven. If a later broadcast that misses it moved its ``epoch``
       forward and took back its count, the answer would reach the bank as
       current and be installed after the covering fence.
     - high
     - An answer at ``ANSWER_AGE_LIMIT`` no longer follows broadcasts, so
       its epoch and age stay until it is taken, and the bank's age check
       comes before its epoch check. The text now says both.
     - Tracker unit test (a covering broadcast on offer causes exactly one
       new walk), ``formal:miss_tracker-prove`` (an answer reaches the
       limit only after a covering broadcast), the top-level test
       ``epoch_age_storm``.
   * - R21
     - The walk-answer hold for an urgent lookup lasted until a lookup was
       granted at the bank, with no stated length, so walk answers could
       wait as long as urgent requests kept arriving.
     - medium
     - The hold ends after one usable slot whether or not a lookup took it,
       so an answer on offer is placed by the second usable slot of its
       home bank, within 4 cycles while the bank opens every other cycle.
       The held slot is lost only to an answer or an older request, so the
       urgent requests keep their bound.
     - Scheduler unit test (hold phase in every seed: urgent requests at
       one bank in 5,982 of 6,000 cycles, answers placed within 4 cycles,
       grant waits of 53 and 56), assertions ``a_answer_second_slot`` and
       ``a_hold_one_slot``, the top-level tests ``progress_storm`` to
       ``progress_storm_sweeps``.
   * - R22
     - A fill taken in the slot before a planned set read writes there and
       moves the read one slot on, so the bank gives two unusable cycles in
       a row. The scheduler's grant-bound proofs assume a bank never closes
       two cycles in a row.
     - medium
     - The bank now offers its slot a cycle ahead. A planned read moves at
       most once, because the slot after the fill is its write slot, which
       the read's plan had already closed, so set reads close at most two
       slots in a row. The grant bound is stated with each closing cause
       and its longest run, and the scheduler's proof takes runs of that
       length.
     - Assertions ``a_read_moved_once`` and ``a_read_closes_two`` in every
       bank test, ``formal:l2_bank-slots`` (closed at most 5 cycles in a
       row while the tracker takes a waiting miss within two cycles),
       ``formal:sched-bound``, ``formal:tlb-grant`` (bounded, a known
       failure).
   * - R23
     - Two cores miss on one page in one cycle. The scheduler may grant the
       second miss up to 63 cycles after the first, and if that lookup
       reaches the tracker after the walk's answer has left, it walks
       again. One walk for misses in one cycle cannot be promised.
     - medium
     - The one-walk rule is stated for misses that the tracker takes before
       the walk is done. A miss taken later joins the answer on offer or
       walks again.
     - The walk monitor in ``coalesce``, ``coalesce_storm`` and
       ``corner_1`` to ``corner_4``. The unit run
       ``miss_tracker:coalesce_race`` checks two further races, an answer
       taken before a joining miss is decided and misses on one page apart
       in the pending queue, and is not a listed known failure.
   * - R24
     - A faulting walk is covered by every fence of its V, ASID and VMID,
       while the walker pool restarts on an invalid PTE only for a fence of
       its page. A stream of address fences of other pages of the same
       address space, each landing just after the walk ends, drops every
       answer, so the lookup is never answered.
     - high
     - Every fault answer names the PTE where its walk stopped
       (``fault_level``, ``fault_g_stage``), and every coverage compare
       covers a fault by an address fence only inside the region of that
       PTE (R26). An address fence of a page outside the region no longer
       drops the answer. A stream of fences inside the region still can in
       the cases of R28 and R29, where no such fence covers the fault.
     - The top-level tests ``fault_region``, ``fault_progress``,
       ``fault_progress_vs`` and ``fault_progress_guest``, which run in
       ``make test`` and are not listed known failures.
   * - R25
     - A walk that ends in a global leaf is restarted by every SFENCE.VMA
       or HFENCE.VVMA with its ASID and no address, which does not cover a
       global translation, so a stream of such fences keeps it from ever
       finishing. Found by reading the walker pool.
     - high
     - A walk that holds its first-stage leaf is judged by its global bit.
       An ASID fence that arrives earlier marks the walk, and the step that
       settles it restarts the walk only if the result is not global. A
       global pointer makes every PTE below it global.
     - Walker pool unit test (global leaf and global pointer under a
       stream of ASID fences, V=0 and V=1, each finishing with no more reads
       than a cold walk; a non-global leaf restarting and answering once),
       the top-level tests ``fence_global`` and ``walk_fence_loop``.
   * - R26
     - The fault-region change: a fault answer names the PTE where its walk
       stopped, and the walker pool, tracker, banks and L1s judge it with
       one compare (``hs_fence_cover``) at the region of that PTE. We
       looked for a fault answer returned after the completion of a fence
       that covers its stopping PTE, with an address fence of the region in
       each cycle from the read of that PTE to the L1: read in flight, beat
       waiting for the step pipeline, the check, look and write-back
       cycles, the walk-done cycle, both cycles of the tracker's snoop, an
       answer taken by the scheduler in either of them, the bank's check,
       the L1's arrival cycle and its two-broadcast history, and a held
       answer still draining. We also worked an invalid level-1 PTE made a
       2 MiB leaf under a fence of another page of the region, invalid
       PTEs at levels 0 to 3 in Sv48 and at the Sv39 root, misaligned
       superpages, access faults on first-stage and G-stage reads,
       implicit guest-page faults, the G-stage range check, the final
       G-stage translation, a Bare first stage, global leaves under fences
       with and without an ASID, and a reset. None returned a stale fault.
       The pool's restart over reads is now complete for a paged first
       stage: the G-stage reads of a VS-stage PTE's address are marked too,
       and a marked walk restarts at any step that stops it, a fault
       included. Two progress faults remain (R28, R29).
     - none
     - None for stale answers. R28 and R29 give the fixes of the two
       progress faults.
     - Walker pool unit test (faults at every level of both stages, seeds 1
       and 2 pass), L1 and bank unit tests with fault fills inside and
       outside their region (``l1_tlb:1`` and ``l2_bank:1`` pass), tracker
       unit test (``miss_tracker:1`` passes with the tracker's change), and
       the top-level test ``fault_region`` (passes on the copy of R24).
   * - R27
     - The bank slot offer a cycle ahead, registered on both sides. We
       worked these cases and none failed: the scheduler's copy against the
       bank's after reset and in every cycle (the scheduler's register is
       the bank's offer less the write slot, and for answers less the hold,
       as before), a broadcast in the cycle after an offer with a fill
       placed into that slot, a fill in the slot before a planned set read,
       fills in every usable slot of a sweep, a full miss queue with the
       tracker taking every cycle and every fourth cycle, and a walk answer
       under the hold and the write slot. For the longest runs: a fill in
       slot F before a read planned in F+1 writes in F+1, and the read
       moves to F+2 and no further, because F+1 is the fill's write slot
       and the next sweep read comes at F+4. A take in T leaves room for one
       more lookup in T+1, so the bank offers T+3, and the round robin
       takes again by T+4, so the miss path closes at most 3 slots. After a fill the miss path cannot close F+2 or F+3, since the
       offer of F kept room for a lookup in F. The combined run of 4
       follows.
     - none
     - None.
     - Scheduler unit test (``sched:1`` passes), ``formal:sched-slots``
       (passes, 22 s), bank unit test (``l2_bank:1`` passes),
       ``formal:l2_bank-bound`` (passes, misses taken at once and no
       broadcast), the top-level tests ``sweep_fill_collision`` and
       ``progress_storm_bank`` (pass), and the assertions
       ``a_bank_open_view``, ``a_slot_offered``, ``a_answer_second_slot``,
       ``a_read_moved_once`` and ``a_read_closes_two`` in every test. No
       test or proof checks the miss-path run of 3 or the combined run of 4
       under broadcasts.
   * - R28
     - A guest-page fault on the final guest physical address under a
       global VS-stage leaf. The walker pool does not restart the walk for
       an HFENCE.VVMA that names an ASID, since the leaf is global, but the
       tracker, banks and L1s take every fault as not global and drop the
       answer. No such fence covers the fault, because it names an ASID and
       the G stage is fenced by HFENCE.GVMA only. Stimulus: V=1, Sv48 over
       Sv48x4, a 2 MiB VS leaf with G set whose guest physical page the G
       stage does not map, a load from core 7. Each time the final G-stage
       read returns, and 0 to 8 cycles later, cores 0 to 6 send HFENCE.VVMA
       with the lookup's ASID and VMID at other pages of the 2 MiB leaf.
       Expected: answered within 794 cycles after one walk. Seen: 8 of 9
       offsets not answered within 794 cycles (offset 8 answered in 115).
       The same stream naming another ASID is answered in every offset.
     - medium
     - A fault of the final G-stage translation keeps the first-stage
       leaf's global bit in its answer (``xlate.is_global``, beside
       ``s1_perm``), and ``hs_fence_cover`` takes such a fault as global.
       The fault depends only on that leaf and the G stage, so this is
       exact. Fixed so: every fault under a paged first stage carries the
       G bits of the first-stage PTEs read above its stopping PTE, and
       ``hs_fence_cover`` applies the global rule to faults as to
       translations.

       The fix was reviewed. We worked a fault under a global pointer
       against SFENCE.VMA and HFENCE.VVMA with the ASID, with and without
       an address. The privileged specification requires a fence without
       ASID once any PTE on the path has G set, so neither fence needs to
       cover it. We also worked a pointer read in flight that returns a
       stale G bit (a stale G set means the old path was global, which only
       a fence without ASID orders), the leaf's own G bit left out of a leaf
       fault, a final G-stage fault under a global leaf against HFENCE.GVMA
       and HFENCE.VVMA without ASID in and out of the leaf region, a G bit
       taken from the VS-stage walk cache, and a global fault in the L1
       history and the bank's checks. None returned a stale fault. The
       walker pool's restart does not apply the global rule to faults,
       which leaves the progress fault of R31.
     - ``top:fault_progress_global`` (the stream above and its control
       with another ASID, both answered in every offset), walker pool, L1
       and bank unit cases of global faults against ASID fences.
   * - R29
     - A G-stage fault that no first-stage PTE decides is still covered by
       first-stage address fences inside its region. With a Bare first
       stage (V=1, Sv48x4, a guest physical page whose G-stage level-1 PTE
       is invalid), cores 0 to 6 send HFENCE.VVMA without ASID, with the
       VMID, at other pages of that 2 MiB region, 0 to 8 cycles after each
       stopping read. The walker pool ignores them, and the tracker, banks
       and L1s drop the answer. Expected: answered within 414 cycles. Seen:
       8 of 9 offsets not answered. With an implicit fault (Sv48 over
       Sv48x4, the VS root points to a level-2 table whose guest physical
       page the G stage does not map) and HFENCE.VVMA with the ASID and
       VMID at other pages of the 1 GiB region, expected within 490
       cycles, 8 of 9 offsets were not answered. Here the pool also marks
       the fences during the G-stage reads. The unread VS-stage PTE does
       not decide such a fault, a change of the pointer above it needs a
       fence without address, and G-stage PTEs are fenced by HFENCE.GVMA
       only.
     - medium
     - First-stage address fences cover a G-stage fault only when it is a
       fault of the final translation under a paged first stage
       (``s1_perm_valid`` set and the tag's ``vs_bare`` clear), where the
       leaf region is needed. Other G-stage faults are covered by
       first-stage fences without address and by HFENCE.GVMA. The walker
       pool no longer marks address fences during a G-stage read before
       the leaf is known. An access fault on a first-stage read is also
       covered by its region though the PTE's content does not decide it.
       We did not run that case. Fixed so: a fault answer carries
       ``fault_s1_leaf``, set when a first-stage PTE decides the fault, and
       only such faults are covered by first-stage address fences.

       The fix was reviewed. We worked an implicit fault whose VS-stage
       pointer above is changed and fenced by HFENCE.VVMA with the ASID and
       no address: the walk's mark lasts until the fault settles it, and
       downstream the compare without address covers the answer. With that
       pointer global the fault is not covered, as the specification allows.
       We worked the restart with the marks during G-stage reads dropped. A
       VS-stage PTE read is issued only by the step that ends its G-stage
       reads, so an address fence that lands during them comes before the
       read, and a read in flight is in the first-stage phase, where it is
       marked. The VS-stage walk cache supplies valid pointers only. We also
       worked first-stage faults and final G-stage faults with
       ``fault_s1_leaf`` set, an access fault on a first-stage read
       (covered by its region, which is safe), the G-stage range check of a
       pointer, and G-stage faults under a Bare VS stage. None returned a
       stale fault or translation. No fault found.
     - ``top:fault_progress_implicit`` and ``top:fault_progress_bare``
       (both streams answered in every offset), walker pool, L1 and bank
       unit cases with ``fault_s1_leaf`` clear and set.
   * - R30
     - With a Bare VS stage the walker pool follows HFENCE.GVMA only, but
       the shared fence compare covered every V=1 translation and fault by
       HFENCE.VVMA of its VMID. A stream of HFENCE.VVMA with the VMID and
       no address, each landing just after the walk ends, dropped every
       answer downstream, so a Bare VS lookup was never answered (8 of 9
       offsets in a copy of the fault progress test). Found by a probe
       after the fix of R29.
     - medium
     - HFENCE.VVMA orders only VS-stage translation, so it covers nothing
       made with a Bare VS stage, in every unit. The bank's fast clear of
       every V=1 way still removes Bare VS ways, which is safe.

       The fix was reviewed. We worked a change of vsatp.MODE between Bare
       and Sv48 with no fence, which the specification allows: every L1 and
       bank entry, tracker tag and walk context carries ``vs_bare`` and a
       lookup must match it, so no entry made in the other mode hits. We
       worked HFENCE.VVMA against Bare VS entries, answers and G-stage
       faults in the L1 array, history and held answers, the bank's fill
       and answer checks, the tracker's snoop and the walker pool, and the
       bank's one-cycle clear of every V=1 way, which still takes Bare VS
       ways and leaves later fills to the compare. None returned a stale
       answer. No fault found. A change between Sv39 and Sv48 under one
       ASID was not worked.
     - ``top:fault_progress_bare_vvma`` (a translation and a G-stage fault
       under the stream, answered in every offset), L1, bank, tracker and
       walker pool unit cases.
   * - R31
     - A first-stage fault under a global pointer is restarted by ASID
       fences without address that cover nothing. A fence that lands before
       the global pointer is read marks the walk, and the step that settles
       the walk restarts it unless it holds a global leaf, which a fault
       never does. The tracker, banks and L1s take the fault as global and
       would keep it. Stimulus: Sv48 at V=0 and Sv48 over Sv48x4 at V=1, an
       invalid level-0 PTE under a level-1 pointer with G set, one walk
       under SFENCE.VMA (V=0) or HFENCE.VVMA with the VMID (V=1) naming
       the walk's ASID with no address, one every two to five cycles.
       Expected: answered under the stream with no more reads than the walk
       cold (3 at V=0, 5 at V=1). Seen: not answered after 300 fences, with
       57 and 47 reads. Shown with a copy of the walker pool unit test's
       ASID fence stream case whose leaf was made invalid.
     - medium
     - The step that settles a fault reports its global bit as it does a
       global leaf's, so ``o_step``'s ``s1_global_leaf`` is also set for a
       fault whose ``is_global`` is set. Not restarting is safe by the
       argument of R25: a pointer read in flight that returns G set means
       a global path, which only a fence without ASID orders.
     - ``walker_pool:1`` and ``walker_pool:2``: the ASID fence stream case
       has a fourth kind, an invalid leaf under a global pointer, at V=0
       and V=1 (answered under the stream with 3 and 5 reads, as cold).
       Without the fix the same case failed on a copy (not answered after
       300 fences).
