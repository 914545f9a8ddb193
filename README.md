# Hengshan-TLB

Hengshan-TLB is the shared address-translation subsystem of an eight-core
RISC-V server cluster. It has sixteen non-blocking L1 TLBs, a
Candidate-Conflict request scheduler, a four-bank 2,048-entry L2 TLB, a
coalescing miss tracker, sixteen two-stage page walkers with walk caches, a
broadcast shootdown engine with epochs, and an AXI4 read master. It is
written in SystemVerilog for 600 MHz on ASAP7. It is not yet released,
because the known issues list three expected failures: the whole-block
check of the grant bound, one sweep case of the scheduler's unit test and
the coverage run of one join test.

```
 core lookups x16        fences x8       cross-cluster req/ack
      |                      |                  |
 [hs_l1_tlb x16] <---------- [hs_shootdown] ----+
      | miss (credits)   ^ broadcast / ack: L1s, banks, walker pool
      v                  |
 [hs_sched] --grant--> [hs_l2_bank x4] --answers--> [hs_resp_net] --> L1 fills
      ^ walk answers            | miss
      |                         v
      +----------------- [hs_miss_tracker] <--> [hs_walker_pool: hs_pwc, hs_gtlb]
                                                        |
                                                 [hs_axi_rd] --> AXI4 (64-bit, 16 IDs)
```

## Features

- Sixteen lookup ports, each with its own L1 TLB (48 entries for data, 32
  for instructions), fully associative over 4 KiB, 2 MiB, 1 GiB and 512 GiB
  pages, tagged by ASID and VMID. A hit is answered two cycles after
  acceptance, with four misses outstanding and hits under them.
- Request scheduler with port queues, shift-based aging and a three-stage
  Candidate-Conflict matcher over the four L2 banks. A request that has
  waited 16 cycles is served ahead of the class weights, oldest first. A
  walk answer is placed by the second usable slot of its home bank.
- Four L2 banks of 512 4 KiB entries (4-way, in RAM) and 32 superpage entries
  each, holding combined guest-virtual to host-physical translations. ASID-
  and VMID-wide fences sweep only the sets that hold entries, one every
  other cycle.
- Miss tracker with 32 entries and a 32-deep pending queue, coalescing misses
  from every port onto one walk. A miss that arrives after its page's answer
  was taken is answered from the stored result while no miss waits in the
  pending queue, and pending misses of a page join the entry that the first
  of them allocates. An answer waiting for its bank follows broadcasts that
  do not cover it, so only a covering fence makes a miss walk again.
- Sixteen concurrent walk contexts for Sv39 and Sv48, and every mix of Bare,
  Sv39 or Sv48 VS stage over Bare, Sv39x4 or Sv48x4 G stage, with the
  hypervisor extension's fault reporting. A 64-line VS-stage walk cache and a
  128-entry G-stage TLB. A fault answer carries the level of the PTE where
  its walk stopped, so a fence covers it only inside the region that PTE
  maps, and a stream of fences of other pages cannot hold it back.
- Shootdown engine for SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA from eight
  cores and a cross-cluster port, with epochs instead of waiting for memory.
- AXI4 read master with 64-bit data and one ID per walk context.

The block has no software-visible registers, so it ships no register header.
The ports are specified in [doc/interface.rst](doc/interface.rst), the design
in [doc/architecture.rst](doc/architecture.rst), the review of the plan in
[doc/design_review.rst](doc/design_review.rst), the protocol models in
[doc/models.rst](doc/models.rst), formal proofs and coverage in
[doc/verification.rst](doc/verification.rst), and synthesis in
[doc/implementation.rst](doc/implementation.rst).

## Build and test

```
make ci          # lint, test, elab, mutants and formal, as CI runs them
make lint        # Verilator -Wall and slang on the full and the formal size
make test        # unit and top-level tests on fixed seeds, with the measurements
make elab        # synthesis lint: latches, loops, undriven and multiply driven nets
make mutants     # the mutant table (deliberate test bugs) against its tests
make formal      # SymbiYosys proofs of each unit, the unit contracts of the
                 # three invariants and their composition, and small-block checks
make coverage    # Verilator line and branch coverage of every testbench
make model       # Murphi models of the invalidation protocol and the bank pipeline
make synth       # full-size synthesis and timing (outside CI)
make pnr         # layout of each unit and the small top, equivalence of the
                 # routed netlists and gate-level tests (outside CI)
```

CI runs `bash .ci/run`, which installs what it needs and calls `make ci`.
The tool flow and the tool behind each step are described in
[tools/README.rst](tools/README.rst).

## Integration

The rules for the integrator are stated in
[doc/interface.rst](doc/interface.rst), in the sections named here:

- Every port, the cross-cluster port included, is synchronous to `i_clk`.
  A far end on another clock needs a clock-crossing bridge, which the
  integrator supplies (Clock and reset).
- The AXI interconnect is reset with the block (Clock and reset).
- A request's valid and its acknowledge must cross between the clusters,
  there and back, in less than a reset pulse, and a far end must leave a
  withdrawn request unanswered (Cross-cluster port).
- Resets must be further apart than the time of `NUM_CORES + 1` fences for
  every core's held fence to complete (Fence bus).
- HFENCE.GVMA of a VMID must complete before that VMID's G-stage mode
  changes (Fence bus).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L2 hit latency, acceptance to answer at the port | at most 10 cycles | 10 | `make test` (top:measure_l2_latency) |
| L2 hit latency, L1 driving the miss to the fill at the L1 | at most 8 cycles | 7 | `make test` (top:measure_l2_latency) |
| L2 hit throughput at the bank inputs, sixteen ports of uniform random L2 hits | at least 3.4 per cycle | 3.71 | `make test` (top:measure_l2_throughput) |
| longest wait from scheduler queue to bank, same load, at the unit interfaces | at most 64 cycles | 27 (mean 10.3) | `make test` (top:measure_l2_throughput) |
| longest acceptance-to-answer time, same load | at most 73 cycles for a lookup accepted with a free MSHR | 47, over every lookup accepted in the window and answered later than an L1 hit | `make test` (top:measure_l2_throughput) |
| reads (AR transactions) per nested 4 KiB walk, walk workload | at most 2.5 | 2.14 | `make test` (top:measure_walk) |
| cycles per completed walk, walk workload | at most 20 | 16.7 | `make test` (top:measure_walk) |
| single-address sync, worst of 100 under the walk workload, every bank at least 90 % full | at most 40 cycles | 19 (mean 19.0) | `make test` (top:measure_sync) |
| ASID-wide sync, worst of 100 under the walk workload, every bank at least 90 % full | at most 400 cycles | 269 (mean 266.4) | `make test` (top:measure_sync) |
| HFENCE.GVMA by address (VMID-wide), worst of 100, every bank at least 90 % full | at most 400 cycles | 269 (mean 266.3) | `make test` (top:measure_sync) |
| setup slack at 600 MHz, slow corner, whole block, netlist timing | 0 ps or more | +150.4 ps | `make synth` |
| setup slack at 600 MHz, slow corner, whole block, layout estimate | 0 ps or more | +281 ps | `make synth` |
| layout of every unit at full size and of the small top: routed, router DRC, setup and hold at WC and BC, equivalence | no violation, 0 ps or more | all nine met; least setup slack 65.8 ps (AXI read master, WC), least hold slack 14.2 ps (small top, BC); every routed netlist proved equal | `make pnr` |
| gate-level tests of the small top's netlist (`random`, reset from unknown values) | pass | both pass | `make pnr` |
| line and branch coverage of `rtl/` | at least 90 % | 99.9 % of lines (2,695 of 2,699), 99.5 % of branches (1,002 of 1,007), 185 of 185 covergroup bins, from 96 of 98 runs (the two listed known failures left out) | `make coverage` |
| formal tasks that pass (full proofs, bounded checks with their depth, covers) | every task | 49 of 50; `tlb-grant` is a listed known failure (steps 0 to 39 of the 75 it needs within 600 s) | `make formal` |
| mutants killed or proved equivalent | 30, at most two waived | 24 killed by a test, 2 by the elaboration check, 3 proved equivalent, 1 waived (deliberate test bugs, each on a copy) | `make mutants` |

The measurement tests fail when a figure misses its target.

## Known issues

Each line names the problem and its reason. Tests listed in
`dv/known_failures.txt` still run and are reported as expected failures.
None of them returns a wrong or stale translation in simulation.

- Timing before layout: `make synth` meets setup at 600 MHz in both
  timings (table above) because synthesis aims at 85 % of the period
  (`tools/README.rst`, Notes). Aimed at the full period, the whole block's
  netlist timing ended within a few picoseconds of the clock and moved by
  up to 200 ps from one run to the next when other units' RTL changed, so
  a margin of that size is what the aim buys. The scheduler's resolution
  (rank lists to a port queue's valid bits) is the longest cone in every
  run. Hold is not timed before layout.
- Layout takes the block unit by unit, each unit alone at full size, and
  the small top (two cores, two banks, two walkers) whole, because the
  full-size block has over a million cells (`make synth`). The full-size
  block is not laid out as one, so paths between units are laid out only at
  the small size. A unit alone takes the block's port delays, 15 % of the
  period on inputs driven by a register of another unit, and the split of
  the period that the interface specification gives each combinational
  signal between units.
- Once the clock tree is built, layout times the ports from the clock of
  one register, the first that the timer lists, because the port budgets
  count from the clock at the registers on both sides. A port path to a
  register whose clock arrives earlier or later than that one's is timed
  with that difference more or less margin than an integrator whose tree
  is aligned to another register sees. In the small top the reference is
  a bank register (`g_bank[0].u_l2_bank.clear_r`).
- The gate-level tests run on the small top's synthesized netlist, not on
  a routed one, and the top-level test among them is `random`, because
  `smoke` drives lookup port 5, which the small top lacks. Router DRC is the
  only layout rule check. No LVS is run.
- The specification's 64-cycle grant bound, and the 73 cycles from
  acceptance to answer that it gives at the ports, are stated only for
  sixteen ports of uniform random L2 hits, and measured under that load
  (`top:measure_l2_throughput`, table above). Under other traffic the specification
  promises no cycle count, only the urgent rule (`doc/interface.rst`, Where
  requests meet), which the scheduler's assertions check in every
  simulation. The verification notes derive B = U + S + 1 + P·M·(2C + 3)
  (`doc/verification.rst`, Grant bound), where C is the longest run of
  closed slots at a bank, which has no bound while the tracker's intake is
  closed. It is derived for one miss per port only, so no full-size figure
  is derived or proved, and with every port on one bank the full-size
  block can exceed 64 cycles. At the whole-block harness's
  size (four ports of one MSHR) the chain `tracker_slot-prove` (a waiting
  miss taken by its fourth cycle), `l2_bank-slots_wait4` (C = 7) and
  `sched-bound_wait4` (87 cycles) is proved unit by unit; the composed
  whole-block check is `formal:tlb-grant` below.
- The top-level walk monitor judges a late miss at the tracker's decision,
  two cycles after intake, and reads whether a miss waits in the pending
  queue through one probe of the tracker (`doc/verification.rst`). It is
  looser than the interface rule in two cases (a miss decided while an
  answer is offered again to late waiters, and a second miss that arrives
  before the first one's decision), and by reasoning, not seen in a run, a
  walk that follows a dropped fill's walk can be flagged in a rare timing.
- `coverage:top:join_offer` (known failure): in the coverage build, whose
  simulator draws other random values, the test's stimulus decided 7
  misses while an answer was on offer, fewer than the 10 that the test asks
  of its own stimulus, so the run stops on that check. Its answer, walk and
  timing checks passed, and `top:join_offer` passes in `make test`, which
  reports it as an unexpected pass because one listing covers both runs. The
  stimulus that holds an answer on offer depends on the draws.
- `sched:sweep` (known failure): this run holds only the scheduler unit
  test's sweep case, which scripts the slot pattern of a full bank under a
  sweep, open every other cycle, while a fixed burst of 27 misses reaches
  that bank. Its last request waits 72 cycles, the least that any order
  reaches, so the 64-cycle grant bound check fails. The unit test's other
  phases on the same seed run as `sched:seed12`, which must pass. Since
  sweeps read only the sets that hold entries, this no longer happens after
  a reset (`top:corner_4` passes), but it can when an ASID-wide fence meets
  a full bank and a burst of misses to it.
- `formal:tlb-grant` (known failure): the block's grant check asks for the
  small block's 71 cycles (`doc/verification.rst`, Grant bound), and the
  search does not reach the depth that this needs within 600 s (table
  above). The scheduler's part of the bound is proved
  (`formal:sched-bound`, one miss per port, offers closed for at most 5
  cycles in a row) and so is the bank's run of 5 cycles (`formal:l2_bank-slots`), but only while the tracker takes a
  waiting miss within two cycles, which it does not: the tracker's slot
  contract is proved for four cycles (`formal:tracker_slot-prove`, at 2
  entries and 2 pending slots, the whole-block harness's sizes) and a
  search reaches a miss taken in its fourth cycle
  (`formal:tracker_slot-cover`). For the four-cycle wait the bank's run is
  7 and the scheduler's bound 87 cycles (`formal:l2_bank-slots_wait4`,
  `formal:sched-bound_wait4`).
- The tracker's four-cycle wait is not proved at the small block's tracker
  sizes (8 entries, 8 pending slots, 16 MSHRs), only searched from reset
  to a bounded depth, and the intake has no bound by construction: the
  wait rests on the pending queue draining into free entries.
- The stale-answer invariant is proved unit by unit and composed
  (`formal/stale.sby`: engine, L1, bank, tracker, walker pool and their
  composition), not on the whole block. It rests on cuts that a whole-block
  proof would not need: one context, 4 KiB leaves without fault, SFENCE.VMA
  only, only a leaf PTE changes, reset only at the start, and the scheduler
  passing a taken answer unchanged, which is read from the RTL and not
  proved (`doc/verification.rst`). The whole-block stale search (the
  `stale` task of `formal/tlb.sby`) is not part of `make formal`.
  `formal:stale-walker` closes at depth 3 and took 99 s on a loaded machine
  (287 s at depth 8).
- The single-answer property is proved from unit contracts and their
  composition (`formal:tlb_compose-prove`). The correct-value half rests on
  the walker pool's walk contract (`formal:walker_pool-prove`) and the L1
  contract at two MSHRs (`formal:l1_tlb-mshrs`), both proved by k-induction
  at their harness sizes (2 walkers with walk caches of 4 entries, 2
  MSHRs). The L1 contract also holds at the block's 4 MSHRs
  (`formal:l1_tlb-mshrs4`). That every
  lookup is answered at all is only checked bounded (`formal:tlb-bound`, to
  step 83) and in simulation, because the grant bound and a walk-time bound
  are not proved. The unit contract proofs use one context, 4 KiB pages and
  page faults only, and no superpages or G stage. The whole-block model is
  reduced as listed in `doc/verification.rst`. The three invariants also
  run as concurrent assertions in every top-level test
  (`dv/top/tb_top_props.sv`), and so do the unit contracts that the
  simulator can check without a model (`dv/top/tb_contract_props.sv`).
- The tracker's answer bound (`formal:miss_tracker-bound`) is proved at
  two entries, two banks and two pending slots only, with no broadcasts and
  no dropped fill reports. An entry sent to walk again has no proved bound.
- A walk that is not global is restarted by every covering fence, so a
  stream of covering ASID fences can keep it from finishing, as the
  privileged specification allows.
- Walk-cache and G-stage TLB fills are dropped only for a broadcast that
  covers them (`age_dense_broadcasts`: 1.08 reads per walk under broadcasts
  two or three cycles apart). The walk caches choose their victim a cycle
  ahead, so an allocation just after an entry frees can evict a valid entry
  while a free one waits. A walk overtaken by a first-stage address fence can
  still fill walk-cache entries that the fence does not cover. The Murphi
  model still drops these fills on any epoch change.
- A home-bank address fence acknowledges after four cycles, and a cacheable
  fill placed just before a planned set read delays that read by one slot.
  The bank's fill-age assertion sees the epoch distance modulo 16 only. A
  sweep of a full bank still takes about 259 cycles, as the wide sync
  figures above, measured with every bank at least 90 % full, show.
- The cross-cluster protocol is safe only under the round-trip and
  withdrawn-request rules of Integration above. A far end that answers
  withdrawn requests can retire a fence on another request's acknowledge
  after three near resets.
- After a reset the engine serves the incoming port first and then the
  cores in order, so a core's held fence completes only if resets are
  further apart than `c + 2` broadcasts, as `doc/interface.rst` states.
- An L1 holding a lookup for a free MSHR accepts no lookup until one frees,
  so hits stall behind it. A V=1 lookup with a G-stage-denied match holds
  ready low for a cycle while all four MSHRs are busy, a hit that is covered
  by a broadcast or needs a refetch keeps the answer register for a cycle,
  which can delay a fill answer by one cycle, and ready drops for a cycle per
  fill install and per fill answer. Held fills answer before a new fill's
  waiters, so the 10-cycle L2 hit holds only while no held answer waits.
- The L1 judges an answer by its last two broadcasts and cannot see an
  answer sixteen or more broadcasts old, because the epoch wraps. It relies
  on the bank stamping answers two cycles before the L1 sees them, which the
  fixed path from bank to L1 guarantees.
- The G-stage TLB is not tagged by the G-stage mode, so a VMID whose mode
  changes needs HFENCE.GVMA first, as the privileged specification requires
  and `doc/interface.rst` states. The walk caches look up one level per
  pipeline pass.
- The AXI master's drop of a beat for an ID with nothing outstanding is
  never exercised, because its assertion would fail the test. The miss
  monitor of the top-level testbench matches misses to grants by port and
  MSHR in order. The instruction-side L1 array (32 entries) was not run with
  the dropped-install fix reverted.
- Coverage counts statement blocks and branch arms, not expressions. Empty
  covergroup bins do not fail the target. On the current RTL four lines
  and five branch arms are never taken: the pending queue's push pick when
  a push meets an empty pick register with a free slot (`hs_tracker_pending`,
  lines 127 to 131), the copy register of `hs_l1_copy` that loads every
  cycle, and one arm of the victim choice in `hs_victim_choice`.
- Formal tasks near the 600 s limit were cut: `formal:shootdown-bound`
  closes by k-induction in 3 s, `formal:miss_tracker-prove` at depth 3 and
  `formal:stale-walker` at depth 3. In the last `.ci/run` in a clean clone
  (`make formal`) the slowest tasks were `formal:tlb-bound` (236 s),
  `formal:sched-head` (131 s), `formal:tracker_slot-cover` (122 s) and
  `formal:miss_tracker-bound` (103 s). `formal:tlb-grant` runs into the
  limit as a known failure.
- The older top-level tests still draw their stimulus procedurally. The
  constrained-random scenario tests run on three seeds, and in Verilator a
  weighted choice is drawn through weight variables, so the draws are not
  uniform.
- Rows 11 and 15 of the mutant table are caught by the elaboration check
  (they make latches), not by a test. Row 10 is caught by the tracker test's
  check that control outputs are known after reset.
- The L1 formal harnesses give every lookup a page that grants it, so no
  proof can see which group's request an entry's permission check reads.
  `formal:l1_tlb-spans` proves only that each group of four entries takes
  the stage-0 request. The choice of group is checked in simulation, by the
  L1 unit test's held-back lookups and by `top:perm_mix`.
- The L1 unit test runs seeds 1 and 2 in CI. Seeds 3 to 30 were run by hand
  and pass. Its random content can hold a non-implicit guest-page fault with
  `fault_s1_leaf` clear under a paged VS stage, which no walk answer
  carries.
- `make model` passes its 21 configurations, the longest in 90 s of the
  300-second limit at a load average of 4 to 10, after the models were cut
  further. They still leave much out: the bank model runs at a history of
  two broadcasts and an age limit of two, sweeps and V=0 fences never meet
  V=1 fences in one run, the only fault is one from an invalid level-1 PTE,
  and the L1's own history is not modelled. `doc/models.rst` lists what the
  models leave out.
