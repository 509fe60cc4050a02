Known issues
============

This is the one list of failing tests, missed targets, features not built and weaknesses we
know of. Each line gives the reason. A test or proof listed here is also in
``dv/tests/known_failures.txt`` or ``dv/formal/known_failures.txt``, so it runs but does not
fail its target.

Failing tests and proofs
------------------------

- ``tests/sgl_small_descriptors_cross`` is listed. Background reads beside two 128 KiB
  writes at a time with Data Blocks of 160 to 224 bytes, none held, must complete 95 % of
  the CQEs they complete alone. With write units leaving oldest landed first, each Write held
  to half of the write quota, the translation unit's held store and read pauses, it
  completed 111 CQEs against 114 (97 %) with seed 1 in the simulator, 108 (94 %) with seed 2 and 103 against 130 (79 %) with seed
  3. Before
  those changes it completed 89 (78 %). What the reads meet beside the writes is the staging
  buffer: in a probe run before the read pauses, over 10,000 cycles inside the window, the
  buffer refused the FTL read stream's landing words in 891 cycles and unv_dma's buffer
  reads for host writes in 1,385 cycles, against 20 and 291 alone, while the writes landed
  8,446 words from the host (2,420 of them partial, since the Data Blocks do not end on
  32-byte boundaries). Whether the partial landing words or the banks' total load hold the
  reads back was not separated.

- ``tests/sgl_segment_hold_read`` is listed. It passes with seeds 1 and 2 in the simulator
  (126 against 128 and 114 against 115 background CQEs), but with seed 3 the background
  reads completed 116 against 123 (94 %, against 95 %). Which of the held Read's pauses or
  the buffer load costs the last percent was not looked into.

The held-segment tests (``tests/sgl_segment_hold_read``, ``_write``, ``_read_few``,
``_write_few`` and ``_cross``) pass with seed 1: in the simulator with seed 1 the background
commands completed 126, 144, 115, 144 and 128 CQEs beside the held command against 128,
144, 115, 144 and 114 alone. Three changes took them there: unv_xlat holds a waiting
context's later requests in a store of their own, so its request port no longer stops;
unv_cmd hands write units to the FTL oldest landed first and holds each Write to half of
the write quota; and a Read with half of the read quota in units waiting for their host
writes is paused at the FTL.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 14 30 22

   * - target
     - bound
     - best figure
     - measured by
   * - whole-design slack against the bare 1,667 ps clock, every unit
     - 0 ps
     - unv_dma -75 ps and unv_fetch -9 ps in the last run, on the RTL as it stands (the run
       before, on the RTL before the landing reports, the held store, the write order and
       the read pauses: unv_fetch -40 ps and every other unit met it)
     - ``make synth``
   * - 10 % of the clock period left as margin on every unit's worst path after synthesis
     - 0 ps with the margin held back
     - unv_regs, unv_doorbell, unv_arb, unv_irq and unv_fw meet it; the other seven miss by
       26 to 242 ps on the whole-design figure in the last run (table in the README)
     - ``make synth``
   * - CI within about half an hour on 8 cores
     - 30 minutes
     - 39 minutes (2,351 s) in the CI run of an earlier landing attempt, 66 minutes
       (3,972 s) in the last run here on a machine that a synthesis run and a layout
       shared; set by the Verilator coverage runs
     - ``.ci/run``
   * - worst setup and hold slack at WC and at BC, each unit laid out
     - 0 ps
     - unv_dma: setup -184.1 ps at WC and hold -28.1 ps at BC in the first layout, both
       from ``seg.dir`` to ``seg.ready``, and setup -56.2 ps at WC in the second (``ctrl.clear``
       to ``fetch_rd.req_ready``), the other three met. unv_pi: hold -8.9 ps at BC in the second layout, setup
       -20.5 ps at WC in the third, both from ``ctrl.clear`` to ``egr_pi_rd.req_valid``.
       unv_fw: hold -0.5 ps at BC in the third layout, -5.3 ps in the fourth (``ctrl.clear``
       to ``mbox.ready``), the other three met in both. unv_cmd (second layout): setup
       -30.6 ps at WC, the other three met. unv_xlat (one layout): setup -145.0 ps at WC and
       -97.8 ps at BC, hold -0.9 ps at WC and -24.8 ps at BC, all four on one path. The seven
       other units laid out meet all four (table in the README)
     - ``make pnr UNIT=unv_dma`` (and ``unv_pi``, ``unv_fw``, ``unv_cmd``, ``unv_xlat``)

- Timing, after eight rounds of cuts. The last two rounds folded fetch's queue limits into
  its stage 2 and found a burst that reaches the queue's end by an equal compare, wrote the
  command gate's sent flags a cycle late, worked out the DMA read splitter's values after a
  piece for each of its four length sources before the pick (``unv_dma_rd_piece``), stepped
  the write splitter's new-burst room in a register, counted a PRP walker's pages left with
  one subtraction and summed a descriptor pair's lengths on 29 bits. The last ``make synth``
  ran on the RTL of commit 81e0787, the RTL as it stands, and gives these worst whole-design
  paths with the margin held back (add 167 ps for the bare clock):

  - unv_dma -242 ps, the read splitter's host address (``u_rd.cur_haddr``) to the open read's
    cut budget (``u_rd.acc_cut``), the same path as the run before (-147 ps). A new read's
    cut budget equals its budget, so the difference could come from two registers; that cut
    is not made. The run before came ahead of the buffer's write reports, which added logic
    to the read and write sides.
  - unv_fetch -176 ps, the context credit count to the delivery's tag table. The runs before
    put its worst paths between -172 ps and -207 ps on RTL that differed in other units, so
    the unit's paths sit within some 40 ps of each other and move with the rest of the
    design. Writing the fetch head a cycle late, with the delivery's done a cycle later too,
    is the next cut.
  - unv_xlat -125 ps, a parked request's fields (``u_dispatch.parked``) to the held store's
    list heads (``u_dispatch.held_head``), which compare the parked contexts with every held
    one.
  - unv_cpl -105 ps, a CQ tail to the credit unit's free count (``u_credit.free_q``).
  - unv_buf -94 ps, a port queue's empty flag to the registered readies (``ready_q``).
  - unv_pi -63 ps, a block's reference tag increment in the egress stage.
  - unv_cmd -26 ps, the write order's head context (``u_data.head_ctx``) to the new egress
    order's chain flags (``u_order.behind``).

  In a synthesis of unv_dma and unv_xlat alone (the other units as black boxes, on earlier
  RTL), unv_dma's next paths were the landing head's piece to its link (-155 ps) and the
  write splitter's segment end from unv_dma_rel's store read pointer (-146 ps), and
  unv_xlat's an SGL walk's skip position and gap (-234 ps, as one chain of adder cells) and
  a segment generator's high address (-215 ps). These figures do not compare with the
  whole-design ones.

  The synthesis tool does not resize gates after synthesis, so these figures read lower than
  a repaired layout would. A second run on the same RTL gave the same figures, so they move
  with the RTL alone, but a change in one unit can move another by far more than tens of
  picoseconds: a run whose RTL differed from another only in unv_fetch gave unv_fw -70 ps
  instead of 27 ps and unv_doorbell 53 ps instead of -4 ps. Synthesis sizes each unit against
  its own estimate and spends what that leaves on area, while on most units the whole-design
  figure reads far below that estimate, so a cut on one path can be given back on others.
- The buffer's write reports and landing-order queue, unv_pi's landing queue and unv_dma's
  read gate on landed pieces came after the last ``make synth`` and have not been
  synthesized. The longest new paths are the landing count lookup by the buffer-read queue's
  head chunk into that queue's load, and the buffer's report count through unv_pi's report
  compare into its landing strobe, which starts at another unit's flop.
- Layout of the register files. With the platform's views, whose M4 pins are 24 nm squares
  with the supply rails and the M4 blockage close behind them, unv_fetch kept router
  violations at the pins of its eight fakeregfile_128x64 macros in two attempts: 908 after
  9 iterations with each macro moved onto the M4 and M5 track grid, and 8,028 after 12 with
  the free strip before the blockage also blocked. The third attempt draws each pin 0.5 um
  into the macro, with the rails and blockage 0.1 um behind it, and unv_fetch, unv_cpl and
  unv_pi route with no violation. The platform's register files have no layout, so this view is
  an assumption about the macro: the register file that is finally used must offer pins that
  deep or another way in.
- Timing of unv_pi, in three layouts. In the second (commit ab710b5) the worst hold path at BC
  ran from the input ``ctrl.clear`` through the gate of ``egr_pi_rd.req_valid`` to that output,
  -8.9 ps, with 12.5 ps of setup slack at WC. Hold repair after the clock tree had stopped at
  its buffer cap (9,427 buffers). The cap is the repair's ``-max_buffer_percent``, a fifth of
  the cells by default, and the flow passes no value for it. In the third layout (commit
  5849f3d, netlist of c4fe8f4) the repair after the clock tree stopped at the cap again (9,442
  buffers, 10,830 ends short of hold, -35.0 ps at BC after it). The second hold repair of
  ``syn/hold_repair.tcl``, with the cap at half of the cells, then added 7,511 buffers and met
  the 5 ps margin (5.6 ps at BC) with no change to the worst setup slack. The routed layout
  meets hold at both corners (2.1 ps at BC) but misses setup at WC on the same path, -20.5 ps
  from ``ctrl.clear`` to ``egr_pi_rd.req_valid``, which has 9.3 ps of hold slack at BC.
  ``egr_rd.req_valid`` (-4.5 ps) and ``egr.ready`` (-3.9 ps) miss setup at WC from
  ``ctrl.clear`` as well. Setup repair did not close the path after the clock tree (-50.1 ps) or
  after global routing (-37.3 ps). The path passes through the unit, a fifth of the period
  before its input and two thirds after its output, so setup leaves it about 172 ps at WC less
  the 21 ps that the reference pin's clock path costs, and hold asks for 45 ps at BC plus that
  pin's early and late difference there. The two layouts missed on either side of that window.
  The first layout, with a third of the period on every input, also missed setup at WC by 156 ps
  from ``ctrl.ftl_discard`` to ``ftl_rd_tready``, which the sequencer's and the top's budgets
  since resolved.
- Timing of unv_dma, in two layouts. The first (commit c4fe8f4, 186,181 cells, 0 router
  violations, proved equal to its RTL) missed on a path through the unit. The segment port's
  ready picked the full flag of the direction that
  the offered segment names, so the input ``seg.dir`` reaches the output ``seg.ready`` through
  two gates. The unit budgets give that path no time (a third of the period before the input and
  two thirds after the output), and it misses setup by 184.1 ps at WC and 118.5 ps at BC and
  hold by 28.1 ps at BC and 1.6 ps at WC. No layout setting can close it. The readies
  ``irq_wr.ready`` (-33.9 ps), ``cqe_wr.ready`` (-31.1 ps), ``fetch_rd.req_ready`` (-8.1 ps) and
  ``list_rd.req_ready`` (-7.6 ps) miss setup at WC from the input ``ctrl.clear``, which unv_dma
  also uses to gate them. At BC 39 registers miss hold by up to 4.3 ps, most of them in the
  write splitter's data FIFO (``u_wr.u_data.mem``): the repair after global routing had left no
  end but ``seg.ready`` below zero, and the routed wires took the rest. Hold repair after the
  clock tree stopped at its cap (29,793 buffers, with 32,150 ends short at its start), and the
  repair after global routing added 14,062 more. The run came before the second hold repair.
  The segment port's ready now comes from a register that covers both direction queues
  (commit 7e16874), so a queue that fills holds both directions until it takes a segment out.
  The second layout (``make pnr UNIT=unv_dma``, commit 8085d63, 191,203 cells, 0 router
  violations, proved equal to its RTL, with the second hold repair) meets hold at both corners
  (1.6 ps at BC) and setup at BC, and misses setup at WC by 56.2 ps from the input
  ``ctrl.clear`` to the output ``fetch_rd.req_ready``, a path through the unit that only the
  sequencer's budget of a fifth covers. The readies that unv_dma gates with the clear must stay
  low in the clear's first cycle, since no port accepts a transfer while the logic behind it is
  cleared, so the cut needs the clear a cycle ahead from the sequencer. That was not made.
- Timing of unv_cmd, in two layouts (``make pnr UNIT=unv_cmd``). In the first (commit
  ab710b5, 174,298 cells) the worst setup path at WC ran from the input
  ``xdone.issued_drained`` to the read register of the command gate's identity RAM (-51.7
  ps), and the worst hold path at BC from the input ``sqe.entry[95]`` to the decode stage's
  SQE FIFO (-4.1 ps, hold repaired to 5 ps). The gate now reads its status and identity
  tables from its first stage's context register, and hold is repaired to 15 ps on this unit.
  The second layout (commit 3bbb49d, 185,895 cells) meets hold at both corners (5.7 ps at BC)
  and setup at BC, and misses setup at WC by 30.6 ps, from the input ``ctrl.clear`` to the
  output ``sqe.ready``. The decode stage gates that ready with the clear, which leaves the
  path about 150 ps between the sequencer's budget of a fifth and the third within which an
  output must leave. The next worst setup path at WC, -0.2 ps, runs from
  ``xdone.issued_drained`` through unv_cmd_data's query of the event's context and the gate's
  open decision to stage one's valid flop. Every other endpoint meets setup. Hold repair
  after the clock tree stopped at its buffer limit (27,221 buffers) 5.9 ps short, and the
  repair after global routing (27,719 more buffers) finished it.
- Timing of unv_xlat, in its one layout (``make pnr UNIT=unv_xlat``, commit c4fe8f4, 237,311
  cells, 0 router violations). Every miss is on one path, from the input ``xreq.dir`` to the
  output ``xreq.ready``: setup -145.0 ps at WC and -97.8 ps at BC, hold -0.9 ps at WC and
  -24.8 ps at BC. The dispatch stage picks the parking limit for the ready by the request's
  direction, so the ready does not come from a flop, and the unit budgets give a path through
  the unit no setup time. Its hold needs 24.8 ps more delay at BC, which would add to the
  setup miss, so repair left it. Every other endpoint meets both (next worst setup 0.8 ps at
  WC at the output ``seg.ctx[9]``, next worst hold 5.1 ps at BC). The ready now comes from
  registers (commit bb39ffb): a controller-to-host request that finds only the place kept for
  host reads goes to the held store and comes back once a lower place frees. No second layout
  was run on it.
- Timing of unv_fw, in four layouts. In the first two the worst setup path ran from the input
  ``dma_evt.valid`` through the event queue's round robin to the output ``fetch_evt.ready``
  (best -327.6 ps at WC), a path through the unit that the unit budgets give no time. Each event
  source now hands its event to a register of its own. The second layout of that RTL showed the
  next such path, from the input ``ctrl.asq`` to the output ``qcfg.base`` (-211.4 ps), and the
  admin queue registers are now copied at the load pulse. The third layout, on commit 7e536fc,
  meets setup at both corners (21.9 ps at WC) and hold at WC, and misses hold at BC by 0.5 ps,
  where hold repair stopped at its buffer limit. The fourth layout (commit 5849f3d, netlist of
  c4fe8f4) reached that limit after the clock tree again (7,487 buffers, -15.6 ps at BC after
  it), and the second hold repair added 6,360 buffers and ended at 2.7 ps at BC. After global
  routing one end missed hold, the output ``mbox.ready``, which the input ``ctrl.clear`` reaches
  through one gate. The repair there would have taken setup slack that setup repair could not
  win back, so it left the end at -7.4 ps. The routed layout misses hold at BC on that path by
  5.3 ps and meets setup on it by 27.7 ps at WC (its worst setup path), with the other three
  slacks met. The reference pin's early and late clock at BC differ by 14 ps on that path. The
  third layout stays the best figure.
- CI on a clean clone with an empty HOME took 2,833 s on the 8-core machine in a run on an
  earlier version of the design, which a synthesis run (two threads, for the first 30 minutes) and a few short test runs shared:
  lint 49 s and elab 4 s, then the Verilator coverage builds and runs (2,613 s, six at once)
  beside the simulator's runs (two at once, 2,548 s), with the proofs (three at once) beside
  both, then the mutants (158 s). The coverage runs set the time: 27 builds (11 of them
  top-level groups at two compile jobs each, 205 s to 373 s a group) and 200 runs at ``-O0``
  with coverage, 10,745 s of runs in all, of which ``cc_disable_traffic``,
  ``cc_disable_1000``, ``sgl_128k``, the urgent bound and throughput tests take several
  minutes each. The CI run of an earlier landing attempt, on the design before this round,
  took 2,351 s. The last ``.ci/run`` here, on the design as it stands, took 3,972 s on a
  machine that a synthesis run and a layout shared (load average about 20 to 27), with the
  coverage runs (3,593 s) setting the time again. Two attempts at the half hour were made (the test groups in separate
  Verilator builds, then the testbench's Verilator hot spots), and the 200 Verilator runs
  with coverage at ``-O0`` still set the time.
- ``make coverage`` in the last ``.ci/run`` here, on the design as it stands, gave 98.4 % of
  lines and 98.2 % of branches for the design, every unit at 90 % or more (unv_regs lines
  exactly 90.0 %, unv_arb branches 93.9 %), and hit all of the cover points, over 247 runs of
  the unit and top-level tests.
- The cover points are observed at the top's ports, so a test plan area that shows only
  inside the design (a full CQ, a full fused lock table) has no cover point of its own and
  rests on its test's checks.
- Line and branch points are merged over instances and testbenches, so a point hit in one
  instance counts for every instance of its module.
- Any change to a test group's list of names, or to code at module level in a group file,
  rebuilds every group in Verilator, because every build holds every group's
  ``is_<group>_test`` and module-level code.
- Verilator compiles the C++ at ``-O0``. An ``-O1`` coverage build of a top-level group had
  spent over 40 CPU seconds on each file it had started after ten minutes, where the whole
  ``-O0`` build of the testbench without tests took 108 CPU seconds for 127 files, and it
  was stopped. The long top-level runs therefore stay slow in Verilator.

Features not built
------------------

- The whole reduced build (642,025 cells in the synthesis of commit c4fe8f4) has not been laid
  out as one. Each of its twelve units has been through ``make pnr`` on its own (figures in the
  README).

Weaknesses
----------

Read pauses:

- The cap is half of the read quota (8 units at the reset quota). Pauses cost throughput,
  because streaming Reads whose host writes lag behind their data count as waiting too. The
  first rows below were measured before unv_xlat held a waiting context's later requests
  apart, the last two after it, all in the simulator with seed 1 unless given:

  .. list-table::
     :header-rows: 1
     :widths: 40 60

     * - pause rule
       - result
     * - every chunk a tag holds, cap 2
       - ``sgl_segment_hold_read`` 129 CQEs against 128 alone, ``_read_few`` 126 against
         115, ``_read_first`` 130 against 129; ``throughput_nopi`` 15.73 and 13.47 GB/s,
         ``throughput_pi_separate`` 15.14 and 13.39, ``throughput_pi_extended`` 12.98 and
         13.43, ``throughput_sgl_pi_extended`` 10.77 and 10.93, ``throughput_sgl_pi_separate``
         failed too
     * - every chunk a tag holds, cap 4
       - ``sgl_segment_hold_read_few`` 0 CQEs against 115, although the held Read was paused
         at four chunks and the FTL sent 12 packets of other tags
     * - units waiting for their host writes, cap 2 (the tests' build)
       - ``sgl_segment_hold_read_paused`` 126 against 128 and 133 against 115 (seeds 1 and
         2), ``_read_few_paused`` 130 against 115 and 129 against 128, ``_read_first`` 127
         against 129 (19 pauses) and 128 against 131 (16 pauses);
         ``throughput_pi_extended`` 12.32 and 12.42 GB/s
     * - units waiting for their host writes, cap 3
       - ``sgl_segment_hold_read_few`` 129 against 115, ``_read_first`` 120 against 129
         (93 %, below 95 %); ``throughput_pi_extended`` 14.03 and 14.24, ``throughput_nopi``
         18.22 and 14.96, ``throughput_pi_separate`` 17.91 and 14.03,
         ``throughput_prp_many`` 17.87 and 14.33, ``throughput_sgl_pi_separate`` 18.22 and
         13.21, ``throughput_sgl_pi_extended`` 12.39 and 12.16
     * - units waiting for their host writes, cap 4
       - ``sgl_segment_hold_read_few`` 0 against 115; ``throughput_sgl_pi_extended`` 13.13
         and 12.34, ``throughput_sgl_pi_separate`` 18.23 and 14.34
     * - the same, cap 4, with the held store in unv_xlat
       - ``sgl_segment_hold_read`` 126 against 128, ``_read_few`` 119 against 115;
         ``throughput_sgl_pi_extended`` 13.33 and 12.46 (below target)
     * - the same, cap 8 (the default), with the held store
       - ``sgl_segment_hold_read`` 127 against 128, ``_read_few`` 115 against 115; every
         throughput test at 15.2 GB/s or more each way

  Before the held store, a fourth waiting unit of one context filled unv_xlat's parking
  places and stopped the other Reads, so no cap both freed the held-read tests and kept the
  throughput tests at target. A count of the units still inside unv_xlat, rather than those
  whose writes are not yet issued, would pause streaming Reads less; it was not tried.
- In the reduced build the cap is one unit of a read quota of two, so a held Read whose
  late packet lands takes both chunks and the other Reads wait until one is freed. No
  top-level test runs the reduced build's buffer size.
- A late packet of a held tag, started by an FTL that takes the pause late, counts as one
  more waiting unit. The FTL model takes pauses with ready high half the time in
  ``sgl_segment_hold_read_first``; no test holds ready low for long.
- The pause list keeps 16 tags. A tag that reaches the cap while all 16 are in use is not
  paused until its next packet finds a free entry. No test fills the list.
- The command unit testbench ties ``ftl_rd_pause_ready`` high and leaves the messages
  unchecked, so the pause unit is checked only by the top-level tests and their checker.
- The pause unit has not been through synthesis or layout. It adds the owner copy (32 tags
  of 10 bits), three 32-way tag compares with their counts, and the 16-entry list.

Performance:

- The credit counters take each CQ head a cycle late, so slots freed by a CQ head doorbell
  reach the fetch unit's credit one cycle later than before. Not measured.
- unv_cmd's wait list has 8 entries. When it is full, a command that must park waits at the
  head of the issue stage and every hardware command behind it waits with it, for up to one
  FTL write latency. A fused Compare also waits at the head while fewer than two entries are
  free. The top-level tests have not measured how often the list fills.
- The issue stage and the FTL command register take a command every other cycle.
- A fused Compare waits for every Write and Write Zeroes issued before it that shares one of
  16 lock buckets with it (32-block LBA regions, region number mod 16). It therefore also
  waits for writes that do not overlap it but lie in the same regions, in regions a multiple
  of 512 blocks away, in another namespace, or span 16 regions or more. At 512 B blocks a
  128 KiB write touches up to 9 buckets.
- The arbiter grants at most once every four cycles, and weighted traffic uses at most 64 of
  the 128 SQE landing places, since 64 are the admin and urgent reserve.
- An SGL request is cut in pieces whenever its walk's descriptor queue runs dry, even when
  the next descriptor is decoded a cycle later. Each cut closes a joined host read or write
  and takes a read slot of its own. No throughput test makes pieces, since their descriptors
  fit the queue, so the cost of pieces under load is not measured. ``tests/sgl_pieces``,
  ``xlat/xlat_sgl_seed1`` to ``_seed3`` (scenario ``no_stall``) and ``dma/dma_pieces1`` and
  ``_2`` run them.
- A parked SGL request keeps its engine. With four contexts waiting on segment reads no SGL
  engine is left, and later SGL requests of other contexts wait for one (PRP requests go
  on). Not measured.
- Write units are made by two generator slots, and a slot asks for a chunk only while its
  write holds fewer than half the write quota in units that have not left the egress head.
  Two writes whose host data is late at once, each at its share, leave no slot for the
  writes behind them, which then wait. No test holds two writes at once.
- A write alone therefore moves with at most half the quota (7 of 15 chunks at full size)
  before its units leave, and the older slot asks first, so the second slot's write starts
  only once the first reaches its share or its last unit. The six throughput tests meet
  their target with it, at 15.26 to 16.70 GB/s host to controller (simulator, seed 1). A
  single long write at a low quota is not measured.
- The egress order has not been synthesized. Its pick runs from the chunk table's flops
  through the age matrix's 32-input OR and the one-hot context select into the head
  register, and its link logic takes the head's drop decision, which starts at the failed
  flag lookup of the head's context.
- With more contexts interleaving requests than the four PRP walkers and four SGL engines
  hold, a request may reload its position and wait a full host latency for a list read.
  The throughput tests with 24 SGL commands and with 32 PRP commands in flight meet their
  targets, but a load with many more contexts, or with SGL descriptors much smaller than a
  unit, is not measured.
- A walker that a new command restarts while a list or segment read of the old command is
  out makes its own next read on that tag only after the stale read's last beat, so the new
  command can wait up to one host read latency for it.
- A request reaches its xlat walker a cycle after the choice, because the dispatch is
  registered.
- At most one request of a context is parked in unv_xlat, and the later ones wait in the
  held store. A held request goes back to the parking places two cycles after its context's
  parked request leaves, and the request port is closed in the cycle it goes back. The
  throughput tests still meet their targets (simulator, seed 1, every figure within 0.6
  GB/s of the README's, the lowest 13.99 GB/s host to controller in
  ``tests/throughput_sgl_pi_separate`` against 14.15), but the cost was not measured on its
  own.
- The heads of the held lists go back lowest store place first, not oldest first. Order is
  kept only within a context.
- The held store adds a 1R1W RAM of one 292-bit request per buffer chunk (32 in the full
  build, 4 in the reduced one) to unv_xlat, and compares of every place's context with the
  port's and with the parked requests' contexts. Neither synthesis nor layout has been run on
  it, so the README's cell, macro and slack figures of unv_xlat are those of the design
  before it.
- unv_dma's segment store releases in arrival order, so a unit whose segments arrive ahead
  of an earlier-opened unit's waits behind it.
- The piece and failed-read logic was synthesized once more on its own branch with
  ``make synth``. With the margin held back, unv_dma's worst path was the write splitter's
  host address to its buffer offset (-210 ps) and unv_xlat's the metadata walk's descriptor
  to its byte count (-129 ps). The last round cut both, and the worst paths of both units
  in the last run lie elsewhere. The run before reached -200 ps
  on unv_dma from a read slot's chunk through the chunk flags to the report status, which
  the per-slot copies of the flags removed. The report gives only each unit's worst path,
  so the slack of the new paths is known only to be above those figures.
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
- unv_dma's segment port takes its ready from a register that covers both direction
  queues, so a queue that fills holds the other direction's segments until it takes one
  out. The translation unit starts a request only while its direction's queue has room for a
  whole unit, so a queue fills only when both generators start units of one direction
  together. Not measured.
- A controller-to-host request that reaches unv_xlat while only the parking place kept for
  host reads is free goes through the held store, which costs it a few cycles. Not measured.
- unv_dma stops issuing writes once 63 await their B response, and lowers RREADY when its
  8-beat landing FIFO is full.
- A read's last block is reported to unv_cmd only once it has landed, a cycle after its
  check, so reads without PI, whose gate opens on that report, complete one cycle later than
  when blocks counted as landed on acceptance: 11 and 9 cycles on the 512 B and 4 KiB formats
  against 10 and 8 (``tests/latency_formats``, and ``tests/latency`` alike). The 512 B PI
  format stays at 12, the bound, because its gate opens on the issue report of the last PI
  segment, whose write address now leaves on the buffer's acceptance of the last piece.
- The buffer reports landing words in landing order, one a cycle, so a word that waits for
  its bank holds the reports of later words on other banks, and a host read tag is reported
  four cycles after its last word is taken at the earliest, against one cycle when words
  counted as landed on acceptance. The landing port's ready also falls while 32 words are
  taken and not reported. ``buf/buf_landing_mix`` measures the same 0.959 words a cycle as
  before, and the throughput tests meet their targets, but the added delay was not measured
  on its own.
- A full landing queue in unv_buf goes ahead of the other ports on its bank, so landing
  aimed at one bank for a long time would hold that bank's other ports back. On a target
  where both can write, the firmware window (data banks) or the ingress PI port (PI store)
  writes only on alternate cycles while FTL ingress asks for the same target. In
  ``buf/buf_random`` a window request waited up to 69 cycles.

Function:

- After a read packet of the wrong length, unv_pi's reference tag and block count for that
  context no longer match the command, so its later packets, which unv_cmd drops, may report
  check or length errors of their own. They do not change the status, since the first error
  wins. A one-beat packet also writes back its context's tag and count from the packet
  before it, because the write-back falls in the cycle its own values are loaded.
- A read packet that follows its command's last block is ended after one block and reported
  as failed against a context whose command may already have completed. No test sends one.
- A fused first half waiting at shutdown is dropped only when no SQ has fetched SQEs left to
  deliver. After an SQE read error the failed burst is never delivered, so such a first half
  is never dropped and the shutdown does not finish (CSTS.CFS is set, and the controller
  needs a reset anyway). The wait over every SQ, rather than the first half's own, also
  delays the drop while other SQs still deliver.
- Parked commands leave the wait list lowest entry first, not oldest first. Order is kept
  only between commands whose ranges overlap.
- A failed data read is told only to an SGL engine bound to its context. A request whose
  context's walk position was evicted to the position RAM, a PRP request waiting on its list
  read, a firmware transfer, and an engine skipping to its request's start still wait for
  their list or segment read after the command has failed, so DR-17's early completion
  covers the SGL request that waits in its bound engine, as in ``tests/sgl_stale_segment``.
- A firmware transfer that is the first of its command and does not start at offset 0
  reloads a walker position that the context never saved, left by an earlier command on that
  context. Firmware in the testbench starts every command's data at offset 0.
- The PI segment of a 4 KiB block is released once one piece of its chunk is taken, because
  its tuple sits in slot 0, while the tuple arrives with the block's last piece. In order this
  is harmless, since the block's data segments leave only once all eight pieces are taken.
  When every data byte of such a unit goes to a Bit Bucket, no data segment holds the PI
  segment back, and its buffer read can come before the tuple is in the buffer. This was
  found by reading unv_dma_rel, and no test sends such a unit.
- A host write closed because the piece it waited for was dropped after a failed check can
  end with a beat that has no byte strobes (legal AXI, not run at the top level).
- After an SQE read error, the lost commands stay counted in their CQ's and SQ's busy counts
  until the next reset (CSTS.CFS is set and the controller needs a reset anyway).
- unv_cmd_wait and unv_cmd_lock each carry the same two-stage range overlap compare (the
  split 64-bit compares of a query against their entries). One shared module would serve
  both; they were left as they are.
- The landing port's ready falls when any of the five landing queues is full, not only the
  queue of the offered word. ``buf/buf_landing_mix`` measures 0.959 words a cycle on it,
  against 0.997 before the request queues.
- Partial writes to one word are done one after another, about five cycles each, so a read
  queued behind every port's partial writes to its word can wait some 60 cycles.
  ``buf/buf_race`` allows 200 cycles for its reads to drain when its traffic stops.
- A landing queue that stays full keeps its target ahead of every other port, and no bound
  on how long a queued read then waits is stated or checked. The checker's
  ``a_head_moves`` allows a free queue head 32 cycles.
- The ordering view of unv_buf keeps 32 bits for each of its 32 queue slots, most of which
  can never be set (slots of one queue, landing queues of different targets).
- During an FTL abort the command gate's FTL completion port takes every beat, and its intake
  register loads the dropped completion's tag and status over a completion it still holds.
  The held completion is then lost and the dropped one stays in its place. The clear that
  follows the abort resets the gate, and no completion leaves while the host writes are
  quiesced, so we expect no effect, but this was found by reading the code and no test
  aborts with a completion held there.
- With the host AW channel stopped, the controller stops taking FTL completions. The wait
  bound of a fused pair in the interface specification does not cover a stalled completion
  path.
- The 20-cycle allowance for SQE reads after a CC.SHN write comes from analysis, and
  ``a_shutdown_no_new_fetch`` checks it only in tests that shut down.

Verification:

- The check that no requester reads a word before its write is in the RAM
  (``unv_landed_chk``) runs only at the top level, since the buffer's own testbench reads
  at random, and it covers the host write side, FTL egress and egress PI ports, not the
  firmware window. The buffer's report timing itself is checked only as never more writes
  reported than taken, and every write reported once traffic stops.

- The one-CQE checks (proofs ``fetch_deliver``, ``cmd_request`` and ``cpl_cqe``, and the
  assertion ``a_cqe_for_fetched``) catch a second CQE and a CQE without a command, but not a
  CQE that never comes. The specification bounds no command's wait for its CQE, because that
  wait rests on the FTL and the host, so no assertion checks it, and a missing CQE is left to
  the testbench's end-of-test check (see the deliberate test bugs in the test plan).
- unv_dma holds BREADY low only when four write-error events wait for the event FIFO. The
  top-level test ``tests/event_overflow`` (256 errors) never filled those four places, since
  the event FIFO takes an event every cycle while the other sources are quiet. Only
  ``dma/dma_evt_slow``, whose testbench takes an event one cycle in 64, holds B back.
- The one-CQE property is proved as bounded per-unit proofs (``fetch_deliver`` 24 cycles,
  ``cmd_request`` 22, ``cpl_cqe`` 13 and ``cpl_cqe_wait`` 20), each from a reset in which its
  environment starts work at once. Bounded proofs compose only over their shortest depth from
  reset, in which the whole controller fetches no command, so the chain is not a proof for the
  whole controller at any depth that holds a command. No proof runs the four units together. The
  promises the split rests on are asserted in every top-level simulation
  (``rtl/chk/unv_handoff_chk.sv``), except that the delivered SQE is the one at the delivered
  head, which only ``fetch_deliver`` checks.
- When ``fetch_deliver`` fails under abc bmc3, sby's conversion of the counterexample to a
  witness stops with an assertion error in ``yosys-witness``, so the run ends in ERROR without
  a trace. This was seen with a deliberately broken copy of the fetch unit, whose failure abc
  found in frame 20. The run still fails, and smtbmc gives the trace.
- ``cpl_cqe`` reaches a request parked on a full CQ within its 13 cycles, but not that
  request's CQE after the wait list hands it back, in cycle 17. Only ``cpl_cqe_wait`` runs
  that far, with every request on one CQ and the base and interrupt ports never stalled, so
  wait lists of several CQs at once and a resumed request behind a stalled base read are
  checked by no proof.
- ``cmd_request`` runs only commands without data (Flush, Write Zeroes and firmware opcodes)
  with SGL and PI off, no fused commands and no shutdown, and its host uses the CID {SQ, slot}.
  Read, Write and Compare, and their completions through the data path, are not in any
  one-CQE proof.
- The proofs ``fetch_tail``, ``cpl_order``, ``irq_order_cpl``, ``fetch_deliver``,
  ``cmd_request``, ``cpl_cqe``, ``cpl_cqe_wait`` and ``drain_bound`` are bounded only.
  ``drain_issue``, ``irq_order_irq`` and ``irq_order_dma`` are unbounded. ``cpl_order`` holds for 14 cycles from reset, one past its CQ wrap cover, and its
  run time depends strongly on the machine's load: 273 s at a load average near 30, and step 12
  in 300 s near 70.
- Of the interrupt order proofs, ``irq_order_irq`` and ``irq_order_dma`` are unbounded and
  ``irq_order_cpl`` holds for 14 cycles from reset, so the chain that gives "no MSI-X write
  before its CQE" holds for 14 cycles. All three hold the controller clear low. The host DMA
  part has no data or read traffic, so a message behind a CQE behind data writes is not in
  it. The interrupt part fixes the aggregation time at one tick and the MSI-X mode, and each
  MSI-X entry keeps one address, so a host that moves an entry's address is not modelled. The two inductions rest on invariants that read 12
  internal signals of unv_dma and 25 of unv_irq, so a change to those units' internals can
  break the proofs without a change in behaviour.
- The simulation assertion ``a_message_after_cqe`` compares the counts of messages and CQEs
  addressed over all vectors together, so a message that passes the CQE of its own vector
  while CQEs of other vectors are ahead is not caught in simulation. The formal split counts
  per vector.
- The cover runs of ``fetch_tail``, ``drain_issue`` and ``cmd_request`` narrow the environment
  (``cover_param=``). Their traces are traces of the proof's environment too, but they show
  only that the behaviour is reachable, not that it is reached under every stall the proof
  allows.
- The forwards of a CQ head in the doorbell unit's write stage cannot be reached from BAR0:
  the register unit takes the next write beat only once the doorbell of the last one has left,
  so CQ head doorbells of one CQ reach the doorbell unit three or more cycles apart. The
  doorbell model checks the forwards with doorbells one and two cycles apart, and
  ``tests/formal_cq_head_forward`` checks a rejected head right behind an accepted one at the
  shortest spacing BAR0 allows, but no simulation exercises the forwards.
- ``tests/fused_lock_full`` fills the four lock entries only with pairs in different lock
  buckets. ``tests/fused_lock_shared`` fills them with two pairs that share a bucket 512
  blocks apart, and aborts a Compare that holds its entry while its bucket drains, then
  checks that a pair on the same range still waits for that write. It sees the entries only
  through FTL issue order, so a table that is full but never needed by the fifth pair would
  pass.
- The FTL model applies a write to its media when it completes the write, and
  ``tests/fused_write_wait_data`` compares a pair against a plain write that the FTL holds.
  ``tests/fused_overlap`` still cannot catch a missing write wait, because its overlapping
  pairs are kept apart by their lock entries, which are released only after the earlier
  Write completes.
- ``tests/park_rate`` takes "the same rate" as at least 90 % of the background commands
  completed without a waiting command, and ``tests/park_hol`` as 95 %. The runs measured
  97 % to 104 %. The tolerance is our reading of the requirement.
- ``park_hol`` compares counts of CQEs in two 20,000-cycle windows, so window edges move the
  figure by a few commands. ``park_two_pairs`` always makes the second pair lose, so it does
  not show the later write staying behind a winning second pair; only ``cmd/park_cases``
  does.
- One probe run of ``tests/cc_disable_traffic`` with a smaller load once hit the RAM
  checker's unknown address and control assertions in the command unit's context RAMs. It
  did not come back in 200 later runs in the simulator (``+per_queue`` from 1 to 48, seeds 1
  to 6, 11 to 15 and 21 to 24), and its cause is not known.
- A later hunt for it started every register of unv_top from a random two-state value (the
  simulator's random start, seeded from the run's seed) and ran 26 runs, all passed with no
  assertion firing: seeds 101 and 102 (simulator, random start and ``+seed`` alike), each of
  ``tests/cc_disable_traffic`` at ``+per_queue`` 63, 8 and 24, ``cc_disable_1000``,
  ``reset_load_cc``, ``reset_load_shn_normal``, ``reset_load_shn_abrupt``,
  ``reset_load_nssr``, ``reset_load_flr``, ``reset_load_rst``, ``reset_rst_in_cc``,
  ``reset_flr_in_nssr`` and ``reset_cc_reenable``, with their usual ``+max_cycles`` of
  1,500,000, one run at a time through ``scripts/run_tests.py --no-verilator --seed N`` and a
  test list whose lines carry ``random_start=unv_top``.
- The same tests then ran in Verilator from random initial values, 39 runs with seeds 1, 2
  and 3, all passed with no assertion firing: ``tests/cc_disable_traffic`` at
  ``+per_queue`` 8, 24 and 63, ``cc_disable_1000``, ``reset_load_cc``,
  ``reset_load_shn_normal``, ``reset_load_shn_abrupt``, ``reset_load_nssr``,
  ``reset_load_flr``, ``reset_load_rst``, ``reset_rst_in_cc``, ``reset_flr_in_nssr`` and
  ``reset_cc_reenable``. The builds were those of ``scripts/run_tests.py`` (``--x-assign
  unique --x-initial unique``), and every run had the runner's command line, with
  ``+verilator+seed+N +verilator+rand+reset+2 +seed=N`` and ``+max_cycles=1500000``. Note
  that Verilator has no unknown value and its ``$isunknown`` is always false (a small
  Verilator 5.052 model confirmed it), so the RAM checker's unknown address and control
  assertions cannot fire there. These runs show only that in them the random start of
  registers without reset changed no outcome and tripped no range or other assertion. An
  unknown RAM control can show only in the simulator's four-state runs, and the cause is
  still not known.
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
  model no longer lets the host stop reading a CQ for good. The pipeline model keeps a
  one-cycle doorbell path, and the four-cycle path with its forward is checked in the doorbell
  model on its own (see ``doc/protocol_models.rst``).
- A reading of the test plan against the specification's sections on BAR0, enabling,
  resets, shutdown, queues, arbitration, commands, scatter gather lists, the host memory
  master, completions and interrupts, the FTL ports, the firmware registers, events,
  features, the error log, asynchronous events and where requests meet (not the sections on
  protection information, firmware commands, fused commands, the wait list, lock buckets and
  Abort) found these rules with no test or check, searching ``dv/tests`` and ``dv/unit`` by
  name. Doorbell byte strobes, the controller state events, CSTS.CFS after an SQE read error,
  the queue configuration errors, round robin over priorities, the reads of unmapped space
  and the largest queue sizes now have tests (``tests/doorbell_strobes``,
  ``fw_state_events``, ``qcfg_errors``, ``rr_priorities``, ``unmapped_space``,
  ``largest_queues``). These have none, or only part of one:

  - a weight written while the class credits are partly used applies from the next reload
  - an SQ that empties, is deleted or waits for CQ room is passed over without moving its
    class's position or credit (only the shares of backlogged classes are measured)
  - queues of the largest sizes wrapping (``tests/largest_queues`` runs 40 commands on a
    65,536-entry pair, and the next largest queue in a test has 128 entries)
  - MSI and INTx at the top level (listed under Planned in the test plan)

  The specification asks for a QCFG_STATUS error "at a create" while CC.IOSQES is not 6 or
  CC.IOCQES is not 4. A CQ create while CC.IOSQES is 5 is taken without an error, and
  ``tests/qcfg_errors`` checks each entry size only at the create of its own queue, as the
  base specification does.
- The translation unit testbenches' data checks passed a design in which a generator
  running a PRP job took the descriptor pops of an SGL engine that the other generator was
  running. ``tests/data_random_seed1`` found it through the media model. The assertion
  ``a_one_owner`` of the translation checker now fails at once on that fault in the unit
  tests, but the unit checks alone would not have shown it.
- The proof environments of ``drain_issue`` and ``irq_order_dma`` drive ``more`` low on the
  segment port, so no proof covers requests in pieces.
- ``tests/sgl_stale_segment`` lets the host model answer reads of different IDs out of
  order. With the model's default, in order, the held segment read held every later read,
  its failing data read included, so no design could complete the Write while it was out.
- ``tests/sgl_stale_segment`` also places its third segment at the start of a 4 KiB unit.
  An engine offers a request, or the rest of a parked one, only once its queue holds every
  descriptor the request needs or is full, so a failing data read in a unit shared with the
  held segment is not issued until that read returns, and a failed command can complete
  early only when its failing read is already out. With a random layout the test failed in
  the simulator with seeds 6 and 7 (150,481 cycles to the CQE), both with the failing
  element and the third segment in one unit, and passed with seeds 1 to 5, where they were
  in different units. In Verilator (seed 1, 150,483 cycles) the host trace showed the same:
  no data read of the second segment went out before the held read returned. Verilator
  draws other random numbers than the simulator, so its seed 1 layout was another. With the third segment on a unit the test passed in the simulator with seeds 1,
  2, 3, 6 and 7 (324 to 599 cycles) and in Verilator with seeds 1, 2 and 3 (436, 326 and
  596 cycles). A read error in a unit whose segment read is held still ends its command
  only after that read returns, and no test measures that case.
- Verilator 5.052 gives a ``join_none`` process its own copy of a task local that the
  process only reads, so a testbench flag read by a forked loop must live in the module.
- Under Verilator 5.052 the BAR0 model's WVALID stayed low when its task dropped it after a
  beat and raised it for the next beat in the same cycle. The assignment that stands later
  in the code won, not the one that ran last, while the simulator kept the raise. The model
  also judged a beat taken by WREADY alone, so in ``tests/formal_cq_head_forward`` it counted
  the second beat of its FIXED burst, which the controller never saw, and waited for a write
  response until the cycle watchdog. The BAR0 and firmware models now judge every handshake
  from valid and ready sampled together at the clock edge, and the BAR0 model drops WVALID
  only where no beat follows. The tests' own
  tasks were not searched for two assignments to one signal in a cycle. Some of them
  (``tests/rst_pulse_fetch``, ``wrr_weights``, ``wrr_pairs`` and ``sgl_loop`` among them)
  also count host handshakes from a task after its wait on the edge rather than from a
  sample at the edge. That count is right only if the task runs before the flops update at
  that edge, which was not checked under Verilator.

- The landing checker (``rtl/chk/unv_landed_chk.sv``) checks that no data word is read while
  an older write to it is queued or merging, but for PI words only the merging part. A PI
  word is written whole with the tuples of the earlier blocks that share it, so the read of
  a tuple already in the RAM can be ordered behind the next block's write of the word, as in
  ``tests/sgl_4k``, where the data returned was right. A PI read before its own tuple's write
  is therefore caught only by the data checks of the tests.

Layout and gate-level checks:

- A unit's port delays are given against the clock pin of one of its own flip-flops, which
  takes the neighbouring unit's register to see the same insertion delay at each corner. That
  holds only if the top's clock tree is balanced across the units, which no layout has shown,
  since the whole build has not been laid out. The reference pin also gets no credit for the
  clock path it shares with the capturing register, so early and late arrival at the same pin
  differ by about 10 ps at BC, and that difference counts against every port path.
- The unit budgets assume that signals between units leave from flops, giving each input a third
  of the period behind it and each output a third to leave in. Not every output does:
  unv_fetch's ``sqe.entry`` comes through its output FIFO's read multiplexer (about 520 ps of
  logic at WC in the first layout). unv_buf, unv_doorbell, unv_irq and unv_pi gate readies and
  valids with the controller's clear or FTL discard, which is why the reset sequencer's state
  has its own budget of a fifth, so unv_irq's ``msix.req_ready`` and ``irqev.ready`` pass
  straight from the input ``ctrl.clear``, and unv_pi's ``chunk.alloc_valid`` from
  ``ctrl.ftl_discard``. unv_pi's ``ftl_rd_tready`` is also gated by ``rst_n``. unv_dma gates
  four readies with ``ctrl.clear`` as well, unv_fw ``mbox.ready`` and unv_cmd ``sqe.ready``,
  which the constraints do not name. In the first layouts of unv_dma and unv_xlat,
  ``seg.ready`` came from the input ``seg.dir`` and ``xreq.ready`` from ``xreq.dir``, paths
  through the unit that the budgets give no time; both readies now come from registers. The
  specification names only the staging buffer's readies as an
  exception. The unit budgets are not checked against the whole build.
- Hold is repaired with the 50 ps clock uncertainty of setup. Every unit input that reaches a
  flip-flop directly needs some 35 ps of added delay at BC, and on unv_irq the repair after the
  clock tree stopped at its buffer limit (a fifth of the cells, 2,007 buffers). The repair after
  global routing finished the rest. Repair to 20 ps instead of 5 ps left unv_irq 1.3 ps short of
  hold at BC. unv_dma, unv_pi and unv_fw stopped at the same limit after the clock tree, and
  since commit 5849f3d hold repair runs once more there with the limit at half of the cells. The
  layouts before that commit ran without it, and only unv_pi and unv_fw have run with it. unv_cmd is repaired to 15 ps, and in its second
  layout both repairs together added 54,940 hold buffers, some 30 % of its cells.
- The netlist of the earlier layouts was synthesized on commit f3ba139, that of unv_dma, unv_xlat
  and of the third unv_pi and fourth unv_fw layouts on commit c4fe8f4, and that of the second
  unv_cmd layout on commit 3bbb49d. Each unit row in the README
  therefore stands for the RTL of its own netlist. For the earlier layouts, the constraint and
  layout changes after f3ba139 touch only the unit port budgets, which synthesis of the top does
  not read, so that netlist was kept rather than synthesized again. OpenSTA writes the same
  top-level constraints from the old and the new file, and synthesis times a small stand-in top
  with the same port groups alike under both. ``make pnr`` remakes it whenever the constraints
  change, so a later run synthesizes anew.
- ``make gates`` last ran on the netlist of the RTL of commit 9b51e0b, which was synthesized
  while every port still had a third of the period on either side, before the budgets were
  split by group.
- ``make gates`` runs three tests with the cells untimed. The unknown-value check covers 25
  handshake, interrupt and reset outputs (24 in its last run, before
  ``ftl_rd_pause_valid``), not data, IDs, ``last`` or responses.
- The unit equivalence check holds the other eleven units as black boxes, so it proves the
  routed unit and the top's own glue, compared at the boxes' pins, and nothing inside the
  other units. It runs in mode ``replace`` with registers free and the reference powering up
  in whatever state serves.
- The equivalence check of unv_irq lets an x of the RTL take any value (``golden_x:
  dont_care``, set for that unit in ``tools/tools.mk``). Its two RAMs of 9 entries are read
  with a 4-bit index, which gives x past the end. With the x held free the check had to agree
  with every value there, and ended with no answer. The RAMs' values past the ninth entry are
  therefore unchecked.
