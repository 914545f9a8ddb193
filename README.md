# Hengshan-TLB

Hengshan-TLB is the shared address-translation subsystem of an eight-core
RISC-V server cluster. It has sixteen non-blocking L1 TLBs, a
Candidate-Conflict request scheduler, a four-bank 2,048-entry L2 TLB, a
coalescing miss tracker, sixteen two-stage page walkers with walk caches, a
broadcast shootdown engine with epochs, and an AXI4 read master. It is
written in SystemVerilog for 600 MHz on ASAP7. This is release 1.0.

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
  from every port onto one walk. An answer waiting for its bank follows
  broadcasts that do not cover it, so only a covering fence makes a miss
  walk again.
- Sixteen concurrent walk contexts for Sv39 and Sv48, and every mix of Bare,
  Sv39 or Sv48 VS stage over Bare, Sv39x4 or Sv48x4 G stage, with the
  hypervisor extension's fault reporting. A 64-line VS-stage walk cache and a
  128-entry G-stage TLB.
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
make formal      # SymbiYosys proofs of the scheduler, response network,
                 # tracker, shootdown engine, AXI read master and small block
make coverage    # Verilator line and branch coverage of every testbench
make model       # Murphi models of the invalidation protocol and the bank pipeline
make synth       # full-size synthesis and timing (outside CI)
make pnr         # layout of each unit and the small top, equivalence of the
                 # routed netlists and gate-level tests (outside CI)
```

CI runs `bash .ci/run`, which installs what it needs and calls `make ci`.
The tool flow and the tool behind each step are described in
[tools/README.rst](tools/README.rst).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L2 hit latency, acceptance to answer at the port | at most 10 cycles | 10 | `make test` (top:measure_l2_latency) |
| L2 hit latency, L1 driving the miss to the fill at the L1 | at most 8 cycles | 7 | `make test` (top:measure_l2_latency) |
| L2 hit throughput at the bank inputs, sixteen ports of uniform random L2 hits | at least 3.4 per cycle | 3.74 | `make test` (top:measure_l2_throughput) |
| longest wait from scheduler queue to bank, same load, at the unit interfaces | at most 64 cycles | 25 (mean 10.2) | `make test` (top:measure_l2_throughput) |
| longest acceptance-to-answer time, same load | none | 44 | `make test` (top:measure_l2_throughput) |
| reads per nested 4 KiB walk, walk workload | at most 2.5 | 2.10 | `make test` (top:measure_walk) |
| cycles per completed walk, walk workload | at most 20 | 16.3 | `make test` (top:measure_walk) |
| single-address sync, worst of 100 under the walk workload | at most 40 cycles | 19 (mean 19.0) | `make test` (top:measure_sync) |
| ASID-wide sync, worst of 100 under the walk workload | at most 400 cycles | 41 (mean 19.7) | `make test` (top:measure_sync) |
| HFENCE.GVMA by address (VMID-wide), worst of 100 | at most 400 cycles | 42 (mean 19.7) | `make test` (top:measure_sync) |
| setup slack at 600 MHz, slow corner, whole block, netlist timing | 0 ps or more | -204.7 ps and -17.7 ps in two runs on nearly equal RTL, both in the tracker's answer round robin | `make synth` |
| setup slack at 600 MHz, slow corner, whole block, layout estimate | 0 ps or more | +13 ps and +38 ps in the same two runs | `make synth` |
| layout of every unit at full size and of the small top: routed, router DRC, setup and hold at WC and BC, equivalence | no violation, 0 ps or more | all met in the last run (nine layouts, nine equivalence proofs), on the RTL before the scheduler's aging cap and the L1 and walk-cache changes; not run on the current RTL | `make pnr` |
| line and branch coverage of `rtl/` | at least 90 % | 100.0 % of lines, 100.0 % of branches, 185 of 185 covergroup bins | `make coverage` |
| mutants killed or proved equivalent | 30, at most two waived | 24 killed by a test, 2 by the elaboration check, 3 proved equivalent, 1 waived | `make mutants` |

The measurement tests fail when a figure misses its target.

## Known issues

Each line names the problem and its reason. Tests listed in
`dv/known_failures.txt` still run and are reported as expected failures.

- Timing: the whole-block synthesis misses setup in the netlist timing.
  Two runs on RTL that differs only in one L1 valid-bit select gave
  -17.7 ps and -204.7 ps, both in the tracker's answer round robin
  (`offerable_r` to `u_answer_rr.grant_above_r`), with total negative slacks
  of 17.7 ps and 9.7 ns. In the second run the scheduler's nomination
  (-88.7 ps) and a bank's set-read copy (-8.3 ps) miss as well, where the
  first run measured +25.8 ps and +121.8 ps. The layout estimate meets the
  clock in both, by 38 ps and 13 ps (`make synth`). The netlist timing
  takes wires by fan-out before buffering, and whole-block runs move by up
  to 190 ps in a unit's worst path between runs of nearly equal RTL, so
  neither figure is stable. The L1s split their probe into one copy per four
  entries, which synthesis keeps because each copy also follows its own
  entries' occupancy. A few earlier fixes still rely on `dont_touch`
  attributes. A kept prefix tree in the tracker's round robin was returned
  to the registered search, because the tracker's safety induction no
  longer closed in time with it. Units alone: the scheduler and tracker
  still miss on input-port paths at the block's port delays. Hold is not
  timed before layout.
- The last layout run (`make pnr`) predates the scheduler's aging cap, the
  L1's split probe and the walk caches' fill rule and victim choice. On the
  RTL before them it met setup and hold at both corners in every unit alone
  and in the small top, but for the tracker's round robin, which has since
  returned to the version that the run before laid out. The layouts were not
  run again on the current RTL.
- Layout takes the block unit by unit, each unit alone at full size, and
  the small top (two cores, two banks, two walkers) whole. The full-size
  block is not laid out as one, so paths between units are laid out only at
  the small size. A unit alone takes the block's port delays, or 15 % of the
  period on inputs driven by a register of another unit.
- The gate-level tests run on the small top's synthesized netlist, not on a
  routed one, and the top-level test among them is `random`, because
  `smoke` drives lookup port 5, which the small top lacks. Router DRC is the
  only layout rule check. No LVS is run.
- Hold margins at the fast corner are thin: 11.5 ps in the small top and the
  tracker (`make pnr`).
- The 64-cycle grant bound holds while every bank opens its slot at least
  every other cycle, walk answers are rare next to lookups and misses spread
  over the banks. A request that has waited 16 cycles is served ahead of the
  class weights, oldest first. With every port on one bank the bound holds
  only while that bank is open every cycle: 64 requests then reach the bank
  in their 63rd cycle, and a bank closed every other cycle gives 127. The
  walk-answer hold for urgent lookups can delay the tracker's answers for as
  long as urgent requests keep arriving at a bank, and no bound on that delay
  is proved. The stress test closes banks at random, outside the stated
  condition, and passes on the seeds run, which is no guarantee.
- `sched:sweep` and `top:corner_4` (known failures): after a reset the
  banks sweep their sets and open every other cycle, and when about 30
  misses reach one bank together its last request is at the bank after 64
  cycles under any order (78 cycles in `sched:sweep`, 69 in `top:corner_4`).
  The scheduler leaves no open slot empty there.
- `formal:sched-bound` (known failure): the 64-cycle grant bound at four
  ports and two banks is not decided. The k-induction finds no violation
  from reset to step 7, but its induction step fails, because no invariant
  yet limits how many older requests wait for one bank. The supporting
  lemma `formal:sched-head` (an urgent request older than every other queued
  one leaves its queue within 11 cycles) is proved, with the harness
  invariants assumed from the `sched-credits` proof, in 215 s beside one
  other solver run. On a fully loaded machine it may come near the 600 s
  limit.
- `formal:tlb-stale` (known failure): the whole-block bounded search at two
  cores, two banks and two walkers asks for 84 steps and reaches only about
  50 within the 600 s limit, so the stale-answer property is not decided.
  The single and correct answer property is proved instead from unit
  contracts and their composition (`formal:tlb_compose-prove`), all but the
  walker pool's contract (below), so the bounded `formal:tlb-answer` search
  is no longer needed. That every lookup
  is answered at all is still only checked bounded (`formal:tlb-bound`, to
  step 83) and in simulation, because the scheduler's grant bound and a
  walk-time bound are not proved.
- `formal:tlb-grant` (known failure): the block's grant check now asks for
  the specification's 64 cycles and reaches step 34 of the 68 it needs
  within 600 s. The block does not meet two of the conditions under which
  the scheduler's bound is proved: a bank can close its slot in two cycles
  in a row (two lookups in a row that miss close it for three at the small
  size, and a tracker that stops taking misses keeps it closed), and walk
  answers can be offered in the cycle after one is placed. The third
  condition (at most three placed answers naming the waiting port) holds at
  one MSHR per port, and at four only without dropped fills and while a
  port's requests are granted in queue order, which the scheduler does not
  promise.
- The whole-block formal model is reduced (one MSHR per L1, two L1 entries,
  small banks, tracker and walk caches, one page table with fixed frames,
  memory that answers within 9 cycles, registers that reset does not set
  starting at zero) and leaves out later resets, faults, superpages, the G
  stage, ASID and address fences and parallel reads, as listed in
  `doc/verification.rst`. The three invariants also run as concurrent
  assertions in every top-level test (`dv/top/tb_top_props.sv`), and so do
  the unit answer contracts that the simulator can check without a model
  (`dv/top/tb_contract_props.sv`). The unit contract proofs use one context,
  4 KiB pages and page faults only, and no superpages or G stage.
  The walker pool's walk contract (`formal:walker_pool-prove`, known
  failure) is not decided, so the composition's correct-value half rests
  on it.
  assertions in every top-level test (`dv/top/tb_top_props.sv`).
- The stale-answer invariant is proved unit by unit and composed
  (`formal/stale.sby`), not on the whole block. It rests on cuts that the
  whole-block proof would not need: one context, 4 KiB leaves without fault,
  SFENCE.VMA only, only a leaf PTE changes, reset only at the start, and the
  scheduler passing a taken answer unchanged, which is read from the RTL and
  not proved (`doc/verification.rst`).
- The tracker's answer bound (`formal:miss_tracker-bound`) is proved at
  two entries, two banks and two pending slots only, with no broadcasts and
  no dropped fill reports. An entry sent to walk again has no proved bound.
- A walk answer that waits on offer through three broadcasts is still
  dropped and walked again, because the offered answer keeps its epoch.
- Walk-cache and G-stage TLB fills are dropped only for a broadcast that
  covers them (`age_dense_broadcasts`: 1.08 reads per walk under broadcasts
  two or three cycles apart). The walk caches choose their victim a cycle
  ahead, so an allocation just after an entry frees can evict a valid entry
  while a free one waits. A walk overtaken by a first-stage address fence can
  still fill walk-cache entries that the fence does not cover. The Murphi
  model still drops these fills on any epoch change.
- A home-bank address fence acknowledges after four cycles and a cacheable
  fill placed just before a planned set read delays that read by one slot.
  The bank's fill-age assertion sees the epoch distance modulo 16 only.
- The cross-cluster protocol is safe only if a request's valid and its
  acknowledge cross between the clusters, there and back, in less than a
  reset pulse, and if every far end leaves a withdrawn request unanswered.
  A far end that answers withdrawn requests can retire a fence on another
  request's acknowledge after three near resets. The integrator must meet
  both rules.
- After a reset the engine serves the incoming port first and then the
  cores in order, so resets closer than `c + 2` broadcasts can starve core
  `c`'s held fence.
- An L1 holding a lookup for a free MSHR accepts no lookup until one frees,
  so hits stall behind it. A V=1 lookup with a G-stage-denied match holds
  ready low for a cycle while all four MSHRs are busy, a hit that is covered
  by a broadcast or needs a refetch keeps the answer register for a cycle,
  which can delay a fill answer by one cycle, and ready drops for a cycle per
  fill install and per fill answer. Held fills answer before a new fill's
  waiters, so the 10-cycle L2 hit holds only while no held answer waits.
- The L1 unit testbench's own scoreboard did not see the stale hits of the
  dropped-install fault of design review row R17. Only the valid-bit check
  of its directed case catches it, and on the current draws no top-level
  test reproduces it.
- The L1 judges an answer by its last two broadcasts and cannot see an
  answer sixteen or more broadcasts old, because the epoch wraps. It relies
  on the bank stamping answers two cycles before the L1 sees them.
- The G-stage TLB is not tagged by the G-stage mode, so one VMID used with
  both Sv39x4 and Sv48x4 tables without HFENCE.GVMA between could mix
  entries. The walk caches look up one level per pipeline pass.
- The miss tracker's test cannot see whether a miss joined an open entry or
  started a duplicate one. The AXI master's drop of a beat for an ID with
  nothing outstanding is never exercised, because its assertion would fail
  the test. The miss monitor of the top-level testbench matches misses to
  grants by port and MSHR in order.
- Coverage counts statement blocks and branch arms, not expressions. Empty
  covergroup bins do not fail the target.
- The older top-level tests still draw their stimulus procedurally. The
  constrained-random scenario tests run on three seeds, and in Verilator a
  weighted choice is drawn through weight variables, so the draws are not
  uniform.
- Rows 11 and 15 of the mutant table are caught by the elaboration check
  (they make latches), not by a test. Row 10 is caught by the tracker test's
  check that control outputs are known after reset.
- The Murphi models are cut to finish within five minutes: the bank model
  runs at a history of two broadcasts and an age limit of two, sweeps and
  V=0 fences never meet V=1 fences in one run, and faults and the L1's own
  history are not modelled. `doc/models.rst` lists what the models leave
  out. Runs close to 200 s can miss the limit on a loaded machine.
- The shootdown engine's grant loop does not use the shared select helpers,
  because its formal run reads that file alone.
