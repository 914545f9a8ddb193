Hengshan-TLB architecture
=========================

The block sits beside eight cores and runs on their clock with one
synchronous active-low reset. A lookup is answered by its port's L1 TLB. An
L1 miss goes through the request scheduler to one of the L2 banks, chosen by
the low bits of the 4 KiB virtual page number. An L2 miss goes to the miss
tracker, which hands each distinct page to a walk context in the walker pool.
The pool reads page tables through the AXI4 read master. A completed walk is
written into its home bank, and the bank answers every L1 that waited for it.
Fences go to the shootdown engine, which broadcasts them to every agent and
retires each one when all agents have acknowledged.

.. code-block:: text

    core lookups x16          fences x8        cross-cluster req/ack
         |                        |                   |
    [hs_l1_tlb x16] <------- [hs_shootdown] ---------+
         | miss (credits)    ^ broadcast / ack: L1s, banks, walker pool
         v                   |
    [hs_sched] --grant--> [hs_l2_bank x4] --answers--> [hs_resp_net] --> L1 fills
         ^ walk answers            | miss
         |                         v
         +-------------- [hs_miss_tracker] <--> [hs_walker_pool]
                                                     |
                                               [hs_axi_rd] --> AXI4, 64-bit, 16 IDs

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Count
     - Job
   * - ``hs_pkg``
     - 1
     - parameters, widths and transfer types
   * - ``hs_tlb``
     - 1
     - top level, wiring only
   * - ``hs_l1_tlb``
     - 16
     - 48 entries on data ports, 32 on instruction ports, four MSHRs
   * - ``hs_sched``
     - 1
     - port queues, aging, Candidate-Conflict matching, credits, walk answer
       placement
   * - ``hs_l2_bank``
     - 4
     - 128 x 4 array of 4 KiB entries in RAM, 32 superpage entries in flops,
       fills, invalidation and sweeps
   * - ``hs_resp_net``
     - 1
     - one register stage from the banks to the sixteen L1 fill inputs
   * - ``hs_miss_tracker``
     - 1
     - 32 entries and a 32-deep pending queue, coalescing, walk dispatch
   * - ``hs_walker_pool``
     - 1
     - sixteen walk contexts sharing one step pipeline
   * - ``hs_axi_rd``
     - 1
     - AXI4 read master, one read per ID
   * - ``hs_shootdown``
     - 1
     - fence intake, epochs, broadcast and acknowledge collection (not built
       yet)
   * - ``hs_ram_1p``, ``hs_ram_2p``
     - many
     - RAM wrappers

Lookup path
-----------

The L1 entries are flops. Stage 1 compares every entry and registers the
match vector. Stage 2 selects one entry, checks permissions and registers the
answer, so an L1 hit is answered two cycles after it is accepted. A miss
takes an MSHR keyed by page and translation context. A second miss on the
same key waits on that MSHR. Privilege, SUM, MXR, HLVX and the access type
stay with each waiting lookup, because a walk never depends on them.

The scheduler keeps a queue of four requests per port in age order. Each port
nominates its two oldest. A request's priority is its class exponent
(instruction 2, data 1, prefetch 0) plus the bit length of its wait counter,
which doubles the weight each time the counter sets a new high bit without a
divider. This follows the inter-arrival biasing of "Traffic Scheduling
Solutions with QoS Support for an Input-Buffered MultiMedia Router"
(section V.C). The matching is its Candidate-Conflict Arbiter (section VI.B):
banks are taken in increasing order of candidates, and each takes its best
candidate from the ports not yet matched. We split it into three stages so
that it closes at 600 MHz. The third stage masks requests granted in the two
cycles before, because they are still among the registered nominations.

.. list-table:: L2 hit latency
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - L1 drives the miss from a register
   * - 1
     - request in its port queue, nomination, priorities and conflict counts
   * - 2
     - bank order and the per-bank ranking of the best candidates
   * - 3
     - resolution, grants registered
   * - 4
     - request at the bank, RAM read launched, superpage compare
   * - 5
     - tag compare, hit select, invalidation filter, answer registered
   * - 6
     - response network register
   * - 7
     - fill at the L1, answer registered by the L1

Every bank answers at the same depth. The scheduler places at most one walk
answer per cycle, and leaves the ports that wait on it out of that cycle's
matching, so an L1 never receives two fills in one cycle and the response
network needs no arbitration.

Miss path
---------

Each bank queues its misses and the tracker takes one per cycle from the
banks in turn. A miss that matches an entry whose answer has not been sent
joins it as a waiter (one slot per port). Otherwise it takes a free entry or
waits in the pending queue. Entries plus pending slots cover every L1 MSHR,
so the bank queues always drain. The walker pool picks a ready context round
robin each cycle, checks its returned PTE and issues its next read or
finishes. A walk answer goes through the scheduler to its home bank, which
writes it and answers every waiter. A bank that finds the answer's epoch
stale drops it and the tracker walks again.

Invalidation and epochs
-----------------------

Every agent keeps the epoch of the last broadcast. Bank answers carry the
bank's epoch and walk answers the walker pool's, and a receiver that has
moved on drops them. A walk in flight is snooped by every broadcast. An
address fence covers leaf PTEs only, and PTE reads issued after the broadcast
already see the new memory. A walk with a first-stage read outstanding
therefore only marks the fence, and replays only if that PTE turns out to be a
leaf (or invalid) whose page contains the fence address. A walk that holds its
leaf compares at the guest leaf size. Every HFENCE.GVMA overtakes every walk
of its VMID, because the walk's own page-table reads depend on G-stage
translations.

RAMs
----

.. list-table::
   :header-rows: 1

   * - Array
     - Size
     - Implementation
   * - L2 4 KiB ways
     - 4 per bank, 128 words of at most 128 bits
     - two ``fakeram7_128x64`` per way
   * - tracker pending queue
     - 32 words of about 180 bits
     - ``fakeregfile_32x46`` macros through ``hs_ram_2p``
   * - L1 entries, superpage arrays, valid, LRU, V copy and splintered bits
     - small or searched every cycle
     - flops
