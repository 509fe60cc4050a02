Known issues
============

This is the one list of failing tests, missed targets, features not built and weaknesses we
know of. Each line gives the reason. A test or proof listed here is also in
``dv/tests/known_failures.txt`` or ``dv/formal/known_failures.txt``, so it runs but does not
fail its target.

Failing tests and proofs
------------------------

No test in ``make test`` is a known failure in the simulator or in Verilator. The proofs
below are listed in ``dv/formal/known_failures.txt``. Every proof now also runs its covers
after it passes, and an unreached cover fails it.

- Proof ``cpl_order`` is undecided: smtbmc with bitwuzla timed out at 1,803 s at depth 20,
  abc bmc3 reached step 12 in 43 s with each step about four times the last, and abc pdr
  reached frame 9 in 63 s. It timed out since the completion unit was split into its credit,
  wait-list, write and main parts.
- Proof ``irq_after_beat`` checks the plan's stricter wording (an interrupt address only
  after its CQE's data beat). The specification requires the write order of one AXI ID,
  which proof ``irq_order`` shows, and the interrupt address may leave while the CQE's data
  beat is stalled.
- Proof ``drain_issue`` passes by induction, but its covers ``c_write_before`` and
  ``c_window`` are unreached within 20 steps of reset, so the run does not show a DMA write
  near the fall of CC.EN.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 15 20 25

   * - target
     - bound
     - best figure
     - measured by
   * - 10 % of the clock period left as margin on every unit's worst path after synthesis
     - 0 ps with the margin held back
     - unv_regs and unv_irq meet it; the other ten units miss on the whole-design figure by
       71 to 393 ps, and unv_dma by 188 ps on its own estimate (table in the README)
     - ``make synth``
   * - CI within about ten minutes
     - 10 minutes
     - about an hour on 8 cores
     - ``.ci/run``

- Timing, after three rounds of cuts. The worst whole-design paths start at unv_dma's buffer
  read request (``u_dma/u_wr.src_rd.req_addr``) and pass through unv_buf's port arbitration
  to its RAM address (-317 ps) and, by the combinational ready of each buffer port, into the
  PI egress tag queue (-317 ps), the firmware bus state (-88 ps) and the DMA's own read queue
  (-393 ps). Registering the buffer's requests costs a cycle of read latency, and the idle
  4 KiB read on the 512 B PI format is at its 12-cycle bound today. unv_dma's own estimate
  is -188 ps, from its landing FIFO's read pointer to the per-tag beat index. The others:
  unv_arb -169 ps (weight credits from the last group), unv_xlat -160 ps (a walker's response
  lane to its error page), unv_fetch -141 ps (the tag free flags to the landing count),
  unv_cmd -138 ps (a fused half's SQ ID to the injection choice), unv_cpl -133 ps (the fetch
  grant's fan-out to the 129 SQ busy counters), unv_doorbell -71 ps (the queue ID to the SQ
  tail flops). The synthesis tool does not resize gates after synthesis, so these figures
  read lower than a repaired layout would.
- CI takes about an hour on 8 cores, against the aim of ten minutes, after two attempts (the
  runner starts the longest runs first and cuts flooded logs, and an ``-O1`` build of the
  top-level testbench was abandoned after one compile job ran for 16 CPU minutes). The
  top-level Verilator build takes about 25 minutes, because every test task is inlined into
  one coroutine of 69 MB of C++, and Verilator refuses non-inlined tasks that reach the
  testbench's objects.
- ``tests/urgent_bound_0``, ``_1`` and ``_3`` and the builds without a feature
  (``sgl_off``, ``pi_off``, ``wrr_disabled``) run in the simulator only. ``urgent_bound_0``
  passed in Verilator in 1,509 s (303,987 cycles, seed 1, on a loaded machine), close to the
  runner's 30-minute limit, and ``_1`` and ``_3`` run longer. Each build without a feature is
  one more top-level Verilator build of about 25 minutes and 3.5 GB, and four such compiles
  at once ran out of memory. ``tests/urgent_bound``, which measures the same bound with 32
  SQs, runs in both.

Features not built
------------------

- Firmware transfers (``XFER_CTRL``) walk the command's pointers as PRP. An I/O command with
  PSDT 01b or 10b handed to firmware would move its data to the wrong addresses.
- Coverage measurement and the full mutant run (``make mutants``) have not been run.
- ``make pnr`` has run only on a scratch design, where 960 router DRC violations stayed at the
  pins of the 1R1W register-file macros. Its checks do not yet look for unrouted nets or give
  the slack of each corner separately.

Weaknesses
----------

Performance:

- The issue stage of unv_cmd is in order. A fused Compare waiting for earlier writes, or a
  Write waiting on a held lock entry, holds every later hardware command for up to one FTL
  write latency. With large transfers and held FTL completions the reset tests saw about one
  command completed per 1,000 cycles.
- The issue stage and the FTL command register take a command every other cycle.
- A fused Compare waits for every Write and Write Zeroes issued before it that shares one of
  16 lock buckets with it (32-block LBA regions, region number mod 16). It therefore also
  waits for writes that do not overlap it but lie in the same regions, in regions a multiple
  of 512 blocks away, in another namespace, or span 16 regions or more. At 512 B blocks a
  128 KiB write touches up to 9 buckets. Only one pair at a time can be between its Compare's
  issue and its Write's issue.
- The arbiter grants at most once every four cycles, and weighted traffic uses at most 64 of
  the 128 SQE landing places, since 64 are the admin and urgent reserve.
- A request that needs more than about seven SGL descriptors is offered with a full
  descriptor queue, and the segment generator then waits on that context's segment reads,
  so every other context's segments wait too.
- With more contexts interleaving requests than the four PRP walkers and four SGL engines
  hold, each request may reload its position and wait a full host latency for a list read.
  Not measured.
- A request reaches its xlat walker a cycle after the choice, because the dispatch is
  registered.
- unv_dma's segment store releases in arrival order, so a unit whose segments arrive ahead
  of an earlier-opened unit's waits behind it.
- Controller-to-host joins need the next segment to be in unv_dma's store when a segment's
  last piece is taken, so under the throughput load extended LBA takes 1.13 writes a 512 B
  block against 1.00 idle. The write side reads the buffer word shared by two pieces twice,
  and spends a cycle on each partial beat it hands to the next piece.
- In extended LBA every piece of a host read takes a read tag of its own (2.7 tags a read).
- unv_cpl keeps the base of one CQ, so completions alternating between CQs pay the two-cycle
  base read. A completion resumed from a CQ's wait list takes two more cycles since the pick
  was split over two stages, and a CQ whose list head was written in the two cycles before
  waits for the next pick.
- A write unit leaves unv_cmd's egress order at most every third cycle.
- unv_dma stops issuing writes once 63 await their B response, and lowers RREADY when its
  8-beat landing FIFO is full.
- A full landing queue in unv_buf goes ahead of the other ports on its bank, so landing
  aimed at one bank for a long time would hold that bank's other ports back. On a target
  where both can write, the firmware window (data banks) or the ingress PI port (PI store)
  writes only on alternate cycles while FTL ingress asks for the same target. In
  ``buf/buf_random`` a window request waited up to 69 cycles.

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
- A host write closed because the piece it waited for was dropped after a failed check can
  end with a beat that has no byte strobes (legal AXI, not run at the top level).
- After an SQE read error, the lost commands stay counted in their CQ's and SQ's busy counts
  until the next reset (CSTS.CFS is set and the controller needs a reset anyway).
- unv_buf's ready signals, except the landing port's, are combinational from the requests,
  an exception to the rule that interface outputs come from flops. At the top they set the
  worst timing paths (see Missed targets).
- With the host AW channel stopped, the controller stops taking FTL completions. The wait
  bound of a fused pair in the interface specification does not cover a stalled completion
  path.
- The 20-cycle allowance for SQE reads after a CC.SHN write comes from analysis, and
  ``a_shutdown_no_new_fetch`` checks it only in tests that shut down.

Verification:

- The one-CQE checks (proof ``cmd_cqe`` and the assertion ``a_cqe_for_fetched``) catch a
  second CQE and a CQE without a command, but not a CQE that never comes. ``a_cqe_in_time``
  allows 1,000,000 cycles, longer than every test's watchdog, so it cannot fire in the suite.
  On a copy with a deliberate dropped CQE, only the testbench and ``a_cqe_next_slot`` caught
  it.
- Proof ``cmd_cqe`` (real arbiter, fetch, command and completion units) runs against a prompt
  host and FTL, with zero SQE payload past dword 1 and a fixed arbitration burst, at 2 I/O
  queues and 4 contexts, and checks CQEs in cycles 34 to 39 only. Proof ``cmd_once`` (depth
  30) reaches no FTL command and no CQE.
- The proofs ``fetch_tail``, ``cpl_order``, ``irq_order``, ``cmd_once``, ``cmd_once_cqe``,
  ``cmd_cqe`` and ``drain_bound`` are bounded only. ``cpl_order`` runs at 2 queues and 4
  contexts, below the formal size.
- ``tests/fused_lock_full`` fills the four lock entries only with pairs in different lock
  buckets, and does not test a full table with pairs that share buckets. No test aborts a
  fused Compare while it drains, the case that makes the lock take wait until the epochs it
  reuses are empty; only the lock checker's assertion covers it.
- ``tests/fused_overlap`` does not catch a missing write wait, because the FTL model applies
  writes in arrival order. The lock unit test ``cmd/lock_random`` does.
- One probe run of ``tests/cc_disable_traffic`` with a smaller load once hit the RAM
  checker's unknown address and control assertions in the command unit's context RAMs. It
  did not come back in 200 later runs in the simulator (``+per_queue`` from 1 to 48, seeds 1
  to 6, 11 to 15 and 21 to 24), and its cause is not known.
- ``tests/reset_cc_reenable`` cannot see RDY low for a single cycle, since it polls CSTS.
  The reset tests' drain figures include a few cycles of polling latency, and their
  first-cycle BAR0 and firmware reads are exact only for ``rst_n`` and FLR.
- MDTS is not specified for extended-LBA metadata, so the data tests raise MDTS to 256 KiB
  and leave that question untested. The data model does not cover Compare or Write Zeroes
  on metadata formats.
- The throughput tests' request counts have window-edge effects of a few requests, and
  ``tests/join_reads`` counts against the strict fewest writes (a write may cross a
  max-payload boundary).
- The urgent bound of ``tests/urgent_bound_3`` varied between 37 and 107 cycles across
  design versions, against a bound of 2,731, with 16 trials a test.
- The Murphi message model was cut to 2 contexts and a 2-deep write channel, and the pipeline
  model no longer lets the host stop reading a CQ for good. The doorbell path is now four
  cycles with a forward of a CQ head still in its write stage, which the pipeline model does
  not hold, and the models were not run again after that change (see
  ``doc/protocol_models.rst``).
- Verilator 5.052 gives a ``join_none`` process its own copy of a task local that the
  process only reads, so a testbench flag read by a forked loop must live in the module.
- The three throughput tests and ``tests/fused_lock_full`` left the known failures on
  simulator runs. Their Verilator runs are first made by ``make test`` in CI.
