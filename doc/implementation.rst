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
- The macros are ``fakeram7_128x64`` and ``fakeregfile_32x46``, timed from
  their own Liberty files.
- The constraints are ``syn/constraints.sdc``, read through ``syn/synth.sdc``.
  The libraries and the don't-use list are set in ``syn/libraries.mk``.
- The reset input is the one timing exception. It reaches every register and
  gets its buffer tree only at placement, so synthesis leaves it untimed.
  Layout times it with the other ports.

The whole block takes about five minutes on eight threads, in under 5 GB, so
it is not split into units for the figures below.

Every slack is given in two timings. The netlist timing uses ideal clocks and
wire loads by fan-out, before any buffering or repair, so wide nets make it
pessimistic. The layout estimate adds estimated wires, a clock tree and port
buffers, and counts the buffers that layout will put on wide nets. A run
fails when either timing shows negative slack.

Results
~~~~~~~

``make synth`` measured these figures on the RTL as it stands. They are
pre-layout estimates. The layout of the units and of the small top is
described below under Layout.

.. list-table::
   :header-rows: 1
   :widths: 40 25 20 15

   * - Figure
     - Value
     - Target
     - Make target
   * - Clock period
     - 1667 ps
     - 1667 ps (600 MHz)
     - ``make synth``
   * - Cells, macros included
     - 1,163,783
     - none
     - ``make synth``
   * - Flip-flops
     - 234,254
     - none
     - ``make synth``
   * - Macros
     - 33 ``fakeram7_128x64``, 4 ``fakeregfile_32x46``
     - none
     - ``make synth``
   * - Area, macros included
     - 174,076 um\ :sup:`2`
     - none
     - ``make synth``
   * - Worst setup slack, netlist timing
     - -70.6 ps
     - 0 ps or more
     - ``make synth``
   * - Total negative setup slack, netlist timing
     - -2.83 ns
     - 0
     - ``make synth``
   * - Worst setup slack, layout estimate
     - +9 ps
     - 0 ps or more
     - ``make synth``

The setup target is met by the layout estimate and missed by the netlist
timing. Before repair, 6,022 nets exceed the slew limit and 264 the
capacitance limit, because synthesis leaves the buffering of wide nets to
layout. Of 239,050 endpoints, 395 are untimed. They are write-data pins of
the macros that the wrappers tie to zero to pad a word to the macro width.

Runs of the whole block are not stable to better than about 150 ps in a
unit's worst path. The synthesis trades spare time for area against its own
estimate, and a small change of the text draws the cells anew, so a path that
met in one run missed by 100 ps or more in the next with the same RTL. The
figures above are those of one run. Several fixes duplicate a register so
that each copy drives fewer pins, and keep the copies apart with ``keep`` or
``dont_touch`` attributes, because synthesis would otherwise merge equal
registers again.

Paths by unit
~~~~~~~~~~~~~

The netlist timing of the whole block gives these worst paths. A path counts
for the unit of its endpoint. Names are those of the RTL, with the instance
index of the worst copy.

.. list-table::
   :header-rows: 1
   :widths: 14 10 38 38

   * - Unit
     - Slack (ps)
     - Startpoint
     - Endpoint
   * - ``hs_walker_pool``
     - -70.6
     - ``u_walker_pool.u_pwc.victim_r``
     - ``u_walker_pool.u_pwc.victim_line_r``
   * - ``hs_l1_tlb``
     - -66.0
     - ``g_l1[5].u_l1_tlb.probe_port_r``
     - ``g_l1[5].u_l1_tlb.s1_found_r``
   * - ``hs_sched``
     - -1.7
     - ``g_bank[1].u_l2_bank.slot_open_r``
     - ``u_sched.g_queue[8].u_queue.o_nominee_taken``
   * - ``hs_miss_tracker``
     - 8.2
     - ``u_miss_tracker.state_r``
     - ``u_miss_tracker.waiters_r``
   * - ``hs_l2_bank``
     - 79.1
     - ``g_bank[0].u_l2_bank.u_inv_ctrl.read_r``
     - ``g_bank[0].u_l2_bank.u_plru.read_tree_r``
   * - output ports
     - 235.1
     - ``g_l1[11].u_l1_tlb.u_miss.state_r``
     - ``o_lookup_ready[11]``
   * - ``hs_shootdown``
     - 297.0
     - ``u_shootdown.serve_r``
     - ``u_shootdown.inv_fence_r``
   * - ``hs_axi_rd``
     - 469.9
     - ``i_axi_rid``
     - ``u_axi_rd.busy_r``
   * - ``hs_resp_net``
     - 780.3
     - ``g_bank[0].u_l2_bank.rsp_valid_r``
     - ``u_resp_net.fill_r``

The worst path of the layout estimate runs from the tracker's pending RAM
read register to ``u_miss_tracker.retry_match_r`` with 9 ps to spare. No
signal between units is combinational except the scheduler's walk-answer
ready (see the interface specification, walk answer row), so the chain from
the engine's broadcast through the banks' slot signals into the scheduler
and the tracker that set the earlier layout estimate is gone.

Storage
~~~~~~~

Flip-flops by unit, counted in the netlist of ``make synth``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Flip-flops
     - Largest arrays
   * - 16 ``hs_l1_tlb``
     - 122,647
     - entries, 6,144 bits each L1, searched every cycle
   * - ``hs_walker_pool``
     - 46,689
     - VS-stage walk cache data (23,040 bits), tags (5,312 bits),
       G-stage TLB tags (6,656 bits), walk contexts (5,360 bits)
   * - 4 ``hs_l2_bank``
     - 34,879
     - superpage array (4,064 per bank), valid, V-copy and splintered bits
   * - ``hs_sched``
     - 14,020
     - port queues, 16 of 660 bits
   * - ``hs_miss_tracker``
     - 13,536
     - keys (5,152 bits), result store (3,872 bits)
   * - ``hs_resp_net``
     - 1,910
     - one answer register per L1
   * - ``hs_shootdown``
     - 424
     -
   * - ``hs_axi_rd``
     - 149
     -

Every array over 4,096 bits that is read one entry per cycle sits behind a
RAM wrapper: the 4 KiB ways of each bank and the G-stage TLB data in
``fakeram7_128x64`` macros, and the tracker's pending queue (5,344 bits) in
``fakeregfile_32x46`` macros. The large arrays that stay in flops do so for
these reasons:

* The L1 entries, the bank's superpage array, the G-stage TLB tags, the walk
  cache tags and the tracker's keys are compared in every entry every cycle,
  and most of them against a broadcast as well, which no RAM port allows.
* The bank's valid, V-copy and splintered bits are cleared all at once by a
  wide fence, and a RAM without a write mask would need a read-modify-write
  for a single bit.
* The VS-stage walk cache data is eight RAMs of 64 words of 45 bits behind
  ``hs_ram_2p``, one per PTE of a line, because the eight PTEs of a line are
  written one beat at a time and the macros have no write mask. Each is
  2,880 bits, under the wrapper's limit, so the wrapper maps it to flops.
* The tracker's result store (3,872 bits) is under that limit too.
* The scheduler's queues are read by up to four banks in one cycle, and every
  walk context reads its own state at each broadcast.
