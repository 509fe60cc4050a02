Known issues
============

This is the one list of failing tests, missed targets, features not built and weaknesses we
know of. Each line gives the reason. A test listed here is also in
``dv/tests/known_failures.txt`` or ``dv/formal/known_failures.txt``, so it runs but does not
fail CI.

Failing tests and proofs
------------------------

- ``pi/pi_rate``: the FTL streams reach 0.99 (write) and 0.97 (read) beats a cycle with PI
  on, against 1.0, because PI store accesses take cycles of the stream's own buffer port and
  each read packet waits about two cycles for its chunk.
- Proof ``irq_after_beat``: it checks the plan's stricter wording (an interrupt address only
  after its CQE's data beat). The specification requires the write order of one AXI ID,
  which proof ``irq_order`` shows, and the interrupt address may leave while the CQE's data
  beat is stalled.
- Proof ``cmd_once``: its CQE assertions are never reached within depth 30 (the first CQE
  needs about 40 cycles from reset), so "every fetched command yields exactly one CQE" is
  checked only in simulation (``a_cqe_for_fetched`` and ``a_cqe_in_time`` in every
  top-level test).

- Seven of the 30 mutants survive their tests (rows 2, 9, 10, 17, 24, 25 and 29 of the
  mutant table, whose reasons are given there), so the mutants of unv_fetch, unv_dma,
  unv_arb, unv_pi and unv_irq do not run in CI yet.

Missed targets
--------------

- FTL completion to CQE write address for an idle 4 KiB read: 46 cycles against 12
  (``make test``, ``tests/latency``), the best figure after one round of cuts from 59. The
  last block still goes through the PI check, the block report, the segment walk and the
  buffer reads before its data addresses, the gate waits for the buffer reads rather than
  only the addresses, and the CQ lookup runs after the gate. Reaching about 17 needs a
  second report from unv_dma when a request's addresses are queued and an early completion
  to unv_cpl, and reaching 12 also needs about five cycles out of the pi, cmd, xlat and dma
  chain.
- 13.5 GB/s each way for 128 KiB sequential reads and writes with PI on: not measured at the
  top level. The DMA alone moved 15.5 GB/s each way at 600 cycles of host latency
  (``dma/dma_perf``), which is not the target's measurement.
- The urgent arbitration bound with 128 queues 64 deep: not measured.

- CI takes about 15 minutes on 8 cores (``.ci/run``: 924 s, of which the tests take 790 s
  and the mutants 121 s) against the aim of ten. The two random top-level tests take 160 s each in Verilator, whose builds run
  unoptimized to keep the top-level build short.

Features not built
------------------

- SGL: PSDT 01b and 10b end with Invalid Field, and no bit bucket segments are made.
- Fused Compare and Write, the LBA lock and the hardware abort slots: fused commands and
  Abort go to firmware. The rules for them are in the interface specification.
- Protection information at the top level: no top-level test runs a PI format yet. The
  reference tag check on reads and PRACT strip on reads are not built.
- The 1,000-command CC.EN test of the requirements: ``tests/cc_disable_traffic`` clears CC.EN
  with 907 commands and 140 host reads in flight, the largest load the environment keeps.
- Write-side joining of host-contiguous pieces: each controller-to-host piece is its own
  burst, so extended-LBA reads to the host send a separate write for each PI piece.
- Coverage measurement, the full mutant run and full-size synthesis have not been run.
- ``make pnr`` has run only on a scratch design, where 960 router DRC violations stayed at
  the pins of the 1R1W register-file macros. Its checks do not yet look for unrouted nets
  or give the slack of each corner separately.

Weaknesses
----------

- One probe run of ``tests/cc_disable_traffic`` with a smaller load hit the RAM checker's
  unknown address and control assertions in the command unit's context RAMs about 100 cycles
  after the CC.EN write. The committed runs do not reproduce it, and its cause is not known.
- unv_dma stops issuing writes once 63 await their B response, so writes can wait for
  responses under a very slow host.
- unv_dma keeps at most 4 unread write-error events and drops later ones.
- unv_dma lowers RREADY when its 8-beat landing FIFO is full.
- unv_dma reports requests in arrival order within each direction, so a slow request delays
  the reports behind it.
- unv_xlat holds later requests behind one whose context's walker engine is busy.
- unv_arb works from room and credit flags 3 to 4 cycles old, so 10 to 25 % of grants come
  back empty under landing or context pressure (performance only).
- unv_fetch needs the whole 128-SQE landing buffer free for a normal 64-SQE burst, so only
  one maximal normal burst is in flight at a time.
- After an SQE read error, the lost commands stay counted in their CQ's and SQ's busy counts
  until the next reset (CSTS.CFS is set and the controller needs a reset anyway).
- unv_fetch and unv_cpl share a timing assumption: the CQ credit follows a grant two cycles
  later, and fetch holds a burst for the same CQ three cycles. Changing one means changing
  both.
- unv_buf's ready signals are combinational from the requests, an exception to the rule
  that interface outputs come from flops.
- unv_irq scans pending vectors round robin across groups of sixteen but in fixed priority
  inside a group.
- Timing is known only from the synthesis tool's estimates on each unit alone: unv_irq
  (2 ps), unv_doorbell (9 ps), unv_dma (6 ps), unv_pi (6 ps) and unv_buf (-1 ps before
  repair) have almost no margin, and unv_cmd meets its clock only after repair of a
  high-fanout RAM address path.
- ``rtl/cmd/unv_cmd_data.sv``, ``rtl/dma/unv_dma_rd.sv`` and ``rtl/dma/unv_dma_wr.sv`` are
  past the 600-line guide.
- The Murphi message model was cut to 2 contexts and a 2-deep write channel, and the
  pipeline model no longer lets the host stop reading a CQ for good (see
  ``doc/protocol_models.rst``).
- ``make elab`` passes with 20 warnings that reads of 129-entry queue arrays with 8-bit IDs
  can pass the end of the array. The IDs are range-checked where they enter the block.
- The proofs ``fetch_tail``, ``cpl_order``, ``irq_order`` and ``drain_bound`` are bounded
  only, and ``drain_bound`` assumes the DMA and PI units drain within a few cycles.
- ``cpl_order`` runs at 2 queues and 4 contexts, below the formal size of 4 queues and 8
  contexts, because at 3 queues it reached only depth 18 in 9 minutes.
