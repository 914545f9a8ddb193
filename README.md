# Hengshan-TLB

Hengshan-TLB is the shared address-translation subsystem of an eight-core
RISC-V server cluster. It has sixteen non-blocking L1 TLBs, a
Candidate-Conflict request scheduler, a four-bank 2,048-entry L2 TLB, a
coalescing miss tracker, sixteen two-stage page walkers with walk caches, a
broadcast shootdown engine with epochs, and an AXI4 read master. It is
written in SystemVerilog for 600 MHz on ASAP7.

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
  Candidate-Conflict matcher over the four L2 banks.
- Four L2 banks of 512 4 KiB entries (4-way, in RAM) and 32 superpage entries
  each, holding combined guest-virtual to host-physical translations.
- Miss tracker with 32 entries and a 32-deep pending queue, coalescing misses
  from every port onto one walk.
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
                 # tracker, shootdown engine and AXI read master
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
| L2 hit throughput at the bank inputs, sixteen ports of uniform random L2 hits | at least 3.4 per cycle | 3.73 | `make test` (top:measure_l2_throughput) |
| longest wait from scheduler queue to bank, same load, at the unit interfaces | at most 64 cycles | 34 (mean 10.2) | `make test` (top:measure_l2_throughput) |
| longest acceptance-to-answer time, same load | none | 53 | `make test` (top:measure_l2_throughput) |
| reads per nested 4 KiB walk, walk workload | at most 2.5 | 2.09 | `make test` (top:measure_walk) |
| cycles per completed walk, walk workload | at most 20 | 16.2 | `make test` (top:measure_walk) |
| single-address sync, worst of 100 under the walk workload | at most 40 cycles | 19 (mean 19.0) | `make test` (top:measure_sync) |
| ASID-wide sync, worst of 100 | at most 400 cycles | 268 (mean 262.8) | `make test` (top:measure_sync) |
| HFENCE.GVMA by address (VMID-wide), worst of 100 | at most 400 cycles | 268 (mean 262.5) | `make test` (top:measure_sync) |
| setup slack at 600 MHz, slow corner, whole block, netlist timing | 0 ps or more | -252.9 ps (an L1's probe select into the entry array); -70.6 ps in the run before | `make synth` |
| setup slack at 600 MHz, slow corner, whole block, layout estimate | 0 ps or more | +43 ps | `make synth` |
| layout of every unit at full size and of the small top: routed, router DRC, setup and hold at WC and BC, equivalence | no violation, 0 ps or more | all met in the last run (nine layouts, nine equivalence proofs), on the landed RTL but for the tracker's round robin; both gate-level tests pass on the landed RTL | `make pnr` |
| line and branch coverage of `rtl/` | at least 90 % | 100.0 % of lines, 99.9 % of branches, 149 of 149 covergroup bins | `make coverage` |
| mutants killed or proved equivalent | 30, at most two waived | 24 killed by a test, 2 by the elaboration check, 3 proved equivalent, 1 waived | `make mutants` |

The measurement tests fail when a figure misses its target.

## Known issues

Each line names the problem and its reason. Tests listed in
`dv/known_failures.txt` still run and are reported as expected failures.

- Timing: the whole-block synthesis misses setup in the netlist timing by
  252.9 ps (an L1's `probe_port_r` to `u_array.valid_r`, the probe select
  into the entry array), 69.2 ps in the tracker's answer round robin and
  9.5 ps in the VS-stage walk cache's victim decode, with a total negative
  slack of 14.0 ns, while the layout estimate meets the clock by 43 ps
  (`make synth`). The run before, on RTL that differed only in the tracker's
  round robin, measured -70.6 ps and -2.8 ns with the same L1 at -66.0 ps.
  The netlist timing takes wires by fan-out before buffering, and
  whole-block runs move by up to 150 ps in a unit's worst path, so neither
  figure is stable. Several fixes duplicate registers and rely on the
  synthesis keeping them (`keep` and `dont_touch` attributes). A kept
  prefix tree in the tracker's round robin was returned to the registered
  search, because the tracker's safety induction no longer closed in time
  with it. Units alone: the scheduler and tracker still miss on input-port
  paths at the block's port delays.
  Hold is not timed before layout. Layout (`make pnr`) met setup and hold
  at both corners in every unit alone and in the small top, on the RTL as
  it stands but for the tracker's round robin, which has since returned to
  the version that the run before laid out. Both gate-level tests pass on
  the landed RTL's small-top netlist.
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
- `sched:stress` (known failure): the 64-cycle grant bound is exceeded (73 to
  80 cycles in the closure rounds) under saturating traffic with bank
  closures, write-slot masks and walk answers, and it cannot hold when every
  port targets one bank (289 cycles). The specification's priority lets a
  data or prefetch request overtake an instruction request only after
  waiting two to four times as long, and one bank grants one request per
  cycle. The requirement states the bound for uniform random L2 hits, where
  it holds (34 cycles). At the top level the bound is checked in one test on
  one seed.
- `formal:sched-bound` (known failure): the grant bound of
  `PORT_QUEUE_DEPTH * NUM_PORTS` (16 cycles at four ports and two banks) is
  false with every bank open. A prefetch miss sent in the first cycle after
  reset still waits at step 19 while newer demand misses take its bank. The
  bound needs a rule for prefetches or a larger figure at that size.
- `formal:tlb-prove` (known failure): the whole-block bounded search at two
  cores, two banks and two walkers checks only steps 0 to 7 in its 600 s,
  before any walk answer, so no whole-block property is decided. The three
  invariants rest on the concurrent assertions of `dv/top/tb_top_props.sv`,
  which every top-level test runs, and on the unit proofs. The whole-block
  model leaves out later resets, faults, superpages, the G stage, stores,
  AMOs, address and ASID fences and parallel reads, and its answer bound of
  48 cycles has never been exercised.
- `formal:miss_tracker-bound` passes only as a bounded check from reset
  (depth 44 against the bound of 40), not by induction.
- A walk answer that waits on offer through three broadcasts is still
  dropped and walked again, because the offered answer keeps its epoch.
  Under broadcasts two or three cycles apart every walk reads all its PTEs
  from memory (`age_dense_broadcasts`: three reads per walk against 1.1
  without the fences). The likely cause, walk-cache fills dropped in
  broadcast cycles, was not checked.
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
  so hits stall behind it. V=1 lookups with a G stage are accepted only every
  other cycle while all four MSHRs are busy, and ready drops for a cycle per
  fill install and per fill answer. Held fills answer before a new fill's
  waiters, so the 10-cycle L2 hit holds only while no held answer waits.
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
