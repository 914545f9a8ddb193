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
| L2 hit latency, acceptance to answer at the port | at most 10 cycles (8 from miss to fill) | 10 | `make test` (top:measure_l2_latency) |
| L2 hit throughput, sixteen ports of uniform random L2 hits | at least 3.4 per cycle | 3.72 | `make test` (top:measure_l2_throughput) |
| longest wait from port queue to bank, uniform random requests, every bank open | at most 64 cycles | 37 | `make test` (sched:1) |
| longest L2 hit answer time under the throughput load, acceptance to answer at the ports | the 64-cycle bound is stated for the queue-to-bank wait, which this figure exceeds because it adds the L1 and bank stages and the L1 credit wait | 72 | `make test` (top:measure_l2_throughput) |
| reads per nested 4 KiB walk, walk workload | at most 2.5 | 2.10 | `make test` (top:measure_walk) |
| cycles per completed walk, walk workload | at most 20 | 16.2 | `make test` (top:measure_walk) |
| single-address sync | at most 40 cycles | 19 | `make test` (top:measure_sync) |
| ASID-wide sync | at most 400 cycles | 260 | `make test` (top:measure_sync) |
| HFENCE.GVMA by address (VMID-wide) | at most 400 cycles | 260 | `make test` (top:measure_sync) |
| setup slack at 600 MHz, slow corner, pre-layout, whole block | 0 ps or more | -170.7 ps (worst path in an L1; -1268 ps before the timing changes) | `make synth` |
| line and branch coverage of `rtl/` | at least 90 % | 99.8 % of lines, 99.6 % of branches | `make coverage` |
| mutants killed or proved equivalent | 30, at most two waived | 24 killed by a test, 2 by the elaboration check, 3 proved equivalent, 1 waived | `make mutants` |

## Known issues

Each line names the problem and its reason. Tests listed in
`dv/known_failures.txt` still run and are reported as expected failures.

- `sched:stress` (known failure): the 64-cycle grant bound is exceeded (69 to
  124 cycles) under saturating traffic with bank closures and walk answers,
  and it cannot hold when every port targets one bank (242 cycles seen). The
  specification's priority lets a data or prefetch request overtake an
  instruction request only after waiting two to four times as long, and one
  bank grants one request per cycle. The requirement states the bound for
  uniform random L2 hits, where it holds.
- `formal:sched-bound` and `formal:miss_tracker-bound` (known failures): the
  grant and answer bounds are undecided. Induction fails from unreachable
  states, and the invariants it needs are not written. The tracker's safety
  proof is bounded to 11 cycles, not full. The proofs run per unit, not on
  the whole block at two cores, two banks and two walkers.
- Timing: the whole-block synthesis misses setup by 170.7 ps in an L1 and by
  52.9 ps in a bank (`s1_ans_r` through the fill check to the pseudo-LRU),
  down from 1268 ps before the timing changes. Alone, the scheduler misses by
  373 ps on paths from its input ports taken at the block's port delays, the
  tracker by 36 ps, the L1 by 158 ps and the bank by 92 ps (netlist timing,
  `make synth-units`), and several register-to-register paths have under
  100 ps by the layout estimate. Hold is not timed before layout. Layout (`make pnr`) meets
  setup and hold at both corners in every unit alone and in the small top.
- Layout takes the block unit by unit, each unit alone at full size, and
  the small top (two cores, two banks, two walkers) whole. The full-size
  block is not laid out as one, so paths between units are laid out only at
  the small size. A unit alone takes the block's port delays, or 15 % of the
  period on inputs driven by a register of another unit.
- The gate-level tests run on the small top's synthesized netlist, not on a
  routed one, and the top-level test among them is `random`, because
  `smoke` drives lookup port 5, which the small top lacks. Router DRC is the
  only layout rule check. No LVS is run.
- The bank's `o_slot_open` and the scheduler's walk-answer ready are
  combinational across units (engine to bank to scheduler to tracker), which
  was the worst path of the whole-block synthesis.
- The top-level acceptance-to-answer time under the throughput load reached
  72 cycles. It includes the L1's wait for a credit and the pipeline stages.
  The queue-to-bank wait is only measured in the scheduler's own test.
- The shootdown engine's round robin restarts at core 0 after every reset,
  so resets more frequent than one round of broadcasts starve the incoming
  cross-cluster port.
- Two block resets within about 20 cycles, with a far end that answers a
  resync late, might let a fence retire on an older acknowledge. This was
  reasoned, not simulated, and the models run one reset per cluster.
- The cross-cluster protocol is safe only if the acknowledge path between
  clusters is shorter than a reset pulse. The integrator must meet this rule.
- An L1 holding a lookup for a free MSHR accepts no lookup until one frees,
  so hits stall behind it. V=1 lookups with a G stage are accepted only every
  other cycle while all four MSHRs are busy, and ready drops for a cycle per
  fill install and per fill answer.
- An L1 drops a bank answer whose epoch is older than its own, even when the
  invalidation did not cover it, and sends the miss again. Only the bank
  keeps the history that accepts such answers. A fill held back for more
  than four broadcasts is still dropped and walked again, and with a 4-bit
  epoch a fill 16 or more broadcasts old would be judged by its epoch modulo
  16 (never seen; the oldest fill in the tests was two broadcasts old).
- The Murphi bank pipeline model still drops every fill whose epoch is not
  current. It has not been updated to the bank's fill history or rerun.
- Every bank reads the set of every address fence, because a bank is not
  told its own index.
- The G-stage TLB is not tagged by the G-stage mode, so one VMID used with
  both Sv39x4 and Sv48x4 tables without HFENCE.GVMA between could mix
  entries. The walk caches look up one level per pipeline pass.
- The miss tracker's test cannot see whether a miss joined an open entry or
  started a duplicate one. The AXI master's drop of a beat for an ID with
  nothing outstanding is never exercised, because its assertion would fail
  the test.
- Coverage counts statement blocks and branch arms, not expressions, and
  two covergroup bins of the top-level testbench are empty. Empty bins do
  not fail the target.
- Mutant row 10 is killed only by the tracker test's round-robin order
  check after reset, which is stricter than the specification. Rows 11 and
  15 are caught by the elaboration check (they make latches), not by a test.
- The Murphi message model is split into four runs to finish within five
  minutes, and `epoch_remote` runs without a reset. `doc/models.rst` lists
  what the models leave out.
