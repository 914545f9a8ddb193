Hengshan-TLB interface specification
=====================================

Hengshan-TLB translates the virtual addresses of eight RISC-V cores. Each core
has a data lookup port and an instruction lookup port, so the block has sixteen
lookup ports, numbered so that port ``2c`` is core ``c``'s data port and port
``2c+1`` its instruction port. Each core also has a fence port on the cluster
invalidation bus. The block reads page tables through one AXI4 read master and
exchanges invalidations with other clusters through one cross-cluster port.

This page specifies what is seen at those ports, then the interfaces between
the units inside. Types and widths are those of ``rtl/hs_pkg.sv``. Translation
and fault rules follow the RISC-V privileged specification (Volume II,
sections "Supervisor-Level ISA" and "Hypervisor Extension"), and only the
choices it leaves to an implementation are written down here.

Parameters
----------

Every count is a parameter of ``hs_tlb``. Field widths are fixed in
``hs_pkg`` and do not shrink with the counts. The formal harnesses cut the
array sizes further, and each gives its own sizes (Verification, Formal
proofs).

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Formal size
     - Meaning
   * - ``NUM_CORES``
     - 8
     - 2
     - cores, so ``NUM_PORTS = 2 * NUM_CORES`` lookup ports
   * - ``NUM_BANKS``
     - 4
     - 2
     - L2 banks, selected by the low VPN bits
   * - ``NUM_WALKERS``
     - 16
     - 2
     - walk contexts, one AXI ID each
   * - ``L1D_ENTRIES`` / ``L1I_ENTRIES``
     - 48 / 32
     - cut in each harness
     - L1 entries on data and instruction ports
   * - ``L2_SETS``, ``L2_WAYS``, ``L2_SUPERPAGES``
     - 128, 4, 32
     - cut in each harness
     - per bank
   * - ``TRACKER_ENTRIES``, ``PENDING_DEPTH``
     - 32, 32
     - cut in each harness
     - miss tracker

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_clk``
     - in
     - the cores' clock, 600 MHz
   * - ``i_rst_n``
     - in
     - synchronous, active low

Every port, the cross-cluster port included, is synchronous to ``i_clk``.
The engine takes an acknowledge as a one-cycle pulse and captures a request
in the first cycle of its valid, so a far end on another clock must be
connected through a bridge that the integrator supplies.

Reset empties every TLB, queue, tracker entry and walk context, and returns
the epoch to zero. RAM contents are not reset, because flop valid bits cover
them. No port accepts a transfer in any cycle in which ``i_rst_n`` is low.
In every such cycle ``o_lookup_ready``, ``o_answer_valid``,
``o_fence_done``, ``o_xc_req_valid``, ``o_xc_ack_valid``, ``o_axi_arvalid``
and ``o_axi_rready`` are low. Lookups, walks and reads in flight are
abandoned and get no answer. The AXI interconnect must be reset with the
block.

In the first cycle in which ``i_rst_n`` is high again, ``o_lookup_ready`` is
high on every port and a lookup presented in that cycle is accepted. Requests
held on the fence and cross-cluster ports across a reset are processed again
afterwards, which is safe because invalidations are idempotent.

Port timing
~~~~~~~~~~~

The block is timed with a 600 MHz clock (1667 ps) at the slow corner. The
logic around it must meet this budget at every port but ``i_clk``. The
constraints (``syn/constraints.sdc``) apply it as input and output delays.

.. list-table::
   :header-rows: 1

   * - Requirement on the surrounding logic
     - Budget
     - Delay in the constraints
   * - an input arrives after the clock edge, from the driving register
       through its logic and wires
     - 500 ps (0.30 of the period) at most
     - maximum input delay 500 ps
   * - an input keeps its value after the clock edge, by the shortest
       path from the driving register
     - 40 ps at least
     - minimum input delay 40 ps
   * - an output is needed before the next clock edge, for the receiving
       logic and wires and the setup of its register
     - 500 ps (0.30 of the period) at most
     - maximum output delay 500 ps
   * - the receiving register's hold time less the shortest path from the
       output to it
     - 20 ps at most
     - minimum output delay -20 ps

The budgets count from the clock edge at the registers on both sides of a
port. The integrator's clock tree must deliver the clock to the registers
around the block in step with the block's own registers. The block's own
paths from an input and to an output thus get the other 1167 ps. ``i_rst_n`` takes the input budget like any other input.

Combinational signals between units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inside the block every signal between units leaves a register, at most
through an AND with the reset, except those in the table below. Each of
these is formed by logic in the cycle, and the unit that takes it passes it
through logic into its registers in the same cycle. Each has one split of
the period. The producer's share runs from the clock edge until the signal
reaches the consumer, wires included, and the consumer's share is the rest
up to the next edge, its register's setup included. A unit synthesized or
laid out alone applies the split: the producer's run takes the consumer's
share as output delay, the consumer's run takes the producer's share as
input delay. The two shares add up to one period.

.. list-table::
   :header-rows: 1

   * - Signal
     - Producer to consumer
     - Producer's share
     - Consumer's share
     - Formed from
   * - ``o_slot_open_next``
     - bank to scheduler
     - 1334 ps (80 %)
     - 333 ps (20 %)
     - the bank's registers and the lookup valid, fill valid and fault and
       broadcast of the cycle; one gate in the scheduler before its
       registers
   * - ``o_walk_ans_ready``
     - scheduler to tracker (``i_walk_ans_ready``)
     - 500 ps (30 %)
     - 1167 ps (70 %)
     - ``o_walk_ans_valid``, the one-hot ``bank`` and one register per
       bank, in two gate levels
   * - ``o_miss_valid``
     - bank to tracker
     - 500 ps (30 %)
     - 1167 ps (70 %)
     - the miss queue's count compared with zero
   * - ``o_miss``
     - bank to tracker
     - 834 ps (50 %)
     - 833 ps (50 %)
     - the miss queue's head entry, selected by the head pointer
   * - ``o_miss_ready``
     - tracker to bank (``i_miss_ready``)
     - 1084 ps (65 %)
     - 583 ps (35 %)
     - the round-robin grant, from the banks' ``o_miss_valid`` of the cycle
       and the tracker's intake room
   * - ``o_walk_req_ready``
     - walker pool to tracker (``i_walk_req_ready``)
     - 667 ps (40 %)
     - 1000 ps (60 %)
     - an OR of the idle walkers
   * - ``o_rd_ready``
     - AXI master to walker pool (``i_rd_ready``)
     - 867 ps (52 %)
     - 800 ps (48 %)
     - ``i_axi_arready`` of the cycle, and the read's ``id`` against the
       IDs with a read in flight

``o_miss_valid`` and ``o_miss_ready`` make one path through the bank, the
tracker and the bank again, so both shares count from the same clock edge:
the bank's valid reaches the tracker by 500 ps and the grant reaches the
bank by 1084 ps. ``o_rd_ready`` carries ``i_axi_arready`` into the walker
pool in the same cycle, so the input budget of ``i_axi_arready`` is part of
the AXI master's share.

Lookup ports
------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_lookup_valid[p]``
     - in
     - logic
     - a lookup is offered
   * - ``o_lookup_ready[p]``
     - out
     - logic
     - the lookup is accepted in a cycle where valid and ready are both high
   * - ``i_lookup[p]``
     - in
     - ``lookup_req_t``
     - the lookup, held stable while valid is high and ready low
   * - ``o_answer_valid[p]``
     - out
     - logic
     - an answer, one cycle long, never back-pressured
   * - ``o_answer[p]``
     - out
     - ``lookup_rsp_t``
     - the answer

A lookup carries its whole translation context, so nothing changes under a
lookup in flight and no context register exists in the block.

.. list-table:: ``lookup_req_t``
   :header-rows: 1

   * - Field
     - Description
   * - ``tag``
     - returned with the answer; the core keeps the tags of its outstanding
       lookups on one port distinct
   * - ``vaddr``
     - the whole 64-bit virtual address (guest virtual when ``ctx.v``)
   * - ``access``
     - load, store, AMO or fetch; AMO is checked as a store
   * - ``priv_s``
     - effective privilege is S (HS or VS), else U (U or VU)
   * - ``sum``
     - ``sstatus.SUM``, or ``vsstatus.SUM`` when ``ctx.v``
   * - ``mxr``
     - ``sstatus.MXR``, which applies to both stages
   * - ``vs_mxr``
     - ``vsstatus.MXR``, which applies to the VS stage only
   * - ``hlvx``
     - HLVX access: needs execute permission instead of read permission
   * - ``prefetch``
     - hint; lowers the scheduling weight of a miss, changes no answer
   * - ``ctx.v``
     - virtualization mode
   * - ``ctx.s1_mode``, ``ctx.asid``, ``ctx.s1_root``
     - ``satp`` (``vsatp`` when ``ctx.v``): Bare, Sv39 or Sv48, ASID, root PPN
   * - ``ctx.g_mode``, ``ctx.vmid``, ``ctx.g_root``
     - ``hgatp``: Bare, Sv39x4 or Sv48x4, VMID, root PPN; ignored when
       ``ctx.v`` is clear

Fields that the modes leave unused (the ASID and root under a Bare first
stage, every ``hgatp`` field when ``ctx.v`` is clear) are ignored.

.. list-table:: ``lookup_rsp_t``
   :header-rows: 1

   * - Field
     - Description
   * - ``tag``
     - the lookup's tag
   * - ``fault``
     - ``FAULT_NONE``, ``FAULT_PAGE`` (load, store/AMO or instruction page
       fault by the access type), ``FAULT_GUEST_PAGE`` or ``FAULT_ACCESS``
   * - ``ppn``
     - host physical 4 KiB frame of ``vaddr`` when ``fault`` is
       ``FAULT_NONE``, otherwise zero
   * - ``gpa``
     - with ``FAULT_GUEST_PAGE``, the faulting guest physical address
       (``htval`` holds it shifted right by two), otherwise zero
   * - ``implicit``
     - with ``FAULT_GUEST_PAGE``, set when the fault was taken on the
       implicit read of a VS-stage PTE, otherwise zero

Handshake and order
~~~~~~~~~~~~~~~~~~~

Every accepted lookup gets exactly one answer. Answers on one port come back
in any order, at most one per cycle, matched by tag. ``i_lookup_valid`` must
not wait for ``o_lookup_ready``, and ready may be low in any cycle.

A lookup that hits in the L1, and a lookup that faults in the L1 without a
walk (a non-canonical address, a guest physical address out of range under a
Bare VS stage, a Bare pass-through), is answered exactly two cycles after it
is accepted. Ready is low while a fill is being installed or
its answers are due, and while the L1 holds a lookup that needs an MSHR and
none is free. Each L1 keeps eight waiting lookups, two per MSHR. A lookup that misses in the L1 and hits in the
L2 is answered at most ten cycles after it is accepted when no other request
competes for the scheduler or the bank. Everything else is answered when its
walk completes.

Translation
~~~~~~~~~~~

The translation is the one the privileged specification defines for the
context, the address and the page tables in memory. The block adds these
rules.

* With ``ctx.v`` clear and a Bare first stage, or with ``ctx.v`` set and both
  stages Bare, the address passes through without a walk: ``ppn`` is
  ``vaddr[55:12]``. A pass-through address with any of bits 63:56 set takes
  ``FAULT_ACCESS``.
* An address that is not canonical for an Sv39 or Sv48 first stage (bits
  63:39 or 63:48 not all equal to bit 38 or 47) takes ``FAULT_PAGE`` without
  a walk, in either virtualization mode.
* With ``ctx.v`` set and a Bare VS stage, ``vaddr`` is the guest physical
  address. If any bit above the G-stage width is set (bits 63:41 for Sv39x4,
  63:50 for Sv48x4) the lookup takes ``FAULT_GUEST_PAGE`` without a walk,
  with ``gpa`` equal to ``vaddr[55:0]``.
* A walk never sets A or D. A clear A bit in either stage faults in that
  stage. A clear D bit removes write permission in that stage, so a store to
  a clean page faults in that stage and a load does not.
* Reserved encodings fault in their own stage: ``V=0``, ``R=0`` with
  ``W=1``, any of the reserved bits 63:54 (N and PBMT included, since
  Svnapot and Svpbmt are not implemented), and a non-leaf PTE with D, A or U
  set. A non-leaf PTE at the last level faults.
* A superpage whose PPN has nonzero bits below its size (misaligned) faults in
  its own stage.
* A G-stage leaf without U faults as a guest-page fault.
* The read of a VS-stage PTE is an implicit load at the G stage. Its G-stage
  leaf must have R set, and MXR does not apply to it, because one walk serves
  lookups with different MXR settings. A G-stage leaf without R under a
  VS-stage table therefore faults as a guest-page fault with ``implicit``
  set.
* A guest physical address with bits set above the G-stage width (41 bits for
  Sv39x4, 50 for Sv48x4), whether it came from a VS-stage PTE pointer, a
  VS-stage leaf or ``vsatp``, takes ``FAULT_GUEST_PAGE`` and reports the whole
  address.
* An AXI error response (SLVERR or DECERR) on any PTE read is
  ``FAULT_ACCESS``.
* No fault is cached in an L1 or a bank. Only the lookups that share a walk
  get its fault, and a later lookup walks again.
* The root of an Sv39x4 or Sv48x4 G stage is a 16 KiB table, so bits 1:0 of
  ``ctx.g_root`` are ignored.

A VS-stage page fault is ``FAULT_PAGE``. A G-stage fault is
``FAULT_GUEST_PAGE``. When it happened while translating the guest physical
address of a VS-stage PTE, ``implicit`` is set and ``gpa`` is that PTE's
guest physical address. When it happened while translating the final guest
physical address, ``implicit`` is clear and ``gpa`` is the guest physical
address of the access, page bits from the translation and bits 11:0 from
``vaddr``.

Permission checks
~~~~~~~~~~~~~~~~~

Each stage is checked in turn, the first stage first. A first-stage denial is
``FAULT_PAGE``, a G-stage denial ``FAULT_GUEST_PAGE`` with the ``gpa`` of the
access.

.. list-table::
   :header-rows: 1

   * - Check
     - First stage (V=0 or VS)
     - G stage (V=1, ``hgatp`` not Bare)
   * - privilege
     - U access needs U=1; S access to a U=1 page faults for fetch, and for
       load or store unless ``sum``
     - every access is checked as U (a leaf without U faults in the walk)
   * - fetch
     - X
     - X
   * - load
     - R, or X with ``mxr`` or (V=1) ``vs_mxr``
     - R, or X with ``mxr``
   * - HLVX load
     - X (privilege checked as for a load, with ``sum``)
     - X
   * - store, AMO
     - W (D set)
     - W (D set)

A Bare stage grants everything. When the walk itself faults on the final
G-stage translation (a guest-page fault with ``implicit`` clear, including a
final guest physical address out of range, or an access fault on a read of
that G-stage walk), the first-stage checks are still made first, and a first-stage denial is reported as ``FAULT_PAGE`` instead. Two
lookups that share one walk can therefore see different faults.

Fence bus
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_fence_valid[c]``
     - in
     - logic
     - core ``c`` holds a fence request until done
   * - ``i_fence[c]``
     - in
     - ``fence_t``
     - the request, stable while valid
   * - ``o_fence_done[c]``
     - out
     - logic
     - one-cycle pulse: the fence has completed; the core drops valid in the
       next cycle

.. list-table:: ``fence_t``
   :header-rows: 1

   * - Field
     - Description
   * - ``kind``
     - ``FENCE_SFENCE_VMA``, ``FENCE_HFENCE_VVMA`` or ``FENCE_HFENCE_GVMA``
   * - ``has_addr``, ``addr``
     - the address operand: virtual for SFENCE.VMA and HFENCE.VVMA, guest
       physical (``rs1`` shifted left by two) for HFENCE.GVMA
   * - ``has_asid``, ``asid``
     - the ASID operand of SFENCE.VMA and HFENCE.VVMA, ignored for
       HFENCE.GVMA
   * - ``has_vmid``, ``vmid``
     - the VMID operand of HFENCE.GVMA, ignored for SFENCE.VMA.
       HFENCE.VVMA always names the ``hgatp.VMID`` of the core with
       ``has_vmid`` set

``FENCE_SFENCE_VMA`` covers translations with V=0 only. ``FENCE_HFENCE_VVMA``
covers V=1 translations made with a paged VS stage only. A translation or
fault made with a Bare VS stage (V=1, ``vsatp`` Bare) is covered by
HFENCE.GVMA of its VMID alone, because it has no VS-stage part for
HFENCE.VVMA to order. A fence may remove more than it covers (for example,
an HFENCE.VVMA with an address also removes the 4 KiB L2 entries of every
guest superpage), which costs only a walk. A core in VS mode
executing SFENCE.VMA sends ``FENCE_HFENCE_VVMA`` with its current VMID, which
is what the privileged specification makes that instruction do.

A fence completes when no translation it covers can be returned by any port
afterwards. An address fence covers leaf translations only. Global
translations survive a fence that names an ASID. HFENCE.GVMA with an address
removes every V=1 translation of its VMID (of every VMID if it names none),
because the combined entries it covers cannot be located by guest physical
address. A lookup accepted in a cycle after the one in which
``o_fence_done`` pulses never returns a translation that the fence covers and
that the page tables in memory no longer give. One accepted in that same
cycle may still return the old mapping. A change to a non-leaf PTE is
covered only by a fence without an address, and an ASID reused with other
page tables needs a fence, as the privileged specification says. So does a
VMID whose G-stage mode changes: HFENCE.GVMA of that VMID (or of every VMID)
must complete before a lookup under the new mode, because the walkers'
G-stage TLB is tagged by VMID and not by mode.

The engine takes one fence at a time, from the cores and the cross-cluster
port in turn. After reset the turn starts at the cross-cluster port, then
core 0 and upwards. A single-address fence completes within 40 cycles and an ASID-
or VMID-wide fence within 400 when no other fence is queued ahead of it. Each
fence queued ahead adds its own time. Because the turn restarts at every
reset, core ``c``'s held fence is served only if the block stays out of
reset for ``c + 2`` broadcasts, so resets must be further apart than the
time of ``NUM_CORES + 1`` fences for every core's fence to complete.

Cross-cluster port
------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_xc_enable``
     - in
     - logic
     - static: a far end exists
   * - ``o_xc_req_valid``, ``o_xc_req``
     - out
     - ``xc_req_t``
     - outgoing request, held until a matching acknowledge
   * - ``i_xc_ack_valid``, ``i_xc_ack``
     - in
     - ``xc_ack_t``
     - acknowledge pulse from the far end
   * - ``i_xc_req_valid``, ``i_xc_req``
     - in
     - ``xc_req_t``
     - incoming request, held by the far end until acknowledged
   * - ``o_xc_ack_valid``, ``o_xc_ack``
     - out
     - ``xc_ack_t``
     - acknowledge pulse for the incoming request

A request carries a fence, a toggle bit that alternates from one request to
the next (a resync request toggles too), and a resync flag. A sender holds
valid until a matching acknowledge and then leaves valid low for at least one
cycle, and a receiver takes a request when valid rises. The acknowledge echoes both bits. An acknowledge
whose toggle or resync bit does not match the request outstanding, or that
arrives with none outstanding, is ignored. A receiver never sends an
acknowledge for a request whose valid fell before the acknowledge was sent,
whether a reset withdrew it or an older acknowledge matched it. An
acknowledge sent in the cycle in which valid falls is allowed. After reset,
the first outgoing
request is a resync request that carries no fence, and no fence is sent until
its acknowledge returns. The toggle starts at 0 after reset, so the resync
carries toggle 0 and the first fence after it toggle 1. The far end answers requests in the order it took
them, so that acknowledge also flushes out any acknowledge still owed for a
request dropped by the reset. A local fence completes only after the far end
has acknowledged it. An incoming fence is acknowledged once the local agents
are done with it. The engine never waits on the far end before taking its
next request, so two clusters that fence each other do not deadlock.

A request's valid and its acknowledge must cross between the clusters,
there and back, in less than a reset pulse, so that every acknowledge sent
before the far end sees a cluster's reset reaches that cluster while it is
still in reset. Without that, a far end reset while it holds an
acknowledged request acknowledges it twice, and a near reset that follows
lets the resync request take the duplicate as its own acknowledge. The
protocol model shows both the failure and that the rule removes it.

AXI4 read master
----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_axi_arvalid`` / ``i_axi_arready``
     - out / in
     - 1
     - address handshake
   * - ``o_axi_arid``
     - out
     - 4
     - the walk context
   * - ``o_axi_araddr``
     - out
     - 56
     - 8-byte aligned for a PTE, 64-byte aligned for a line
   * - ``o_axi_arlen``
     - out
     - 8
     - 0 for a PTE, 7 for a line of eight PTEs
   * - ``o_axi_arsize``
     - out
     - 3
     - always 3 (eight bytes)
   * - ``o_axi_arburst``
     - out
     - 2
     - always INCR (1)
   * - ``o_axi_arcache``
     - out
     - 4
     - always 4'b1111, write-back read- and write-allocate
   * - ``o_axi_arprot``
     - out
     - 3
     - always 3'b001, privileged secure data
   * - ``i_axi_rvalid`` / ``o_axi_rready``
     - in / out
     - 1
     - read data handshake; ready is high outside reset
   * - ``i_axi_rid``, ``i_axi_rdata``, ``i_axi_rresp``, ``i_axi_rlast``
     - in
     - 4, 64, 2, 1
     - read data

At most one AR is issued per cycle and each ID has at most one read
outstanding, so beats of different IDs may interleave and complete in any
order. A beat whose ID has no read outstanding is dropped. ``RRESP`` of SLVERR
or DECERR on any beat of a read makes the walk fault with ``FAULT_ACCESS``.
PTEs are little-endian 64-bit words.

Where requests meet
-------------------

* Two lookups to one page on one port: both are answered. The second may
  wait on the first one's miss, and the order of answers is free.
* Misses of several ports for one bank: the order of their grants is free
  until a request has waited ``URGENT_WAIT`` (16) cycles, its first cycle in
  the queue counting as a wait of zero. From then on it is urgent, and a
  port with an urgent request nominates only its oldest request, so no
  younger request of the port is granted once the urgent one has waited
  18 cycles. A port's oldest request is ranked S = 2 cycles after it turned
  urgent or became the port's oldest, whichever is later, and stays ranked
  until it is granted. Slots are matched a cycle ahead, so a usable slot
  (bank slot row) belongs to the requests ranked in the cycle before it.
  While ranked requests wait for a bank, two rules hold:

  - A lookup in the bank's slot is a ranked request with the longest wait
    among those whose port the walk answer placed in that slot does not
    name, when there is one. An answer's waiters sit out that slot's
    matching. Waits are counted up to 127 cycles, and equal counts go in
    any order.
  - The bank takes a lookup by its second usable slot. The count starts
    with the first usable slot that belongs to a ranked request for the
    bank. A lookup in the bank, a usable slot in which a walk answer placed
    on another bank names the port of a ranked request for this bank, and
    a cycle without ranked requests for it start the count again from the
    next usable slot. After a walk answer is placed on a bank that an
    urgent request waits for, the bank's next usable slot is kept for a
    lookup.

  An urgent request therefore reaches its bank once its port's older
  requests and the requests for its bank that have waited at least as long
  have gone, with a lookup at least every second usable slot, apart from
  slots in which a walk answer names the port of a ranked request. How many
  cycles that takes depends on how long the bank keeps its slots closed
  (Targets, grant bound).
* Two cores missing on one page and context in one cycle, with any access
  types: one walk answers both. Its answer does not depend on the access type,
  and each lookup is checked against its own access, so a store and a load on
  a clean page get a store page fault and a translation, and a fetch and a
  load on an execute-only page get a translation and a load page fault
  (unless ``mxr``). The order of the two answers is free.
* Misses on one page with different privilege, SUM, MXR or HLVX share a
  walk and are checked apart.
* A hit answer and a walk answer at one L1 never arrive in one cycle.
* A lookup or a walk against a fence: a lookup accepted before the fence
  completes may return either the old or the new mapping. One accepted after
  it returns the new mapping.
* A page-table write and a fence: between the write and the completion of the
  fence that covers it either mapping may be returned; afterwards only the
  new one.
* A fill against an invalidation: a walk overtaken by an overlapping
  invalidation fills nothing and is walked again, so its answer is the
  mapping in memory after the invalidation.
* A walk against broadcasts that do not cover it: a miss is walked again
  only after a broadcast that covers it under the coverage rules of the fill
  report. A translation is covered by fences of its page, ASID or VMID, and
  a fault by fences of the region of the PTE where its walk stopped, as that
  row states, so an address fence of another region never sends a faulting
  miss back to walk. Broadcasts that cover nothing of a miss, in any number and at
  any rate, never make it walk twice, and its answer waits at the scheduler
  for at most two usable slots of its home bank.
* Several misses on one page and context: the tracker decides a miss two
  cycles after it takes it from a bank. A miss decided while an entry of
  its page is queued, walking, done or on offer joins that entry, and one
  walk answers every waiter. A miss decided in the cycle in which the
  scheduler takes the entry's answer or later, up to the cycle in which its
  fill report arrives, joins the entry too while no miss waits in the
  pending queue. After a written
  fill report the stored result is offered again to these late waiters,
  with the age and epoch that the answer has followed since its walk-done,
  so only a broadcast that covers the answer sends them to walk again.
  When a miss from the pending queue takes an entry, every other miss of
  its page in the pending queue and in the two intake registers joins that
  entry. The tracker takes one miss a cycle, so two cores that miss on one
  page in one cycle reach it in turn and share the walk.
* A second walk of a page starts in three cases only. A miss decided after
  the fill report freed its page's entry walks unless its bank lookup hit
  the fill. A miss decided from the take of the answer on while another
  miss waits in the pending queue goes to the queue, and it walks unless its
  page has an entry not yet taken when it reaches the head. An answer whose
  fill is dropped is walked again from its own entry, beside any entry that
  a later miss of the page has opened.
* A walk done and a broadcast in one cycle: the tracker judges the
  broadcast against the answer, counts it in the answer's ``age`` and applies
  it two cycles later like any other.
* Fences from several cores and from the far end at once: each completes, in
  an order that is free. None is lost or merged with another core's.
* Two fences from one core: they never overlap, because a core holds its
  fence until ``o_fence_done`` and drops valid in the next cycle. They
  complete in the order the core raises them.
* A fence and a reset: ``o_fence_done`` stays low in reset, and a fence
  held across the reset is processed again afterwards, which is safe
  because invalidations are idempotent. After reset the engine takes the
  cross-cluster port first and then the cores from core 0 upwards.
* An AXI read and a reset: the read is abandoned and its walk gets no
  answer. The interconnect is reset with the block, so no beat of it
  arrives afterwards, and a beat whose ID has no read outstanding is
  dropped.
* Two walks reading one PTE: each reads it under its own ID, and the two
  reads complete in an order that is free.
* A lookup and a fill at one L1: the L1 holds ready low while a fill is
  being installed or its answers are due, so the lookup waits.
* Two answers for one L1 in one cycle: this never happens. The scheduler
  places at most one walk answer per cycle and leaves that answer's waiters
  out of the cycle's matching, and an L1 receives at most one fill per
  cycle.
* A lookup or a fill and a broadcast in one cycle at a bank or an L1: the
  rules above the table of unit interfaces apply. A fill is checked against
  the incoming epoch at a bank and against the L1's epoch and history
  before the broadcast at an L1, a hit compared at a bank carries the old
  epoch, and a fill written or installed in that cycle is removed by the
  broadcast if it covers it.
* A lookup and a bank's cleanup of its set: entries that the fence covers
  count as empty for hits from the cycle after the broadcast, so the lookup
  misses on them whether or not its set has been read yet. A sweep read
  never shares a slot with a lookup, because the bank closes its slot for
  each read.
* A fill and a bank's cleanup read of its set: a fill without fault taken
  in the slot just before a planned read writes in that slot, and the read,
  every later one and the acknowledge move one cycle later. A set that a
  fill writes during a sweep is read only if it was held at the end of the
  broadcast cycle, because the bank writes no fill that the fence covers
  until it acknowledges.
* A walk answer held by the tracker and a broadcast: the tracker compares
  them whether the answer is done, on offer or taken and waiting for its
  fill report, and applies the result two cycles after the broadcast. A
  broadcast that covers the answer makes the bank drop its fill and the
  tracker walk the miss again, and any other moves the answer's epoch
  forward. An answer that the scheduler takes before the result is applied
  is judged by the bank's fill check against its history of broadcasts.

Targets
-------

These are the specification's figures. The measurements are run by
``make test``, and their results are given in the README (Measured results).

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Conditions
   * - L2 hit latency
     - at most 8 cycles from the L1 driving the miss to the fill at the L1,
       which is at most 10 cycles from acceptance to answer at the port
     - no other request in the block
   * - L2 hit throughput
     - at least 3.4 lookups per cycle at the bank inputs
     - all sixteen ports offering uniform random L2 hits
   * - grant bound
     - every request is at its bank input by its 64th cycle in the
       scheduler, counting its first cycle in the queue as the first. At
       the ports, a lookup accepted while its L1 has a free MSHR is
       answered within 73 cycles (the 64-cycle wait plus the uncontended
       10-cycle path, less its one cycle in the queue).
     - all sixteen ports offering uniform random L2 hits. Under other
       traffic no cycle count is promised, because a bank keeps its slots
       closed for as long as the tracker's intake is closed, which depends
       on walk times. The urgent rule of Where requests meet holds under
       all traffic.
   * - reads per walk
     - at most 2.5 reads per nested 4 KiB walk on average. A read is one AR
       transaction, so a line of eight PTEs counts as one read.
     - walk workload below
   * - walk rate
     - one completed walk every 20 cycles or less
     - walk workload below
   * - single-address sync
     - at most 40 cycles, the cycle of ``o_fence_done`` less the cycle in
       which ``i_fence_valid`` rises
     - walk workload, far end acknowledging 16 cycles after it sees a request
   * - ASID-wide sync
     - at most 400 cycles, counted the same way
     - as above

The walk workload is a 1 GiB guest virtual footprint of 4 KiB pages over a
1 GiB guest physical region. Data frames are a random permutation of that
region, the guest page tables lie in a separate contiguous guest physical
pool, the host maps all guest memory with 2 MiB pages, memory answers in 100
cycles, lookups go to uniformly random pages, and the walk caches have been
warmed by the same workload.

Interfaces between units
------------------------

Every transfer below is valid for exactly the cycles in which its valid is
high. Payloads are driven from registers unless a row says otherwise.
Invalidation ports are ``i_inv_valid`` (one-cycle broadcast), ``i_inv``
(``inv_t``) and ``o_inv_ack`` (one pulse per broadcast, at least one cycle
after it) on every L1, bank and the walker pool. The engine never broadcasts
before every agent has acknowledged the previous broadcast, so broadcasts are
at least two cycles apart. Only the home bank of an address fence (the bank
of the fenced 4 KiB page, its VPN modulo ``NUM_BANKS``) reads the fenced set.
``o_slot_open`` is low in every cycle in which ``i_rst_n`` is low and in
the first cycle in which it is high again. Every other valid and ready
between units is low in reset, except the scheduler's walk answer ready, the
banks' miss valid and the walker pool's walk request ready. These carry no
reset term, because each is combinational between units and the other side
of its handshake is low in reset, so no transfer happens in a reset cycle.

A fill that reaches a bank in the broadcast cycle is checked against the
incoming epoch. A hit compared at a bank in the broadcast cycle carries the
old epoch. An L1 judges a fill that arrives in the broadcast cycle by its
epoch and history before the broadcast. Answers of that fill may leave in
the arrival cycle, before the acknowledge, and in the next cycle the
broadcast removes the fill's entry and held answers as it removes cached
entries. A fill that a bank writes, or an L1 installs, in the cycle of a
broadcast that covers it is removed by that broadcast.

.. list-table::
   :header-rows: 1

   * - Interface
     - Signals
     - Rules
   * - L1 miss port, L1 to scheduler
     - ``o_miss_valid``, ``o_miss`` (``miss_req_t``), ``i_miss_credit``
     - Credit based. The L1 starts with ``PORT_QUEUE_DEPTH`` credits after
       reset, spends one per miss and gets one back per credit pulse, which
       the scheduler sends when it grants the request. ``ctx`` is normalized
       by ``ctx_normalize``.
   * - bank slot
     - ``o_slot_open_next`` and ``o_slot_open`` (bank),
       ``o_lookup_valid``/``o_lookup`` (``bank_req_t``) and
       ``o_fill_valid``/``o_fill`` (``walk_ans_t``) from the scheduler
     - The bank offers its slots a cycle ahead. It drives
       ``o_slot_open_next`` in cycle N-1 from its registers and the inputs
       of that cycle, and both the bank and the scheduler register it, so
       ``o_slot_open`` (the bank's copy) is high in cycle N exactly when the
       scheduler's copy is. An offer registered in cycle N means the bank
       accepts a lookup or a fill in cycle N+1. ``o_slot_open_next`` is low
       in reset. It is combinational between units, with the split of the
       period that Combinational signals between units gives. The bank
       forms it from its registers and the lookup valid, the fill valid and
       fault and the broadcast of that cycle. In the scheduler it passes one gate, with the write slot and the
       answer hold, before its register. The scheduler drives at
       most one of lookup and fill per bank per cycle, and at most one fill
       in all banks per cycle. In the cycle after it drives a fill that
       carries no fault to a bank, the scheduler drives nothing to that
       bank, whatever the offer says, because such a fill compares in its
       first slot and writes in the second. A fill goes to bank ``tag.vpn``
       modulo ``NUM_BANKS``.

       A slot is closed when no lookup may enter it. The causes and their
       longest runs of closed cycles are:

       - set read (address fence at its home bank, or sweep): 1 cycle.
         Two reads are never in consecutive cycles, and a sweep plans
         its next read two cycles after the last one.
       - fill write: 1 cycle, the cycle after a fill without fault, which
         itself took a usable slot.
       - moved set read: 2 cycles. A fill without fault in the slot just
         before a planned read writes in the read's slot, and the read
         takes the next one. The read moves at most once, because the slot
         after that fill is the write slot, which the plan had already
         closed. Set reads and their moves never close three cycles in a
         row.
       - miss path full: the bank closes a slot while the lookups that may
         still arrive could overflow its miss queue. When the tracker takes
         a miss from the bank in cycle T, the bank offers the slot of cycle
         T+3, or the first later slot that no set read takes. While the tracker's intake is open
         it takes from every bank with a waiting miss at least once in
         ``NUM_BANKS`` cycles, so the run is at most ``NUM_BANKS`` - 1 = 3
         cycles. While the tracker's intake is closed the run lasts until
         it reopens, which the bank does not bound.
       - walk answer hold: closes no slot to lookups. It keeps one usable
         slot from walk answers (see the walk answer row).

       The causes follow each other in these ways. A write slot comes only
       after a slot that a fill used, and only a moved read follows it
       directly. A set read never follows another set read, and the slot
       after a read is offered unless the miss path is full. A miss path
       run ends with the offer of the third cycle after the tracker's take,
       or one cycle later when a set read falls on that cycle. While the
       tracker's intake is open, closed cycles therefore come in runs of at
       most 4 (three for the miss path, then a set read). This combined
       figure follows from the rules above and is not checked. The bank's
       assertions check in simulation that a read moves at most once, that
       set reads never close three slots in a row, that a take leaves room
       for a lookup in the next cycle and that a slot closed for a set read
       keeps its room.
   * - walk answer, tracker to scheduler
     - ``o_walk_ans_valid``, ``i_walk_ans_ready``, ``o_walk_ans``
       (``walk_ans_t``)
     - Valid and ready. The scheduler takes it when it places it on a bank
       and leaves its waiters out of that cycle's matching. A usable slot of
       a bank is a cycle that follows one in which the scheduler's copy of
       the bank's offer is high (``o_slot_open_next`` high two cycles
       before), other than the cycle after a fill without fault to that
       bank. The scheduler places an answer in the first usable slot
       of its home bank, with one exception. When the bank's last use was a
       fill and a request that has waited 16 cycles or more is queued for the
       bank, one usable slot is kept for a lookup. The hold ends after that
       slot whether or not a lookup took it, so an answer on offer is placed
       at the latest in the second usable slot of its home bank that it sees.
       While the home bank opens its slot at least every other cycle, an
       answer waits at most four cycles on offer and is taken in its fifth,
       after the write slot of the fill before it, a closed cycle, the slot
       kept for a lookup and another closed cycle (``make test``,
       ``sched:1``).
       Waiters can join an answer on offer, so ``waiters`` may grow while
       valid is high and ready low. The tracker compares every broadcast with
       the answers it holds, done, on offer or taken and waiting for the fill
       report, under the coverage rules of the fill report (a fault at the
       region of the PTE where its walk stopped), and applies the result two
       cycles after the broadcast arrives. A taken answer may be offered
       again, with the same ``entry``, tag and result, to waiters that joined
       after the take. A broadcast that misses an answer sets its ``epoch``
       to the broadcast's epoch and is not counted in its ``age``, so ``epoch`` may
       advance while the answer is on offer. ``age`` counts, saturating, the
       broadcasts since ``epoch`` that the tracker has not yet applied. A
       broadcast that covers a held answer sets its ``age`` to seven, so the
       bank drops the fill and the tracker walks the miss again. An answer
       whose ``age`` has reached ``ANSWER_AGE_LIMIT`` no longer follows
       broadcasts, so a later broadcast that misses it leaves its ``epoch``
       and ``age`` as they are. An answer is
       never first offered with an ``age`` of ``ANSWER_AGE_LIMIT`` or more,
       nor after a broadcast that covers it has been applied. Every other
       field is stable. ``i_walk_ans_ready`` is combinational between
       units, with the split of the period that Combinational signals
       between units gives. The scheduler forms it from ``o_walk_ans_valid``, the
       one-hot ``bank`` and one register of its own per bank, which holds
       the bank's offer less the write slot and the answer hold, in two gate
       levels. ``bank`` is the home bank of ``tag.vpn`` (its low bits), one-hot,
       registered by the tracker with the tag; in a block of fewer than
       ``NUM_BANKS`` banks its upper bits are zero.
   * - bank answer, bank to response network
     - ``o_rsp_valid``, ``o_rsp`` (``bank_rsp_t``)
     - A lookup or fill at the bank input in cycle N is answered in cycle
       N+2, or goes to the miss queue instead. A hit answers one waiter, a
       fill every waiter in ``waiters``.
   * - L1 fill, response network to L1
     - ``o_fill_valid``, ``o_fill`` (``l1_fill_t``)
     - One register stage: a bank answer in cycle N is at the L1 in cycle
       N+1. At most one fill per L1 per cycle, checked by an assertion. The
       L1 keeps a fill of an older epoch when its last ``L1_HISTORY``
       broadcasts hold every broadcast since that epoch and none covers the
       fill under the coverage rules of the fill report, else drops it and
       sends the miss again. A fill still answering its waiters when a
       broadcast is applied is asked for again when the broadcast covers it
       under the same rules.
   * - bank miss, bank to tracker
     - ``o_miss_valid``, ``i_miss_ready``, ``o_miss`` (``bank_req_t``)
     - Valid and ready from a queue of ``BANK_MISS_DEPTH``. A refetch
       lookup always goes here. The bank closes its slot when the queue could
       overflow. The tracker's ready is a round-robin grant to one bank per
       cycle, starting at bank 0 after reset, and depends on the banks'
       valid signals. The turn moves only past a bank that was granted.
       No grant is made while the pending queue and the two intake
       registers could overflow. A waiting miss is taken within W = 4
       cycles, its first cycle of valid counted as cycle 1.
   * - fill report, bank to tracker
     - ``o_fill_report_valid``, ``o_fill_report`` (``fill_report_t``)
     - One report per fill, two cycles after the fill, no back-pressure.
       ``dropped`` is set when nothing was written or answered. A fill whose
       epoch is the bank's is kept. An older fill is kept only when the
       bank still holds every broadcast since the fill's epoch (it holds the
       last four) and none of them covers the fill, under the same coverage
       rules as the bank's entries. A fault follows the same global rule
       as a translation. An SFENCE.VMA or HFENCE.VVMA with an address
       covers it only when ``fault_s1_leaf`` is set and the address falls
       in the region that the PTE where its walk stopped maps
       (2^(12+9L) bytes for a ``fault_level`` of L). A fence without
       address covers it by V, ASID and VMID, and HFENCE.GVMA by VMID, as
       for a translation. A kept fill is answered with the epoch it was
       checked against, which in the broadcast cycle is the incoming one. A
       fill whose ``age`` is ``ANSWER_AGE_LIMIT`` or more is dropped whatever
       its epoch, and this check comes before the epoch check. This
       drops every answer that the tracker found covered while on offer, and
       no fill older than the history reaches the epoch check.
   * - invalidation cleanup, engine to bank
     - ``i_inv_valid``, ``i_inv`` (``inv_t``), ``o_inv_ack``
     - For a broadcast in cycle B, entries that the fence covers count as
       empty for hits and replacement from cycle B+1. A fence that clears
       through the flop copies (SFENCE.VMA without address and ASID,
       HFENCE.GVMA without VMID, HFENCE.VVMA without address, ASID and VMID)
       and an address fence at a bank other than its home are acknowledged
       in cycle B+2. The V=1 clear of that HFENCE.VVMA also removes the
       4 KiB entries of a Bare VS stage, and they count as empty with the
       covered ones. An SFENCE.VMA or HFENCE.VVMA address fence reads its
       set at the home bank in cycle B+2 and is acknowledged in cycle B+4.
       A fill without fault taken in the slot just before a planned set read
       writes there, and that read, every later one and the acknowledge move
       one cycle later.
   * - bank sweep
     - as above
     - Every other fence is swept. The sweep reads the n sets that hold a
       valid 4 KiB entry at the end of cycle B (a fill written in cycle B
       included), in ascending order, one in
       every other cycle from cycle B+3, and the bank acknowledges in cycle
       B+2n+3 plus one cycle for each fill that moved a read. A bank that
       holds nothing acknowledges in cycle B+2 and closes no slot. The bank
       closes its slot for each read, so lookups and fills keep every other
       slot. A set filled during the sweep is read only if it
       was held at the end of cycle B, because the bank writes no fill that
       the fence covers until it acknowledges. A reset abandons a cleanup
       and its acknowledge, and the engine is reset with the banks.
   * - walk request, tracker to walker pool
     - ``o_walk_req_valid``, ``i_walk_req_ready``, ``o_walk_req``
       (``walk_req_t``)
     - Valid and ready; ready means a walk context is free.
   * - walk answer content
     - ``walk_result_t``
     - A fault leaves every ``xlate`` field zero except ``is_global``, and
       ``s1_perm`` when ``s1_perm_valid`` is set, and ``gpa`` zero except on
       a guest-page fault. With a paged first stage, ``is_global`` of a
       fault is set when a first-stage pointer read above the stopping PTE
       has its G bit set, or, for a fault of the final guest physical
       address, the first-stage leaf has. With a Bare first stage it is
       clear. A walk with a Bare first stage sets ``s1_perm`` to all ones.
       A fault names where the walk stopped, and a level-L PTE maps
       2\ :sup:`12+9L` bytes. With a paged first stage, ``fault_level`` is
       the level of the first-stage PTE that the walk had reached: the PTE
       read, for a page fault or an access fault on a first-stage read; the
       PTE whose guest physical address failed in the G stage, for an
       implicit guest-page fault (its address out of the G-stage range
       included) or an access fault on one of its G-stage reads; the
       first-stage leaf, when the final guest physical address failed. With
       a Bare first stage, ``fault_level`` is the level of the G-stage PTE
       that failed, or the G-stage root level when the address is out of
       the G-stage range. ``fault_g_stage`` is set on every guest-page fault
       and every access fault on a G-stage read. ``fault_s1_leaf`` is set
       when a first-stage PTE decides the fault: every page fault or access
       fault on a first-stage read, and a guest-page fault or access fault
       of the final guest physical address under a paged first stage. It
       is clear for implicit faults, for access faults on the G-stage reads
       of a first-stage PTE's address, and for every fault under a Bare
       first stage. An address fence covers only leaf PTEs, so it reaches a
       fault through that PTE alone. An answer without fault has all three
       zero. A hit answer from a bank has ``gpa``, ``implicit`` and
       ``s1_perm_valid`` zero.
   * - walk done, walker pool to tracker
     - ``o_walk_done_valid``, ``o_walk_done`` (``walk_done_t``)
     - No back-pressure. One per walk request. An overtaken walk restarts
       inside the pool and reports only its final answer. Every broadcast
       is judged by ``hs_fence_cover`` against what the walk has reached:
       until the first-stage leaf is known, a fault at the level of the
       first-stage PTE being read or translated in the G stage (with
       ``fault_s1_leaf`` set only while that PTE is read), global when a
       pointer read so far is, and then a translation of that leaf at its
       level, global when its G bits say so. HFENCE.GVMA overtakes every
       covered walk at once. An SFENCE.VMA or HFENCE.VVMA without address
       that covers the walk overtakes it at once when it names no ASID. When it names the ASID, the step that
       settles the walk (its first-stage leaf, or a fault) restarts it
       unless the walk is global. A covering address fence overtakes a walk
       that holds its leaf at once. Over a first-stage read in flight it is
       only marked, and the step that checks the PTE restarts the walk if
       the walk stops there (a first-stage leaf, an invalid PTE or any
       fault). An address fence during the G-stage reads of a first-stage
       PTE's address is ignored, because it covers neither the PTE read
       after them nor a G-stage fault of those reads. A walk with a
       Bare first stage follows HFENCE.GVMA only. The first-stage PTE that
       decides a fault answer is therefore never one read from memory
       before an address fence that covers the answer.
   * - memory read, walker pool to AXI master
     - ``o_rd_valid``, ``i_rd_ready``, ``o_rd`` (``rd_req_t``)
     - Valid and ready. ``id`` is the walk context.
   * - read beat, AXI master to walker pool
     - ``o_beat_valid``, ``o_beat`` (``rd_beat_t``)
     - No back-pressure; beats of one ID arrive in order.
