- CI takes about an hour on 8 cores against the aim of ten minutes, after two attempts (the
  runner now starts the longest runs first and cuts flooded logs, and an ``-O1`` build of the
  top-level testbench was abandoned after one compile job ran for 16 CPU minutes). In the last
  local run the test step took 54 minutes, with 30-minute time-outs of the urgent tests that
  now run in the simulator only. The top-level Verilator build takes about 25 minutes,
  because every test task is inlined into one coroutine of 69 MB of C++, and Verilator
  refuses non-inlined tasks that reach the testbench's objects.

Known issues
============

This is the one list of failing tests, missed targets, features not built and weaknesses we
know of. Each line gives the reason. A test listed here is also in
``dv/tests/known_failures.txt`` or ``dv/formal/known_failures.txt``, so it runs but does not
fail CI.

Failing tests and proofs
------------------------

- ``tests/latency_formats``: an idle 4 KiB read on the 512 B format with PI type 1 takes 14
  cycles from FTL completion to CQE write address, against 12. The other seven figures of the
  test meet the target.
- ``tests/throughput_nopi``, ``tests/throughput_pi_separate`` and
  ``tests/throughput_pi_extended`` miss 13.5 GB/s in at least one direction (figures under
  Missed targets).
- ``tests/wrr_class_shares`` in Verilator reaches its cycle watchdog at 1,000,000 cycles
  with a Flush still outstanding, while it passes in the simulator. Not analysed.
- Proof ``cpl_order`` times out at 1,800 s at depth 20 since the completion unit was split
  into its credit, wait-list and main parts (one run, beside other proofs).
- Proof ``irq_after_beat``: it checks the plan's stricter wording (an interrupt address only
  after its CQE's data beat). The specification requires the write order of one AXI ID,
  which proof ``irq_order`` shows, and the interrupt address may leave while the CQE's data
  beat is stalled.
- Proof ``cmd_once``: its CQE assertions are never reached within depth 30 (the first CQE
  needs about 36 to 40 cycles from reset). A run at depth 44 reached step 32 in nine minutes
  and was stopped. Proof ``cmd_once_cqe`` covers the CQE side with the arbiter and fetch
  unit replaced by a model of their promises.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 15 20 25

   * - target
     - bound
     - best figure
     - measured by
   * - FTL completion to CQE write address, idle 4 KiB read, 512 B + 8 B format, PI type 1
     - 12 cycles
     - 14 cycles
     - ``make test`` (``tests/latency_formats``)
   * - 128 KiB sequential reads and writes mixed, 512 B payloads, 600-cycle host latency,
       PI off
     - 13.5 GB/s each way
     - 16.98 controller to host, 10.66 host to controller
     - ``make test`` (``tests/throughput_nopi``)
   * - the same with PI type 1, separate metadata
     - 13.5 GB/s each way
     - 16.68 and 10.57
     - ``make test`` (``tests/throughput_pi_separate``)
   * - the same with PI type 1, extended LBA
     - 13.5 GB/s each way
     - 12.18 and 11.80
     - ``make test`` (``tests/throughput_pi_extended``)
   * - 10 % of the clock period left as margin on every unit's worst path after synthesis
     - 0 ps with the margin held back
     - every unit misses on the whole-design figure (table in the README)
     - ``make synth``

- ``tests/urgent_bound_0``, ``_1`` and ``_3`` and the builds without a feature
  (``sgl_off``, ``pi_off``, ``wrr_disabled``) run in the simulator only. Each urgent test ran
  past the runner's 30-minute limit in Verilator (45 s in the simulator), and each build
  without a feature is one more top-level Verilator build, whose test process compiles as
  one 69 MB C++ file in about 25 minutes and 3.5 GB. Four such compiles at once ran out of
  memory. ``tests/urgent_bound``, which measures the same bound with 32 SQs, runs in both.

- Host to controller without PI and with separate metadata, the buffer's landing port refuses
  about a third of the host read beats, so it accepts about 0.56 words a cycle under the full
  load of the test against the 0.75 the plan asks of each stream with all four busy. The unit
  test ``buf/buf_random`` reaches 1.0 with its own traffic, so the top-level access pattern
  is what differs. Not analysed further.
- In extended LBA every piece of a host read takes a read tag of its own (2.7 tags a read),
  so all 128 tags are in use, and each PI piece to the host is a write of its own (see
  Features not built).
- CI takes about 45 minutes on 8 cores (``.ci/run``), against the aim of ten, after two
  attempts: the top-level Verilator builds (four of them, for the full build and the three
  builds without a feature) take about four minutes each at ``-O0``, and the long top-level
  runs take three to five minutes each in Verilator. An ``-O1`` build of the top-level
  testbench was tried and abandoned after one compile job ran for 16 CPU minutes.

Features not built
------------------

- Write-side joining of host-contiguous pieces (the write half of DR-12): each
  controller-to-host piece is a burst of its own, so an extended-LBA read writes each block's
  PI apart.
- Firmware transfers (``XFER_CTRL``) walk the command's pointers as PRP. An I/O command with
  PSDT 01b or 10b handed to firmware would move its data to the wrong addresses.
- Coverage measurement and the full mutant run (``make mutants``) have not been run.
- ``make pnr`` has run only on a scratch design, where 960 router DRC violations stayed at the
  pins of the 1R1W register-file macros, and this time only its synthesis step was run. Its
  checks do not yet look for unrouted nets or give the slack of each corner separately.

Timing
------

``make synth`` synthesizes the full build unit by unit at the slow corner with 10 % of the
period held back. The whole design misses the clock by 171 ps by the synthesis estimate
(about 4 ps against the bare clock), on ``u_dma/u_rd.acc_addr`` to ``acc_end``. The
whole-design figures below were taken before buffering and read low where one unbuffered net
dominates. Several units' paths were cut after the second run and were not measured again.

- unv_cmd: -1,271 ps, the allocated context's fan-out to the data part's failed flags.
- unv_xlat: -1,931 ps, a 60-load dispatch select that the unit estimate buffers (-8.7 ps
  there, on the SGL walker's position sum).
- unv_fetch: -1,054 ps, the landing RAM write address from the read tag.
- unv_cpl: -939 ps, the wait-list pop after a 129-way choice of the waiting CQ.
- unv_dma: -298 ps (estimate -88 ps), the per-tag beat index written from the R-channel tag.
- unv_pi -235 ps, unv_buf -192 ps (the request-to-bank path, which needs a registered request
  stage and a five-cycle read latency), unv_doorbell -185 ps (the clear fan-out), unv_arb
  -150 ps, unv_regs -121 ps, unv_fw -80 ps and unv_irq -62 ps.

Weaknesses
----------

Performance:

- The issue stage of unv_cmd is in order. A fused Compare waiting for earlier writes, or a
  Write waiting on a held lock entry, holds every later hardware command for up to one FTL
  write latency. With large transfers and held FTL completions the reset tests saw about one
  command completed per 1,000 cycles.
- The issue stage and the FTL command register take a command every other cycle.
- A fused Compare waits for every Write and Write Zeroes issued before it, overlapping or not,
  because the write epochs are not kept per range. Only one pair at a time can be between
  its Compare's issue and its Write's issue.
- The arbiter grants at most once every four cycles, and weighted traffic uses at most 64 of
  the 128 SQE landing places, since 64 are the admin and urgent reserve.
- A request that needs more than about seven SGL descriptors is offered with a full
  descriptor queue, and the segment generator then waits on that context's segment reads,
  so every other context's segments wait too.
- With more contexts interleaving requests than the four PRP walkers and four SGL engines
  hold, each request may reload its position and wait a full host latency for a list read.
  Not measured.
- unv_dma's segment store releases in arrival order, so a unit whose segments arrive ahead
  of an earlier-opened unit's waits behind it.
- unv_cpl keeps the base of one CQ, so completions alternating between CQs pay the two-cycle
  base read.
- A CQE waits while the write splitter holds pieces, up to 32 pieces of a 4 KiB segment at a
  128 B payload size.
- unv_dma stops issuing writes once 63 await their B response, and lowers RREADY when its
  8-beat landing FIFO is full.

Function:

- An SGL whose segments chain in a loop with no data is read for ever. The command never
  completes and holds one SGL engine until a reset.
- An Abort waits as long as the host leaves commands ahead of it in the SQ unfetched (behind
  a full CQ, for example), because the slot must see every command before the recorded tail.
- When a shutdown starts, a waiting fused first half completes with 0/0Ah even when its
  second half was already fetched but not yet delivered.
- The error log and PI errors record the command's SLBA, not the first failing LBA, because
  the failing block's index does not reach unv_cmd.
- A first FTL write beat already offered when ``quiesce`` rises is held until the FTL takes
  it, as AXI4-Stream requires, and the top-level check ``a_drain_pi_no_new_packet`` would
  flag that case.
- The read stream's settings pipeline in unv_pi assumes packets of at least one 512 B block.
  ``a_rd_packet_length`` asserts it, and the hardware does not guard it.
- unv_dma keeps at most 4 unread write-error events and drops later ones.
- After an SQE read error, the lost commands stay counted in their CQ's and SQ's busy counts
  until the next reset (CSTS.CFS is set and the controller needs a reset anyway).
- unv_buf's ready signals are combinational from the requests, an exception to the rule that
  interface outputs come from flops.
- The 20-cycle allowance for SQE reads after a CC.SHN write comes from analysis, and
  ``a_shutdown_no_new_fetch`` checks it only in tests that shut down.

Verification:

- One probe run of ``tests/cc_disable_traffic`` with a smaller load once hit the RAM
  checker's unknown address and control assertions in the command unit's context RAMs. It
  did not come back in 200 later runs in the simulator (``+per_queue`` from 1 to 48, seeds 1
  to 6, 11 to 15 and 21 to 24), and its cause is not known.
- ``tests/fused_overlap`` does not catch a missing write wait, because the FTL model applies
  writes in arrival order. The lock unit test ``cmd/lock_random`` does.
- ``tests/fused_lock_full`` does not force all four lock entries to be held, because CQ
  credit keeps four pairs from holding entries at once. It checks that no Compare is issued
  while four other pairs hold entries.
- ``tests/reset_cc_reenable`` cannot see RDY low for a single cycle, since it polls CSTS.
  The reset tests' drain figures include a few cycles of polling latency, and their
  first-cycle BAR0 and firmware reads are exact only for ``rst_n`` and FLR.
- MDTS is not specified for extended-LBA metadata, so the data tests raise MDTS to 256 KiB
  and leave that question untested. The data model does not cover Compare or Write Zeroes
  on metadata formats.
- The urgent bound of ``tests/urgent_bound_3`` varied between 37 and 107 cycles across
  design versions, against a bound of 2,731, with 16 trials a test.
- The Murphi message model was cut to 2 contexts and a 2-deep write channel, and the pipeline
  model no longer lets the host stop reading a CQ for good (see ``doc/protocol_models.rst``).
- The proofs ``fetch_tail``, ``cpl_order``, ``irq_order``, ``cmd_once``, ``cmd_once_cqe``
  and ``drain_bound`` are bounded only. ``cpl_order`` runs at 2 queues and 4 contexts, below
  the formal size, because at 3 queues it reached only depth 18 in 9 minutes.
- ``make elab`` passes with two warnings in unv_xlat, that a read of ``seq`` (5 entries) in
  ``unv_xlat_desc`` and of ``list_req`` (12 entries) in ``unv_xlat`` can pass the end of the
  array. The reads of 129-entry queue arrays with 8-bit IDs no longer warn.
- ``rtl/fetch/unv_fetch.sv`` (642 lines of logic) and ``rtl/cpl/unv_cpl.sv`` (620) are past
  the 600-line guide.
