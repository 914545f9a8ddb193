Implementation
==============

Synthesis
---------

We synthesize the full-size block from ``rtl/hs_tlb.f`` as one design, with
``SYNTHESIS`` defined so that the RAM wrappers place the fakeram macros.
``make synth`` runs it and leaves the netlist, the reports and a summary in
``build/synth/hs_tlb/``. ``make synth-units`` synthesizes each unit alone from
the same file list and constraints. The tool, its version and its script are
described in ``tools/README.rst``.

- Cells are the ASAP7 RVT cells at the slow corner (SS, 0.63 V, 100 C). RVT
  is the only threshold that the platform's default flow uses, so LVT and
  SLVT cells are not given. The platform's don't-use list applies.
- The macros are ``fakeram7_128x64``, timed from its own Liberty file. The
  libraries also hold ``fakeregfile_32x46``, which the current RTL no longer
  places, because the tracker's pending queue is now in flops.
- The constraints are ``syn/constraints.sdc``, read through ``syn/synth.sdc``.
  The libraries and the don't-use list are set in ``syn/libraries.mk``.
- The reset input is the one timing exception. It reaches every register and
  gets its buffer tree only at placement, so synthesis leaves it untimed.
  Layout times it with the other ports.

The whole block takes a few minutes on four threads (Results), so it is not
split into units for the figures below.

Every slack is given in two timings. The netlist timing uses ideal clocks and
wire loads by fan-out, before any buffering or repair, so wide nets make it
pessimistic. The layout estimate adds estimated wires, a clock tree and port
buffers, and counts the buffers that layout will put on wide nets. A run
fails when either timing shows negative slack against the 1667 ps clock.

Synthesis aims at 85 % of the period (1417 ps). Synthesis spends on area
whatever time its estimate leaves, and with the estimate counting buffers
that the netlist timing does not, the netlist timing of the whole block
ended within a few picoseconds of the clock when synthesis aimed at the
full period: -77.1, -57.4 and -134.3 ps in three runs whose RTL differed
only in the tracker's answer bank field and the scheduler's use of it, with
the worst path in the tracker in one run and in the scheduler in the
others. The aim keeps the constraints, the port delays and the pass rule
as they are. The per-module paths of the estimate in the summary are
timed against the aimed period.

Results
~~~~~~~

``make synth`` was run on the current RTL with the aim of 85 %, from a
clean clone with an empty home folder, in 255 s on 8 threads, and before
that once on two threads beside a layout run, with the same figures.
Its figures are pre-layout estimates. The layout of the units and of the
small top is described below under Layout.

.. list-table::
   :header-rows: 1
   :widths: 40 25 20 15

   * - Figure
     - Measured
     - Target
     - Make target
   * - Clock period
     - 1667 ps
     - 1667 ps (600 MHz)
     - ``make synth``
   * - Cells, macros included
     - 1,253,100
     - none
     - ``make synth``
   * - Flip-flops
     - 248,921
     - none
     - ``make synth``
   * - Macros
     - 33 ``fakeram7_128x64``
     - none
     - ``make synth``
   * - Area, macros included
     - 185,502 um\ :sup:`2`
     - none
     - ``make synth``
   * - Worst setup slack, netlist timing
     - +150.4 ps
     - 0 ps or more
     - ``make synth``
   * - Total negative setup slack, netlist timing
     - 0 ps
     - 0
     - ``make synth``
   * - Worst setup slack, layout estimate
     - +281 ps
     - 0 ps or more
     - ``make synth``

Both timings meet the clock, so ``make synth`` passes. Before repair, 4,786
nets exceed the slew limit and 34 the capacitance limit, because synthesis
leaves the buffering of wide nets to layout. Of 253,301 endpoints, 194 are
untimed. They are write-data pins of the macros that the wrappers tie to
zero to pad a word to the macro width.

The worst path of the netlist timing is the scheduler's resolution, from
the rank lists and the tracker's answer to a port queue's valid bits
(Paths by unit). It is the longest cone in every run, with the walk answer
placed by its one-hot bank.

The RTL holds these changes for timing:

- Each bank drives its offer a cycle ahead (``o_slot_open_next``), and the
  scheduler registers it together with the write slot of its last fill and
  the answer hold, so the resolution and the walk answer ready start from
  the scheduler's own flops.
- The scheduler loads its fill word in every cycle, so the late answer
  placement drives only the valids.
- The walk answer carries its home bank one-hot, registered by the tracker
  with the tag, so the scheduler's ready, fill valids, write slot and bank
  enables take it by AND and OR with registers of their own and decode
  nothing.
- The banks decode the set of a clear, of a fill's flop write and of a
  pseudo-LRU touch into a one-hot register per set a cycle early.
- The walker pool picks its context from a one-hot grant register, chosen a
  cycle ahead by the walk arbiter's registered mode, and selects the state
  and the beat by AND and OR with the grant bits. A walk just dispatched or
  restarted by a fence waits one cycle more for its first step.
- The tracker's pending queue loads its empty flag from its next state.
- The L1's fan-out copies sit in a kept module (``hs_l1_copy``), so that
  synthesis cannot join them.
- The scheduler's walk answer ready, the banks' miss valid and the walker
  pool's walk request ready carry no reset term, because the reset input
  arrives with the port budget and each of them is combinational between
  units.

Paths by unit
~~~~~~~~~~~~~

The netlist timing of the whole block gives these worst paths. A path
counts for the unit of its endpoint. Names are those of the RTL, with the
instance index of the worst copy.

.. list-table::
   :header-rows: 1
   :widths: 14 10 38 38

   * - Unit
     - Slack (ps)
     - Startpoint
     - Endpoint
   * - ``hs_sched``
     - 150.4
     - ``u_miss_tracker.answer_waiters_r``
     - ``u_sched.g_queue[13].u_queue.valid_r``
   * - ``hs_l1_tlb``
     - 232.7
     - ``g_l1[14].u_l1_tlb.probe_port_r``
     - ``g_l1[14].u_l1_tlb.u_array.valid_r``
   * - ``hs_walker_pool``
     - 250.2
     - ``u_walker_pool.u_gtlb.valid_r``
     - ``u_walker_pool.u_gtlb.victim_line_r``
   * - ``hs_miss_tracker``
     - 287.1
     - ``u_miss_tracker.u_answer_rr.g_registered.grant_r``
     - ``u_miss_tracker.u_answer_rr.g_registered.grant_above_r``
   * - ``hs_l2_bank``
     - 303.2
     - ``g_bank[1].u_l2_bank.g_way[0].u_ram.g_macro.read_r``
     - ``g_bank[1].u_l2_bank.g_way[2].u_ram.g_macro.read_r``
   * - output ports
     - 509.5
     - ``g_l1[8].u_l1_tlb.u_miss.u_free_copy.value_r``
     - ``o_lookup_ready[8]``
   * - ``hs_shootdown``
     - 511.7
     - ``i_xc_enable``
     - ``u_shootdown.tx_req_r``
   * - ``hs_axi_rd``
     - 513.2
     - ``i_axi_rid[2]``
     - ``u_axi_rd.busy_r``
   * - ``hs_resp_net``
     - 621.7
     - ``g_bank[0].u_l2_bank.rsp_valid_r``
     - ``u_resp_net.fill_r``

The worst path inside each unit is the one above, except in the scheduler
(+169.5 ps, from its rank lists to a port queue's valid bits), the
shootdown engine (+581.7 ps) and the AXI read master (+891.2 ps). Seven signals
between units are combinational: the banks' ``o_slot_open_next``,
``o_miss_valid`` and ``o_miss``, the scheduler's walk-answer ready, the
tracker's ``o_miss_ready``, the walker pool's ``o_walk_req_ready`` and the
AXI master's ``o_rd_ready``. Every other one leaves a register, at most
through an AND with the reset. The interface specification (Combinational
signals between units) gives each of the seven one split of the period,
which both unit runs apply.

L1 alone
~~~~~~~~

Every entry compares its tag and checks its permissions in stage 1 of a
lookup, so the L1 keeps the lookup's fan-out to the entries short:

- Every four entries read their own copy of the probe through a select
  register of their own, so no select or probe bit drives more than a few
  entries. A select also stays on the port while its four entries hold no
  valid entry, so the copies differ and synthesis cannot join them.
- The same select gives the four entries the request that their
  permission checks read, so no access field of a lookup or its decode
  drives more than a few entries.
- The match of stage 1 is not masked with the accept decision, because
  stage 2 reads it only with its valid bit.
- Stage 2 takes the answer register for every hit and local answer, decided
  from registers, before the hit check ends.
- A waiter's owner state and held result are selected from registers before
  the fill's permission check. The MSHR result and key write enables read
  state flags of their own, and a new key is written into every free MSHR,
  so no priority select sits before the key enables.

The data L1 alone (48 entries) gave these figures in ``make synth-units``,
in a run made while synthesis aimed at the full period; ``make
synth-units`` was not run again since, and the walker pool's figures below
come from the same run.
The L1 inputs driven by registers in the block take 250 ps, and the lookups
the full port delay.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Make target
   * - Worst setup slack, netlist timing
     - +82.8 ps (``i_inv`` to ``u_array.covered_r``)
     - ``make synth-units``
   * - Worst setup slack, layout estimate
     - +17.7 ps (``i_inv`` to ``u_array.covered_r``)
     - ``make synth-units``
   * - Cells
     - 44,648
     - ``make synth-units``
   * - Flip-flops
     - 8,978
     - ``make synth-units``

The layout estimate is not a stable figure for the L1 alone, because
synthesis spends spare time on area until its own estimate is nearly met.
The instruction L1 (32 entries) is not a run of ``make synth-units``.

The walker pool synthesized alone (``make synth-units``) misses setup by
36.3 ps in the netlist timing, from the AXI master's ready (``i_rd_ready``)
to a walker's ``status_r``, and meets it with 1.1 ps by the layout estimate
(``status_r`` to ``o_walk_req_ready``). In the same run the G-stage TLB's
worst path ends in ``leaf_match_r`` at +150.0 ps and the VS-stage walk
cache's in ``key_r`` at +323.5 ps. Laid out alone, it meets setup and hold
(Layout results).

Storage
~~~~~~~

Flip-flops by unit, counted in the netlist of ``make synth``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Flip-flops
     - Largest arrays
   * - 16 ``hs_l1_tlb``
     - 127,407
     - entries (6,096 bits in a data L1, 4,064 in an instruction L1),
       searched every cycle
   * - ``hs_walker_pool``
     - 46,830
     - VS-stage walk cache data (23,040 bits), tags (5,312 bits),
       G-stage TLB tags (6,656 bits), walk contexts (5,360 bits)
   * - 4 ``hs_l2_bank``
     - 35,903
     - superpage array (4,064 per bank), valid, V-copy and splintered bits
   * - ``hs_miss_tracker``
     - 20,848
     - pending queue (5,344 bits), keys (5,152 bits)
   * - ``hs_sched``
     - 15,312
     - port queues, 16 of 660 bits
   * - ``hs_resp_net``
     - 2,048
     - one answer register per L1
   * - ``hs_shootdown``
     - 424
     -
   * - ``hs_axi_rd``
     - 149
     -
   * - Total
     - 248,921
     -

Every array over 4,096 bits that is read one entry per cycle sits behind a
RAM wrapper: the 4 KiB ways of each bank and the G-stage TLB data in
``fakeram7_128x64`` macros. The large arrays that stay in flops do so for
these reasons:

* The L1 entries, the bank's superpage array, the G-stage TLB tags, the walk
  cache tags, the tracker's keys and its pending queue are compared in every
  entry every cycle, and most of them against a broadcast as well, which no
  RAM port allows.
* The bank's valid, V-copy and splintered bits are cleared all at once by a
  wide fence, and a RAM without a write mask would need a read-modify-write
  for a single bit.
* The VS-stage walk cache data is eight RAMs of 64 words of 45 bits behind
  ``hs_ram_2p``, one per PTE of a line, because the eight PTEs of a line are
  written one beat at a time and the macros have no write mask. Each is
  2,880 bits, under the wrapper's limit, so the wrapper maps it to flops.
* The tracker's result store (32 words of 121 bits, 3,872 bits) is under
  that limit too.
* The scheduler's queues are read by up to four banks in one cycle, and every
  walk context reads its own state at each broadcast.

Layout
------

The full-size block has over a million cells (Results), so it is laid out
unit by unit. ``make pnr`` runs nine layouts from one config (``pnr/config.mk``) and
one constraints file (``syn/constraints.sdc``, the one that synthesis reads
through ``syn/synth.sdc``). Each unit is laid out alone at full size, the
bank, the tracker and the walker pool with their RAM macros, and the small
top of ``rtl/hs_tlb_small.f`` (two cores, two banks, two walkers) is laid out
whole. No unit had to be reduced. ``make pnr`` fails when the top
instantiates a unit that has no run of its own, and when a timing exception
in ``syn/`` has no comment above it that gives its reason. The known-failures
list does not excuse a gate-level test. ``make pnr-<run>`` runs one of them, for
example ``make pnr-hs_sched``. The tools behind each step are listed in
``tools/README.rst``.

A run has four steps, and each leaves its record in ``build/pnr/<run>/``:

#. Synthesis of the run's top, as in ``make synth``, but with every register
   storing the value of the source, a gate on each synchronous reset where
   the cells would otherwise keep an unknown value, and the inner stages that
   guide the equivalence check.
#. The stock OpenROAD flow scripts on the ASAP7 platform, from floorplan to
   GDS, with the synthesized netlist in place of the flow's own synthesis.
#. ``pnr/report.tcl``, run in the flow's environment, which reads the flow's
   reports and times the routed design with its extracted parasitics at each
   corner. It prints one table line per run and fails when a report or a
   section of one is missing, when a line does not parse, when a net of two
   or more pins has no wire, when the router reports a DRC violation, when
   a port other than the clock lacks a minimum or a maximum delay in the
   final constraints, when a corner times no path, and when setup or hold
   slack is negative at either corner. Each failing path is listed with its
   corner, slack, startpoint and endpoint. A check of the routed metal for
   opens and dead ends follows, and any fault fails the run.
#. The equivalence check of the routed netlist (``6_final.v``) against the
   RTL as read, with the macros compared at their pins. Only a proof passes.

Layout settings
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Setting
     - Value
   * - Clock
     - ``core_clock`` on ``i_clk``, 1667 ps (600 MHz)
   * - Corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), setup and hold at both
   * - Cells
     - ASAP7 RVT, the platform's don't-use list
   * - Macros
     - ``fakeram7_128x64`` and ``fakeregfile_32x46``, 2 um halo, one Liberty
       corner read for both
   * - Floorplan
     - 50 % core utilization, square core, 2 um margin
   * - Placement density
     - the flow's lower bound plus 0.10
   * - Hold repair
     - 10 ps margin
   * - Port delays
     - inputs 500 ps maximum (0.30 of the period) and 40 ps minimum, outputs
       500 ps maximum and -20 ps minimum, on every port but the clock, the
       budget of the interface specification (Port timing); the two rows
       below change the maximum in runs of a unit alone
   * - Unit inputs driven by registers in the block
     - 250 ps maximum (0.15 of the period) on those of the L1, the
       scheduler and the tracker, as in synthesis
   * - Combinational signals between units
     - in the producer's run, the consumer's share as maximum output delay;
       in the consumer's run, the producer's share as maximum input delay
       (interface specification, Combinational signals between units), as
       in synthesis

Layout times the reset input like any other input. Only synthesis leaves it
untimed, because the reset gets its buffer tree at placement.

Port delays count from the clock edge at the registers on both sides of a
port (interface specification, Port timing). Once the clock tree is built,
layout therefore times every port from the clock's arrival at one register
of the run, the first that the timer lists, instead of from the clock input.
Timed from the clock input, every input path would need hold buffers as long
as the tree's insertion delay. The reference register's clock
is one point of the tree, so a port path to a register with an earlier clock
gets less time and one with a later clock more, by up to the run's clock
skew. Synthesis has an ideal clock, where both references are the same.

Gate-level tests
~~~~~~~~~~~~~~~~

The synthesized netlist of the small top (``build/pnr/hs_tlb_small/synth/hs_tlb.v``)
runs in the simulator from unknown register values, with the ASAP7 cell
models and their timing turned off, and with simulation models of the two
macros from ``dv/gate``. A macro model spoils its whole array on an unknown
enable or address and drives unknown read data in every cycle without a read.

- The top-level testbench runs its ``random`` test (seed 2). The testbench
  takes its port counts from ``hs_pkg``, so the make rule compiles it with a
  copy of the package whose core, bank and walker counts are those of
  ``rtl/hs_tlb_small.f``. The ``smoke`` test cannot run at this size, because
  it drives lookup port 5.
- ``dv/gate/tb_reset_x.sv`` holds reset for five cycles with every valid low
  and every data input unknown. It checks that every control output
  (``o_lookup_ready``, ``o_answer_valid``, ``o_fence_done``,
  ``o_xc_req_valid``, ``o_xc_ack_valid``, ``o_axi_arvalid`` and
  ``o_axi_rready``) is low from the first sampled reset edge on, that all of
  them are known in each of the 50 cycles after reset, and that lookup ready
  is then high on every port.

Layout results
~~~~~~~~~~~~~~

``make pnr`` was run once on the current RTL, on an 8-core machine shared
with synthesis runs, with three threads a step, in 51 minutes: 31 checks
passed, none failed. All nine layouts pass: every net is routed, the
router reports no DRC violation, and setup and hold are met at both
corners, so no timing exception was added. Every routed netlist is proved
equal to its RTL. Both gate-level tests pass (``random`` on the small top's
synthesized netlist, and the reset from unknown values).

Cells are the standard cells of the routed design (taps, clock tree and
repair buffers included, fill cells left out). Area and utilization are
those of the standard cells and macros in the core. Slacks are the worst of
each corner, timed on the extracted parasitics of the routed design. Times
are the wall-clock seconds of the flow from floorplan to GDS, and of the
equivalence check.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Area (um\ :sup:`2`)
     - Util. (%)
     - Macros
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Layout (s)
     - Equivalence (s)
   * - ``hs_tlb_small``
     - 511,588
     - 74,909
     - 52.6
     - 17
     - 198.9
     - 43.0
     - 398.4
     - 14.2
     - 1523
     - 368
   * - ``hs_walker_pool``
     - 215,439
     - 29,901
     - 52.9
     - 1
     - 189.1
     - 66.6
     - 444.8
     - 21.9
     - 625
     - 199
   * - ``hs_sched``
     - 145,565
     - 17,662
     - 55.7
     - 0
     - 67.1
     - 25.2
     - 159.4
     - 25.0
     - 654
     - 102
   * - ``hs_miss_tracker``
     - 120,763
     - 15,923
     - 53.1
     - 0
     - 180.0
     - 48.7
     - 379.8
     - 27.7
     - 476
     - 75
   * - ``hs_l2_bank``
     - 50,658
     - 9,560
     - 52.4
     - 8
     - 252.4
     - 38.4
     - 378.3
     - 21.3
     - 172
     - 22
   * - ``hs_l1_tlb``
     - 48,853
     - 6,531
     - 52.9
     - 0
     - 408.6
     - 29.1
     - 544.7
     - 27.3
     - 163
     - 26
   * - ``hs_resp_net``
     - 12,214
     - 1,494
     - 61.6
     - 0
     - 530.8
     - 53.4
     - 593.8
     - 24.1
     - 89
     - 3
   * - ``hs_shootdown``
     - 3,744
     - 424
     - 66.5
     - 0
     - 488.5
     - 58.9
     - 580.8
     - 36.3
     - 78
     - 2
   * - ``hs_axi_rd``
     - 949
     - 103
     - 66.5
     - 0
     - 65.8
     - 59.8
     - 217.7
     - 32.1
     - 60
     - 1

The routed netlists are proved equal to their RTL with the registers free
and the unknown values of the reference free, so the netlist has to agree
whatever they hold.

The AXI read master and the scheduler alone have the least setup margins
at the slow corner (65.8 and 67.1 ps). Hold sets the narrowest margins at
the fast corner, 14.2 ps in the small top and 21.3 ps in the bank, near the
10 ps that hold repair keeps. The ports are timed from the clock of the
first register that the timer lists (Layout settings). In the small top
that is a bank register (``g_bank[0].u_l2_bank.clear_r``), whose clock
arrives in the middle to late part of the tree. The full-size block is not
laid out as one. The layout's own synthesis aims at the full period, not at
the 85 % of ``make synth``. The largest step, the small top's layout, took
6.9 GB at its peak.

Not run in layout
~~~~~~~~~~~~~~~~~

- The full-size block as one layout, and the units inside the small top at
  full size together. Paths between units are timed only in the small top,
  where the scheduler has four ports and two banks.
- A DRC deck beyond the router's own checks, LVS, IR-drop limits and antenna
  figures. The flow's IR-drop analysis ran but sets no pass mark.
- The gate-level tests on the routed netlists. They run on the synthesized
  netlist, and the equivalence check ties the routed one to the RTL.
