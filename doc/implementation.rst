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

The whole block took about four minutes on eight threads and six minutes on
two cores, in under 4 GB, with the same result, so it is not split into units
for the figures below.

Every slack is given in two timings. The netlist timing uses ideal clocks and
wire loads by fan-out, before any buffering or repair, so wide nets make it
pessimistic. The layout estimate adds estimated wires, a clock tree and port
buffers, and counts the buffers that layout will put on wide nets. A run
fails when either timing shows negative slack.

Results
~~~~~~~

After this table was measured, the scheduler, walker pool, miss tracker,
shootdown engine, L1 and bank were changed for timing. ``make synth`` on the
changed RTL measured a worst setup slack of -170.7 ps, in an L1, with the
bank's worst path at -52.9 ps. The rest of the table has not been measured
again.

These are pre-layout estimates. Place and route (``make pnr``) has not been
run, so no figure below is signed off.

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
     - 1,059,887
     - none
     - ``make synth``
   * - Flip-flops
     - 220,743
     - none
     - ``make synth``
   * - Macros
     - 33 ``fakeram7_128x64``, 4 ``fakeregfile_32x46``
     - none
     - ``make synth``
   * - Area, macros included
     - 159,396 um\ :sup:`2`
     - none
     - ``make synth``
   * - Worst setup slack, netlist timing
     - -1268 ps
     - 0 ps or more
     - ``make synth``
   * - Total negative setup slack, netlist timing
     - -17,194 ns
     - 0
     - ``make synth``
   * - Worst setup slack, layout estimate
     - -1041 ps
     - 0 ps or more
     - ``make synth``
   * - Hold slack at the fast corner
     - not timed
     - 0 ps or more
     - none yet

The setup target is missed. The synthesis tool does not time hold, so no
fast-corner run was made. Hold is first timed by layout, after clock tree
synthesis. Before repair, 7,316 nets exceed the slew limit and 39 the
capacitance limit. Of 225,539 endpoints, 395 are untimed. They are
write-data pins of the macros that the wrappers tie to zero to pad a word
to the macro width.

When the worst path misses the clock by far, synthesis stops optimizing the
other paths for the clock and keeps them only within the worst miss. So the
slacks below the worst are pessimistic, and they will move once the worst
paths are fixed.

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
   * - ``hs_sched``
     - -1268
     - ``u_sched.u_resolve.o_grant_slot``
     - ``u_sched.u_resolve.o_lookup``
   * - ``hs_walker_pool``
     - -1138
     - ``u_walker_pool.wb_step_r``
     - ``u_walker_pool.u_gtlb.u_plru.tree_r``
   * - ``hs_miss_tracker``
     - -758
     - ``u_miss_tracker.u_pending.u_ram.g_macro.read_r``
     - ``u_miss_tracker.u_age.older_r``
   * - ``hs_l1_tlb``
     - -655
     - ``g_l1[9].u_l1_tlb.u_miss.install_valid_r``
     - ``g_l1[9].u_l1_tlb.s1_may_miss_r``
   * - ``hs_l2_bank``
     - -538
     - ``u_sched.u_resolve.o_lookup_valid``
     - ``g_bank[2].u_l2_bank.u_superpages.tags_r``
   * - ``hs_shootdown``
     - -146
     - ``i_fence_valid``
     - ``u_shootdown.inv_fence_r``
   * - output ports
     - 381
     - ``g_l1[8].u_l1_tlb.u_miss.state_r``
     - ``o_lookup_ready``
   * - ``hs_resp_net``
     - 402
     - ``g_bank[2].u_l2_bank.rsp_valid_r``
     - ``u_resp_net.fill_r``
   * - ``hs_axi_rd``
     - 504
     - ``i_axi_rid``
     - ``u_axi_rd.busy_r``

The layout estimate of the whole block is set by a chain of logic that crosses
three units in one cycle, at -1000 ps. It starts at the shootdown engine's
epoch and broadcast registers. Each bank's ``o_slot_open`` depends on the broadcast and
on the fill at its input in the same cycle. The scheduler's final stage then
resolves the banks in order, reads the granted entry out of each port queue,
and merges the queue outputs into each bank's lookup register. The walk
answer's ready also follows the slot signals into the miss tracker's answer
register.

Synthesized alone (``make synth-units``), every unit but the walker pool
meets the clock by the layout estimate, with little to spare. A unit's ports
then take the block's port delays, which are not its budgets inside the
block, so these runs show the paths inside a unit and not those between
units.

.. list-table::
   :header-rows: 1
   :widths: 18 12 12 12 46

   * - Unit
     - Cells
     - Netlist timing (ps)
     - Layout estimate (ps)
     - Worst path by the layout estimate
   * - ``hs_walker_pool``
     - 192,389
     - -860
     - -238
     - ``wb_step_r`` to ``u_gtlb.u_plru.tree_r``
   * - ``hs_shootdown``
     - 2,296
     - -109
     - 2
     - ``i_fence_valid`` to ``inv_fence_r``
   * - ``hs_l2_bank``
     - 40,484
     - -317
     - 16
     - ``i_lookup_valid`` to ``u_superpages.xlates_r``
   * - ``hs_miss_tracker``
     - 65,960
     - -166
     - 17
     - ``u_pending.u_ram.g_macro.read_r`` to ``answer_waiters_r``
   * - ``hs_sched``
     - 72,927
     - -400
     - 24
     - ``u_rank.o_list_slot`` to ``u_resolve.o_lookup``
   * - ``hs_l1_tlb``
     - 38,521
     - -231
     - 26
     - ``i_fill`` to ``u_miss.waiter_flag_r``
   * - ``hs_resp_net``
     - 8,220
     - -27
     - 97
     - ``i_rsp_valid`` to ``fill_r``
   * - ``hs_axi_rd``
     - 574
     - 226
     - 168
     - ``i_rd`` to ``o_rd_ready``

In the walker pool, the write-back cycle forms the next read's key from the
step register, compares it with all 128 G-stage TLB entries and all walk
cache lines, picks the hit by priority, and updates the pseudo-LRU tree and
the read index with it.
