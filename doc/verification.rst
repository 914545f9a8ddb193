Verification
============

Formal proofs
-------------

We prove with SymbiYosys the properties that random simulation is least
likely to hit: exclusive use of a bank slot, nothing lost or duplicated,
ordering of the cross-cluster handshake and progress within a bound. Each
unit is proved alone in a harness of its own (``formal/hs_<unit>_formal.sv``)
at the formal size of the interface specification, two cores, two banks and
two walkers, because the whole block is too large for the solvers. ``make
formal`` runs every task in ``formal/*.sby`` and records one result per task
in ``build/formal/``. A task passes only when SymbiYosys reports PASS. A
failed property, an undecided induction, an error and the time limit of
``FORMAL_TIMEOUT`` (600 s) each fail it.

The harnesses read the RTL through Yosys' slang front end, which defines
``SYNTHESIS``, so the concurrent assertions of the RTL are not part of the
proofs. Every property is written again in the harness as an immediate
assertion in a clocked block, and each harness keeps its own models of the
neighbouring units:

* Reset is asserted in the first cycle and may return in any later cycle,
  in the middle of traffic.
* Payload fields that no property reads are tied to zero in the harness, so
  the solver does not carry them. The fields that steer the unit (bank bits,
  page bits, ports, MSHRs, prefetch hints, the fence operands that name a
  core) stay free.
* Valid and ready interfaces hold their payload until taken, as the
  interface specification requires. The harness only assumes what the
  specification promises about a neighbour.
* To check that each request is served exactly once, the harness marks one
  request, chosen freely by the solver, and follows it.

A full proof is a k-induction (``smtbmc`` with Bitwuzla) or a property
directed reachability run (``abc pdr``). Where the plain properties are not
inductive, the harness adds invariants over the unit's own registers (queue
order, credit count, the place of the marked request). They are proved with
the rest and are part of the result.

Environment of each harness
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``hs_sched`` (4 ports, 2 banks, queue depth 4): every L1 starts with four
  credits and sends a miss only with a credit in hand. Slots may close in
  any cycle. A walk answer is held until taken with a fixed bank, and only
  its waiters may grow. The grant bound is proved with every slot open and no
  walk answer, under any miss traffic the credits allow.
* ``hs_resp_net`` (4 ports, 2 banks): at most one bank answer names a port
  in a cycle, which is the scheduler's placement rule.
* ``hs_miss_tracker`` (2 banks, 2 entries, 2 pending slots, 4 ports with 2
  MSHRs each): one context and four pages. A bank offers a miss only for a
  free MSHR, never for a page its port already waits on, and never beyond
  the tracker's capacity (entries plus pending slots), which covers every
  MSHR at full size. Walks end once, for an entry that was sent to walk. The
  answer's bank reports the fill three cycles after the scheduler takes it,
  and the report may be dropped, which sends the entry to walk again. The
  bound task adds a walk time of at most 2 cycles, a take within 2 cycles
  and no dropped report.
* ``hs_shootdown`` (2 cores, 2 banks, so 7 agents): every agent acknowledges
  every broadcast once, at least a cycle after it. A core holds its fence
  until done and drops valid in the next cycle. The far end holds its own
  requests until acknowledged, alternates their toggle and is never reset.
  Acknowledges from the far end are free, with any toggle or resync bit at
  any time, so stale ones are included. The bound task adds agents that
  answer within 3 cycles and a far end that answers the request in flight
  within 3 cycles.
* ``hs_axi_rd`` (2 IDs): the slave ends each read with RLAST on its last
  beat and may send beats for IDs with nothing outstanding. The walker pool
  holds a request until ready, names its own IDs and aligns its addresses.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Size
     - Kind
     - Result
   * - Slots quiet in reset, at most one grant per port per cycle, a credit
       with every grant, the lookup on its own bank
     - ``hs_sched``
     - 4 ports, 2 banks
     - full, k-induction depth 7 (``sched-slots``)
     - pass
   * - No lookup or fill on a bank whose slot was closed the cycle before
     - ``hs_sched``
     - 4 ports, 2 banks
     - full, k-induction depth 7 (``sched-slots``)
     - pass
   * - At most one fill per cycle, never with a lookup on its bank, on the
       answer's own bank, and no lookup to a waiter of the placed fill
     - ``hs_sched``
     - 4 ports, 2 banks
     - full, k-induction depth 7 (``sched-slots``)
     - pass
   * - Credits returned never exceed requests taken, and every queued request
       is granted at most once, from its own port and bank
     - ``hs_sched``
     - 4 ports, 2 banks
     - full, k-induction depth 7 (``sched-credits``)
     - pass
   * - A request reaches its bank within 16 cycles
       (``PORT_QUEUE_DEPTH * NUM_PORTS``) of the miss, every slot open
     - ``hs_sched``
     - 4 ports, 2 banks
     - full, k-induction depth 7 attempted (``sched-bound``)
     - not decided: the base case holds to depth 7, the induction step fails
       from an unreachable state
   * - A bank answer reaches exactly its waiters one cycle later, with its
       own MSHR, epoch and result, and nothing in reset
     - ``hs_resp_net``
     - 4 ports, 2 banks
     - full, k-induction depth 4 (``resp_net-prove``)
     - pass
   * - An answer names only misses that wait for it, on its page, never a
       miss already answered, and never an empty waiter set; the pending
       FIFO never overflows
     - ``hs_miss_tracker``
     - 2 banks, 2 entries, 2 pending
     - bounded, steps 0 to 10 from reset (``miss_tracker-prove``)
     - pass
   * - Every miss is answered within 40 cycles when walks, takes and
       reports come in time
     - ``hs_miss_tracker``
     - 2 banks, 2 entries, 2 pending
     - full, k-induction depth 10 attempted (``miss_tracker-bound``)
     - not decided: the base case holds to depth 10, the induction step
       fails from an unreachable state
   * - One broadcast outstanding; a fence is done only after every agent
       acknowledged its broadcast and, with the far end enabled, after an
       acknowledge matching its own request; done once per fence; the
       outgoing request is held until a matching acknowledge
     - ``hs_shootdown``
     - 2 cores, 2 banks
     - full, pdr (``shootdown-prove``)
     - pass
   * - A fence is done within 24 cycles of being raised when agents and far
       end answer within 3 cycles
     - ``hs_shootdown``
     - 2 cores, 2 banks
     - full, pdr (``shootdown-bound``)
     - pass
   * - One read per ID on the bus, ARVALID held until ARREADY with a stable
       payload, RREADY high outside reset, every beat of an open read passed
       on once and a stray beat dropped
     - ``hs_axi_rd``
     - 2 IDs
     - full, pdr (``axi_rd-prove``)
     - pass

The two undecided tasks fail ``make formal``, as any undecided proof does.
The grant bound and the tracker's answer bound still rest on the simulator's
assertions and the measurements of ``make test``. The tracker's safety
properties are only bounded, because property directed reachability did not
finish within nine minutes and the induction needs more invariants over the
entries and the pending FIFO than the harness has.

The whole run takes about nine minutes with two jobs on a two-core machine,
most of it in ``shootdown-bound`` and ``miss_tracker-prove``.

Every harness also has cover points (the ``-cover`` tasks), so that a proof
cannot pass because its assumptions rule out all traffic. Every one of them
is reached.
