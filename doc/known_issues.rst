Known issues
============

This is the one list of failing tests, missed targets, features not built and known
weaknesses. Each entry gives the reason, and each weakness that a user of the block would
meet gives its cost as a measured figure with the test or make target behind it, as a bound,
or as not measured. A figure that the README gives (Measured results, Synthesis, Place and
route) is referred to there and not repeated, apart from the best figure of a missed target.
A test or proof listed here is also in ``dv/tests/known_failures.txt`` or
``dv/formal/known_failures.txt``, so it runs but does not fail its target.

Failing tests and proofs
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - failure and reason
   * - ``tests/sgl_small_descriptors_cross``
     - Background reads beside two 128 KiB writes of 160 to 224 byte Data Blocks must keep 95 %
       of the CQEs they complete alone. On commit 72900ff, whose RTL is the release RTL, they
       complete 113 against 114 (99 %), 116 against 114 (101 %) and 119 against 130 (91 %) with
       seeds 1, 2 and 3 in the simulator. On commit 2f24ac1, whose testbench differs in the
       firmware model's mailbox task and in three other test files, seeds 2 and 3 gave 118
       against 114 (103 %) and 104 against 130 (80 %); why the figures moved was not looked
       into. The loss is real on every seed and lies mostly in unv_buf's bank
       conflicts. Counters on a copy of the tree before the release's output registers show the
       reads' FTL read stream moving 88.6 %, 89.3 % and 90.4 % of its beats alone (seeds 1 to
       3). The banks are busy in about 85 % of cycles, because about 28 % of the writes' landing
       words are partial and take a read and a write-back each. The FTL ingress port then waits
       about 1,000 cycles a window against about 50 alone, with ``ftl_rd_tready`` low as long,
       and unv_dma's source read port waits about 2,100 cycles against 600. Part of the rest is
       SQE reads waiting behind the writes' data on the host read channel (168 cycles from
       submission to unv_cmd against 30, seed 3). No read pause is sent. With unv_buf's source
       read port given first claim (a copy), the reads reached 98.7 % to 99.5 % of their beats
       alone, but the writes' beats moved by -12 % to +7 % and the CQE counts gave 88 % to 92 %,
       so the change was not taken. The count also moves by up to 16 commands with the window's
       position (see Verification).
   * - ``tests/sgl_segment_hold_read``
     - Passes with seeds 1 and 2 (127 against 128, 99 %, and 113 against 116, 97 %, on commit
       72900ff). With seed 3 the background reads complete 116 against 125 (92 %, against
       95 %), on that commit as on commit 2f24ac1. No throughput is lost.
       Counters on a copy of the tree before the release's output registers show the reads' FTL
       read stream moving as many beats beside the held command as alone (16,519 against 16,524,
       16,724 against 16,739 and 16,714 against 16,493 with seeds 1 to 3), and no buffer, host
       or CQE port counter changes between the windows. The shortfall is the window edge. Read
       CQEs leave in groups of up to 16, and with seed 3 a second window starting 500 cycles
       later counted 131 against the 123 alone there.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 14 34 22

   * - target
     - bound
     - best figure
     - measured by
   * - background reads beside small-descriptor writes
     - 95 % of their CQEs alone
     - 91 % with seed 3 (commit 72900ff; 80 % with seed 3 on commit 2f24ac1)
     - ``tests/sgl_small_descriptors_cross``

Features not built
------------------

- The reduced build is laid out unit by unit, from one netlist, and ``make pnr`` takes only
  the twelve units. No layout of the whole build with the top-level wiring between the units,
  or of the reset gating of the top's handshake outputs, has been run.
- Top-level tests of interrupt coalescing by threshold and time, MSI and INTx are not
  written (listed under Planned in the test plan).

Weaknesses
----------

Performance
^^^^^^^^^^^

- unv_dma takes a CQE into its ordered queue only while the segment splitter holds no data
  piece. Under a steady read stream the CQE port is held in about 80 % of cycles, a read's
  CQE waits about 1,000 of the 2,400 cycles from its submission, and CQEs leave in groups of
  up to 16. A closed-loop reader therefore sees its FTL stream run dry between groups
  (counters on a copy of the tree, ``tests/sgl_small_descriptors_cross`` alone, seeds 1 to 3).
- SQE reads share the host read channel with data reads, and the host model returns ready
  bursts in random order. Beside two 128 KiB writes of small descriptors an SQE read takes
  90 to 114 cycles against 7 alone (counters on a copy of the tree,
  ``tests/sgl_small_descriptors_cross``, seeds 1 to 3).
- A read with PI on the 512 B format meets its 12-cycle bound from FTL completion to CQE
  address with no cycle to spare (README, Measured results).
- The CQ credit follows a head doorbell 4 cycles later, one more for each lower-numbered CQ
  whose head is written in the same cycle and for each cycle a grant to the same CQ holds
  the step. The credit only ever lags low, so the cost is fetches held back. Not measured.
- unv_arb sizes a grant from counts one cycle old, which holds because grants are at least
  four cycles apart (asserted). Credits come back 2 to 3 cycles after release, which is
  conservative. ``tests/throughput_prp_many`` passes, and the cost is not measured beyond it.
- The fetch head is written a cycle late, so ``done_valid`` comes a cycle later. The urgent
  fetch still meets its bounds (README, Measured results).
- The arbiter grants at most once every four cycles, and weighted traffic uses at most 64 of
  the 128 SQE landing places, since 64 are the admin and urgent reserve.
- unv_dma's segment port has one ready for both direction queues, so a queue that fills holds
  the other direction. The room flags that keep a queue from filling do not count the two
  segments that unv_xlat's port queue can hold. The checker counts the cycles in which a
  segment waits only for that reason: 0 in every top-level test run (throughput tests
  included) and up to 9,161 in unit tests whose testbench ignores the room flags. No
  worst-case bound is derived.
- A merged landing word waits in a held register for a cycle in which no port wants its
  bank, at most 8 cycles or until the next partial write reaches stage 2. A merge is
  reported at the earliest 5 cycles after its pop, with the full words behind it in its
  bank. ``buf/buf_landing_mix`` still holds every stream at its 0.75 words a cycle (README,
  Measured results).
- The buffer reports landing words in landing order, one a cycle, so a word waiting for its
  bank holds the reports of later words on other banks, and the landing port's ready falls
  while 32 words are taken and not reported, or while any of the five landing queues is full.
  The added delay is not measured on its own.
- A full landing queue goes ahead of the other ports on its bank. The firmware window and
  the ingress PI port write only on alternate cycles while FTL ingress asks for the same
  target. A window request waited up to 69 cycles in ``buf/buf_random``.
- Partial writes to one word are done one after another, about five cycles each, so a read
  behind every port's partial writes to its word can wait some 60 cycles. ``buf/buf_race``
  allows 200.
- The read pause cap is half the read quota (8 units at the reset quota). Streaming Reads
  whose host writes lag their data count as waiting too, so pauses can cost throughput. At
  this cap every throughput test meets its target (README, Measured results). The cost of
  the pauses is not measured on its own.
- In the reduced build the cap is one unit of a read quota of two, so a held Read whose late
  packet lands takes both chunks. No top-level test runs the reduced buffer size.
- unv_cmd's wait list has 8 entries. When it is full, a command that must park waits at the
  head of the issue stage with every hardware command behind it, for up to one FTL write
  latency. How often it fills is not measured.
- The issue stage, the FTL command register and the FTL completion port each take a command
  or completion every second cycle.
- A fused Compare waits for every earlier Write and Write Zeroes that shares one of its 16
  lock buckets (32-block regions, region number mod 16), overlapping or not. A 128 KiB write
  on 512 B blocks touches up to 9 buckets. Not measured.
- A write unit leaves unv_cmd's egress order at most every third cycle.
- Each write's generator slot asks for chunks only below half the write quota in units not
  yet left (7 of 15 at full size). Two writes whose host data is late at once leave no slot
  for the writes behind. Under this rule every throughput test meets its target (README,
  Measured results). A single long write at a low quota is not measured.
- An SGL request is cut in pieces whenever its walk's descriptor queue runs dry, and each
  cut closes a joined host read or write. No throughput test makes pieces, so the cost under
  load is not measured.
- A parked SGL request keeps its engine, so while every SGL engine that a request may take
  waits on a segment read, later SGL requests wait for an engine (PRP requests go on). Not
  measured.
- A request whose context has lost its walker reloads its position and waits a host latency
  for a list or segment read. Six walkers of each kind take a new context for any request,
  and two more only for host-to-controller requests. That holds the throughput tests' load,
  with read packets alternating at random between 16 Reads (12 with SGL). More Reads
  interleaving, or more than two Writes moving data at once, is not measured.
- A walker restarted while a list or segment read of its old command is out makes its next
  read on that tag only after the stale read returns, up to one host read latency.
- At most one request of a context is parked in unv_xlat and the rest wait in the held
  store. A held list head goes back three cycles after its context's parked request leaves,
  since the store's context compare is registered, and the request port is closed in that
  cycle. Not measured on its own.
- A controller-to-host request that finds only the parking place kept for host reads free
  goes through the held store. Not measured.
- unv_dma's segment store releases in arrival order, so a unit whose segments arrive ahead of
  an earlier-opened unit's waits behind it.
- Controller-to-host joins need the next segment in unv_dma's store when a segment's last
  piece is taken, so under load extended LBA can take more than the one write a 512 B block
  that it takes idle (the throughput tests' counts are in README, Measured results), and
  every piece of a host read takes a read tag of its own.
- unv_dma stops issuing writes once 63 await their B response, and lowers RREADY when its
  8-beat landing FIFO is full.
- unv_cpl keeps the base of one CQ, so completions alternating between CQs pay a two-cycle
  base read. A completion resumed from a wait list takes two more cycles for the pick.
- The egress reference tag's upper increment is made a cycle ahead (asserted by
  ``a_reftag_upper_current``). Its effect on egress is not measured.
- unv_cmd's gate holds every completion while any list or segment read, of any context,
  waits before AR. That is three cycles a read when AR takes it at once, and longer while
  ARREADY is low or a fetch goes first. Not measured.
- A firmware transfer that does not start at the same or the next 4 KiB as the one before
  walks again from DPTR: one chain read per earlier list page under PRP, and every segment
  before the offset read again under SGL. Not measured.
- Under a steady load the write quota's chunks (15 at full size) and, with extended LBA, the
  128 read tags bound the host-to-controller data in flight: a write chunk is held from
  before its host read until its unit leaves for the FTL, and each piece of a joined host
  read holds a read tag of its own. How often either runs out under the throughput tests'
  load, and what a larger write quota through BUF_QUOTA gives, are not measured on the
  RTL of this release or of the one before.

Function
^^^^^^^^

- The block does not check FTL tags against the commands it has issued, as the interface
  specification allows. A completion or read beat for a tag with no command, which a correct
  FTL never sends, is taken as usual outside the abort: in a run that offered such a
  completion and read beat in the first cycle after a clear, the context count rose past
  1,024 and a CQE went to an unknown host address. A check needs a per-context flag in the
  command gate. Not built.
- After an SQE read error, a fused first half waiting at shutdown is completed alone from the
  64th cycle after the CC.SHN beat without waiting for SQEs fetched before the shutdown. A pair
  whose second half is still being read then gets 0/0Ah on both halves. CSTS.CFS is set, so
  a reset follows anyway. No test reaches that timing.
- A command loaded in the cycle before ``quiesce`` rises can still be offered to the FTL in
  quiesce's first cycle, one command at most.
- After a read packet of the wrong length, unv_pi's reference tag and block count for that
  context no longer match, so later packets of the context, which unv_cmd drops, may report
  errors of their own. The status does not change, since the first error wins.
- A read packet after its command's last block is ended after one block and reported as
  failed against a context whose command may have completed. No test sends one.
- A failed data read is told only to the SGL engine bound to its context. A request whose
  walk position was evicted, a PRP request waiting on its list read and a firmware transfer
  still wait for their list or segment read after the command has failed, though none of
  them starts a list or segment read after the command's CQE.
- SGL segments past the transfer are still read ahead until the command's CQE, as the
  specification allows, so an SGL longer than its transfer costs host reads.
- A firmware transfer under PRP reads only the chain entries of the list pages before its
  offset, so a bad entry under an earlier page does not fail it. Under an SGL every
  descriptor before the offset is decoded, so a bad one fails the transfer.
- A firmware transfer under a PRP list whose offset lies past XFER_TOTAL waits for list
  entries that never come and stays busy until a reset. The interface specification asks
  firmware to keep every transfer within XFER_TOTAL (Firmware registers, Firmware commands).
  No test.
- A change of a tag's pause want in the cycle the FTL takes that tag's message is seen a
  cycle later, so that resume can follow the one pause loaded in that cycle. Not measured.
- EVT_HWRITE_ERR carries only the low 32 bits of the address in EVT_DATA1. ERR_ADDR_HI holds
  the upper word, and only for the last error.
- An XFER_CTRL write that the clear drops, or rejects as stale, still sets the direction bit
  read back from XFER_CTRL while no transfer is busy.
- A firmware register write taken during one clear and held behind a read until the next
  clear begins (the master holding RREADY low for over a clear's length) is dropped by that
  clear as a post taken before it, not rejected as stale. No test.
- A host write closed because the piece it waited for was dropped can end with a beat that
  has no byte strobes (legal AXI, not run at the top level).
- After an SQE read error the lost commands stay in their CQ's and SQ's busy counts until
  the next reset (CSTS.CFS is set, so a reset is needed anyway).
- With the host AW channel stopped the controller stops taking FTL completions. The wait
  bound of a fused pair in the interface specification does not cover that.
- The 20-cycle allowance for SQE reads after a CC.SHN write comes from analysis, and
  ``a_shutdown_no_new_fetch`` checks it only in tests that shut down.
- The read pause list keeps 16 tags. A tag that reaches the cap while all 16 are in use is
  not paused until its next packet finds a free entry. No test fills the list.
- A late packet of a held tag, started by an FTL that takes the pause late, counts as one
  more waiting unit. No test holds the pause ready low for long.
- Parked commands leave the wait list lowest entry first, and held xlat requests go back
  lowest store place first. Order is kept only between overlapping commands and within a
  context.
- A landing queue that stays full keeps its target ahead of every other port, and no bound
  on how long a queued read then waits is stated. The checker's ``a_head_moves`` allows a
  free queue head 32 cycles.
- The held store adds a 1R1W RAM of one 292-bit request per buffer chunk (32 at full size)
  to unv_xlat. The ordering view of unv_buf keeps 32 bits for each of its 32 queue slots,
  most of which can never be set, and unv_cmd_wait and unv_cmd_lock each carry the same
  two-stage range compare. Area not measured.

Timing
^^^^^^

- unv_dma_bresp keeps the whole 64-bit address of each write awaiting its response (64 at
  full size) and of each of its 4 error events, so ERR_ADDR_HI can be read. That is 2,176
  flops more than a 32-bit address, and the area is not measured on its own.
- ``cqe_wr.ready`` of unv_dma is an AND of about seven of the unit's flops, two gate levels,
  kept to spare the CQE a cycle. It is the one unit ready that does not leave from a flop.
- Per-queue logic is left in three units: unv_arb compares tail against fetch head for all
  129 SQs every cycle and looks up each SQ's CQ flag out of 129, unv_cpl works out
  ``full_q`` for every CQ every cycle, and unv_irq compares tail and head of every CQ for
  INTx. Cost not measured.
- A unit's port delays are given against the clock pin of one of its own flops, which holds
  only if the top's clock tree is balanced across the units. No layout has shown it, and the
  reference pin gets no credit for the clock path it shares with the capturing flop (about
  10 ps at BC).
- The register-file views are drawn with each pin 0.5 um deep and the rails and blockage
  0.1 um behind it. The platform's register files have no layout, so this is an assumption
  about the macro, and the macro finally used must offer pins that deep or another way in.
- Hold is repaired with the 50 ps clock uncertainty of setup. The flow's repair after the
  clock tree can stop at its buffer cap, so ``syn/hold_repair.tcl`` repairs again with the
  cap at half of the cells.

Verification
^^^^^^^^^^^^

- One run of ``tests/cc_disable_traffic`` with a smaller load hit the RAM checker's unknown
  address and control assertions in the command unit's context RAMs. It did not come back
  in 200 later runs in the simulator, in 26 runs from a random two-state start or in 39
  Verilator runs from random values, and its cause is not known. Verilator has no unknown
  value, so only the simulator's four-state runs can show it.
- The check that no word is read before its write is in the RAM (``unv_landed_chk``) runs
  only at the top level and leaves out the firmware window. For PI words it checks only the
  merging part, so a PI read ahead of its own tuple's write is caught only by the tests'
  data checks.
- The buffer's report timing is checked only as never more writes reported than taken and
  every write reported once traffic stops.
- The PI segment of a 4 KiB block asks unv_dma_rel for one piece of its chunk. It waits for
  the tuple, which comes with the block's last piece, only because every data and Bit Bucket
  segment of its unit is stored ahead of it and waits for the pieces under its bytes. No
  checker asserts this. ``tests/sgl_bucket_pi_4k`` checks from the testbench that every PI
  segment of its 4 KiB reads leaves with all eight pieces to wait for, and checks the tuples
  at the host, including units whose data all go to Bit Buckets. No test puts a Bit Bucket
  in a metadata SGL.
- The one-CQE checks (proofs ``fetch_deliver``, ``cmd_request``, ``cpl_cqe`` and
  ``cpl_cqe_wait``, and ``a_cqe_for_fetched``) catch a second CQE and one without a
  command, not one that never comes, which is left to the testbench's end-of-test check.
  The proofs are bounded (24, 22, 13 and 20 cycles) and compose only over their shortest
  depth, in which the whole controller fetches no command. No proof runs the four units
  together. ``cmd_request`` runs only commands without data, with SGL and PI off.
- ``fetch_tail``, ``cpl_order``, ``irq_order_cpl`` and ``drain_bound`` are bounded too.
  ``cpl_order`` and ``irq_order_cpl`` hold for 14 cycles from reset, so the chain behind "no
  MSI-X write before its CQE" holds for 14 cycles, with the clear held low and no data
  traffic in the host DMA part. The inductions of ``irq_order_irq`` and ``irq_order_dma`` read
  14 internal signals of unv_dma and 24 of unv_irq.
- ``cpl_cqe`` does not reach a request's CQE after its wait list hands it back (cycle 17).
  ``cpl_cqe_wait`` does, with every request on one CQ and no stalled base or interrupt port,
  so wait lists of several CQs at once are in no proof.
- The cover runs of ``fetch_tail``, ``drain_issue`` and ``cmd_request`` narrow the
  environment (``cover_param=``), so they show that a behaviour is reachable, not that it is
  reached under every stall the proof allows.
- The Murphi message model has 2 contexts and a 2-deep write channel, and the pipeline model
  keeps a one-cycle doorbell path. The four-cycle path is checked in the doorbell model on
  its own.
- The proofs of ``drain_issue`` and ``irq_order_dma`` hold ``more`` low on the segment port,
  so no proof covers requests in pieces.
- When ``fetch_deliver`` fails under abc bmc3, the counterexample's conversion stops with an
  assertion error in ``yosys-witness`` and the run ends in ERROR without a trace. It still
  fails, and smtbmc gives the trace.
- ``a_message_after_cqe`` counts messages and CQEs over all vectors together, so a message
  that passes its own vector's CQE while other vectors' CQEs are ahead is not caught in
  simulation. The formal split counts per vector.
- The doorbell unit's CQ head forwards cannot be reached from BAR0, so only the doorbell
  model and ``tests/formal_cq_head_forward`` exercise them.
- unv_dma holds BREADY low only when four write-error events wait, which only
  ``dma/dma_evt_slow`` reaches.
- The command unit testbench ties ``ftl_rd_pause_ready`` high. ``cmd/pause_order`` drives
  the pause unit alone in directed cases only, so under random traffic it is checked only by
  the top-level tests and their checker.
- No checker follows a list or segment read from its grant to AR against its command's CQE
  address. The rule rests on the command, translation and DMA checkers together and on the
  host model's check, and the ``cmd_request`` proof ties ``list_wait`` low.
- The fused first-half drop at shutdown waits for fetch's pending SQEs. Only the pair bench
  checks that wait, and no copy of the tree without it has been run against the tests.
- In the four-state simulator a firmware register without reset reads zero through the
  firmware bus model, so only ``tests/fw_reset_random_start``, ``tests/fw_reset_all`` and
  the Verilator runs can show a missing reset.
- The test runner fails a run on any line matching ``%Error``, ``%Fatal``, ``ERROR``,
  ``Error:`` or ``Assertion failed``, so a test message holding such a word fails the run.
- No top-level test runs the reduced build (64 contexts). The translation unit bench runs 16
  contexts, and no SGL unit test sends firmware transfer offsets.
- ``tests/fused_lock_full`` and ``fused_lock_shared`` see the lock entries only through FTL
  issue order, and ``tests/fused_overlap`` cannot catch a missing write wait, because lock
  entries keep its pairs apart.
- ``tests/park_rate`` and ``park_hol`` take "the same rate" as 90 % and 95 % of the
  background commands completed alone, our reading of the requirement, and compare counts
  in 20,000-cycle windows whose edges move the figure by a few commands.
- ``tests/reset_cc_reenable`` polls CSTS, so it cannot see RDY low for a single cycle. The
  reset tests' drain figures include a few cycles of polling.
- ``tests/sgl_small_descriptors_cross`` and the ``sgl_segment_hold`` tests count CQEs in
  20,000-cycle windows. Read CQEs leave in groups of up to 16, so moving a window by 250 to
  750 cycles changed a count by up to 16 (12 %) in runs with seeds 1 to 3, more than the
  5 % the tests allow. The alone window starts 3,000 cycles after the load, about one
  command's latency, so it can also hold CQEs of the warm-up. In a copy of the tree whose
  unv_buf gives the source read port first claim, ``tests/sgl_segment_hold_read`` failed
  with all three seeds (87 % to 91 %) while its reads' FTL stream moved more beats beside
  the held command than alone.
- The throughput tests' request counts have window-edge effects of a few requests, and
  ``tests/join_reads`` counts against the strict fewest writes.
- MDTS is not specified for extended-LBA metadata, so the data tests raise it to 256 KiB.
  The data model does not cover Compare or Write Zeroes on metadata formats.
- ``tests/sgl_stale_segment`` places its third segment at the start of a 4 KiB unit and
  lets the host answer reads of different IDs out of order. A read error in a unit whose
  segment read is held ends its command only after that read returns, and no test measures
  that case.
- The translation unit testbenches alone did not catch a generator taking another engine's
  descriptor pops. ``a_one_owner`` fails on it.
- No test covers a weight written while class credits are partly used, an SQ passed over
  without moving its class's position, or the largest queues wrapping. A CQ create while
  CC.IOSQES is 5 is taken without the QCFG_STATUS error that the specification asks for at
  any create.
- The cover points are observed at the top's ports, and line and branch points are merged
  over instances, so a point hit in one instance counts for all.
- Some tests' own tasks count host handshakes after a wait on the edge rather than from a
  sample at the edge, which is right only if the task runs before the flops update. Not
  checked under Verilator. Verilator 5.052 also gives a ``join_none`` process its own copy
  of a task local, so a flag read by a forked loop lives in the module.
- The unit equivalence check holds the other eleven units as black boxes, with registers
  free. For unv_irq an x of the RTL may take any value, so its two 9-entry RAMs are
  unchecked past the ninth entry.
- ``make gates`` covers 25 handshake, interrupt and reset outputs, not data, IDs, ``last``
  or responses.

Flow
^^^^

- The unit layouts check each unit's ports against its budgets in ``syn/unv_top.sdc``, with
  the reference clock pin of one of its own flops. The top-level paths between the units
  are not timed by any run.
- The report of paths that enter a unit and leave it without a register (``make
  pnr-synth``) gives one line an endpoint, the worst such path to it, so it shows whether a
  unit has such a path but not every path.
- ``make synth`` builds the full size for 80 % of the period with limits on fan-out and slew,
  which took 12 % more cells than the build for the period on the RTL of release 1.0.2, while
  the reduced build for layout is built for the period and leaves buffering and sizing to the
  flow. The two netlists are therefore built under different settings, and no layout of the
  full size has been run.
- unv_xlat meets the synthesis margin by 3.1 ps (README, Synthesis). A unit's whole-design
  figure has moved by as much as 96 ps between synthesis runs in which only other units' RTL
  changed, so a change anywhere in the RTL can bring a miss back, and ``make synth`` then
  fails.
- Synthesis of the reduced build is repeatable for the same RTL (two runs gave the same
  netlist), but a change in one unit changes the netlists of units whose RTL did not
  change, so every unit is laid out again from the release netlist.
- CI runs over the half-hour aim on a machine of 8 cores (README, Using it, gives its
  times). The time is set by the Verilator coverage runs at ``-O0``. An ``-O1`` build was too
  slow to compile, and any change to a test group's list of names rebuilds every group.
