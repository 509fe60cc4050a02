Test plan
=========

Every test runs under ``make test`` in the simulator and in Verilator, with its bound
checkers on, and ``make coverage`` runs them all again in Verilator with line and user
coverage. Unit testbenches check their unit against a model of their own, and the
top-level tests check every CQE, the host memory image and the FTL media against the
transaction-level model in ``dv/tb``. The FTL model applies a write to its media when it
completes it, so a command issued before that completion reads the old data. The list of
tests is in each folder's ``tests.txt``.
In every top-level test the testbench also fails on an unknown value on any handshake,
interrupt or reset output of the top after ``rst_n`` rises, and on any of the 20 handshake
outputs of the top that is high in a cycle in which ``rst_n`` is low (the assertion
``handshakes_in_reset`` in ``tb_top``). ``make gates`` runs
``reset_idle``, ``init_sequence`` and ``prp_4k`` on the synthesized reduced build, whose
registers start unknown.

Top level
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - area
     - tests
   * - bring-up
     - ``init_sequence`` (the initialization sequence of "Understanding NVMe over PCIe",
       section 6.4), ``init_with_reads`` (no admin CQE before its data), ``enable_early``,
       ``reset_idle`` (3,000 idle cycles after reset)
   * - PRP
     - ``prp_4k``, ``prp_128k`` (PRP1 only, PRP1 and PRP2, lists, a list ending at a page
       end, chained list pages)
   * - queues and doorbells
     - ``queue_2_entries``, ``doorbell_invalid``, ``sq_single_doorbells``,
       ``doorbell_races``
   * - full CQs
     - ``cq_full_2``, ``cq_full_16``, ``cq_burst_2``, ``cq_burst_16``,
       ``full_cq_isolation``
   * - errors
     - ``read_errors``, ``write_fail_reuse``, ``compare_mismatch``, ``io_opcodes``,
       ``event_overflow`` (four 16 KiB reads into host buffers that answer every write with
       SLVERR while firmware reads no events: ERR_COUNT counts every error, EVT_STATUS holds
       16 events and counts the rest as dropped, each kept event names a failing buffer, and
       writing bit 31 clears the record), ``error_address`` (a read whose data write at
       C15_497E_7000h or a few pages above answers SLVERR: ERR_ADDR_LO and ERR_ADDR_HI read
       the whole address of the last error seen on the bus), ``ftl_short_packet`` and
       ``ftl_long_packet`` (the
       FTL model sends the second of three read packets 37 beats short or 21 beats long: the
       read ends with Internal Error, its error log entry holds the packet's first LBA, and
       the read of another tag behind it and the traffic after it complete against the
       model)
   * - firmware
     - ``firmware_paths``, ``delete_busy_sq``, ``fw_stale_handle``, ``fw_irq_clears``,
       ``fw_reset_values`` and ``fw_reset_random_start`` (every firmware register reads its
       reset value after ``rst_n``, the second from a random two-state start in the
       simulator)
   * - resets and shutdown
     - ``reset_traffic``, ``flr_mid_traffic``, ``nssr_mid_traffic``, ``cc_disable_traffic``,
       ``cc_disable_one_write``, ``shutdown_with_aer``, ``shutdown_full_cq``,
       ``shutdown_fused_read_error`` (a first half waits and the read of its second half
       fails, then CC.SHN is written: SHST must read 10b within 1,000 cycles of the CC.SHN
       beat with CSTS.CFS set, the first half must complete with 0/0Ah no earlier than the
       64th cycle, and after a reset CFS must read 0 and commands run again),
       ``shutdown_sqe_read_out`` and ``_seed2`` (16 trials, each with one to four Writes
       published on SQ 1, the host answering SQ 1's SQE read 300 cycles after its address and
       CC.SHN written 01b or 10b 0 to 250 cycles after that address, then CC.EN 0 and 1: every
       fetched Write must reach the FTL and be completed by it before the one FTL flush of NSID
       FFFFFFFFh, no FTL write data may follow the flush, every fetched Write must get its CQE,
       and SHST must read 10b only after the flush's FTL completion and every CQE)
   * - buffer quotas
     - ``write_quota_16``
   * - random
     - ``random_seed1``, ``random_seed2``, and ``init_random_start`` and
       ``prp_4k_random_start``, which start the design from a random two-state value in the
       simulator (Verilator starts every test from random values)
   * - protocol model cases
     - ``pm_msg1``, ``pm_msg2``, ``pm_msg3``, ``pm_pipe1_2``, ``pm_pipe1_3``,
       ``pm_pipe1_16``, ``pm_pipe2``, ``pm_pipe3``, ``pm_pipe4``, and
       ``formal_cq_head_forward`` from the doorbell model's deliberate-bug traces (a CQ head
       doorbell that moves the head back, right behind an accepted one, is rejected)
   * - SGL
     - ``sgl_13k`` (the 13 KB read of "Understanding NVMe over PCIe", section 4.3: regions of
       3, 4 and 4 KiB over three segments, with the remaining 2 KiB taken as a Bit Bucket
       as in the base specification's own example), ``sgl_4k`` and ``sgl_128k`` (reads and
       writes with descriptors ending mid-page, mid-block and inside a PI piece, chains of
       up to five segments, metadata SGLs, a Bit Bucket inside a read), ``sgl_shapes`` (SGL1
       as the only descriptor, zero-length descriptors, Bit Buckets in a write, an SGL
       longer than the transfer ending in a descriptor that is never reached),
       ``sgl_segment_order`` (segment reads returning after later data reads),
       ``sgl_errors`` (every row of the SGL error table on a read and a write, a segment
       read error, PSDT 11b), ``sgl_stale_segment`` (an SGL write whose data read fails
       while the host holds the read of its next segment for 150,000 cycles, then one-block
       SGL reads with a single descriptor until one gets the write's context at the FTL,
       checked while the old segment read returns, with the host answering reads of
       different IDs out of order so that the held read holds no other), ``sgl_pieces`` (an
       8 KiB write and a read of it with 60 descriptors over three segments while the host
       holds the second segment's read for 6,000 cycles, and eight one-block SGL commands of
       the same direction behind each, whose host data reads and completions (writes) or
       completions (reads) must come before the held read returns, while the long command
       still waits), ``sgl_loop`` (two segments that point at one another end a read and a
       write with 0/0Dh after at most 16 segment reads), ``sgl_bucket_pi_4k`` (reads on PI
       type 1 with 4 KiB blocks, with separate metadata at a contiguous MPTR and through a
       metadata SGL and in extended LBA, and Bit Buckets over one unit's data, over a unit
       in three buckets and an empty one, from inside the unit before, over two units in a
       row, over every unit, over only the first part of a unit, and in extended LBA over a
       unit and the first three bytes of its tuple. The FTL read stream runs at 5 to 25 % of
       its rate, so a unit's first piece lands long before its tuple. The tuples of the units
       that end in a bucket are compared at the host with the media, and every PI segment
       that leaves ``unv_dma_rel`` must wait for all eight pieces of its block)
   * - protection information
     - ``pi_type1``, ``pi_type2``, ``pi_type3`` (each type on 512 B and 4 KiB formats, in
       extended-LBA and separate layout, PRACT off and on, writes read back and reads of
       preloaded blocks under an application tag mask), ``pi_errors`` (a guard, an
       application tag and a reference tag error in a write and in a read in both layouts,
       no host byte of a later block, the escape values, type 3
       reference tags never checked), ``pi_error_log`` (the error log entries of PI errors,
       each holding the failing block's LBA, for failures in the first and second units and
       in the middle block of a 25-block read and of a 9-block write on 4 KiB blocks)
   * - builds without a feature
     - ``sgl_off`` (SGL_EN=0: PSDT 01b ends with Invalid Field and BUILD bit 0 is clear),
       ``pi_off`` (PI_EN=0: PRINFO and metadata formats end with Invalid Field and BUILD bit
       1 is clear). The test list builds these with ``params=``.
   * - read completion path
     - ``read_cut_draining`` (the last block passes its check while earlier blocks' writes
       are still queued), ``read_cut_guard_last`` (a guard error on the last block, with
       its CQE after every host write of the command), ``read_cut_landing`` (the last block in a chunk still landing from a
       slow FTL stream, with packets of another read between), ``read_cut`` (reads of 512 B to 128 KiB
       whose last blocks land while earlier ones wait for a slow write channel, packets
       landing slowly beside writes, and an FTL error on a read's last block)
   * - random data traffic
     - ``data_random_seed1`` and ``data_random_seed2`` (PRP and SGL, every metadata format,
       PRACT and PRCHK at random, spoilt tuples and SGL faults, backpressure on every port),
       ``pi_random_seed1`` and ``pi_random_seed2`` (reads and writes of 512 B to 128 KiB
       with PI on)
   * - latency targets
     - ``latency`` (doorbell to SQE read, FTL completion to CQE address for 4 KiB reads and
       writes, CQE to MSI-X), ``latency_formats`` (FTL completion to CQE address at 512 B and
       4 KiB formats, PI off and on). Each fails when a figure misses its target.
   * - throughput target
     - ``throughput_nopi``, ``throughput_pi_separate``, ``throughput_pi_extended``: 128 KiB
       sequential reads and writes on four SQs, each SQ on its own CQ, with 16 Reads and 16
       Writes kept in flight (a command is replaced on its SQ as soon as its CQE is seen).
       Payloads and read requests are 512 B. The host answers a read 600 cycles after its
       address and a write 600 cycles after its last beat, and it interleaves the beats of
       all ready reads between IDs at random every beat. The FTL is always ready, with 10 to
       50 cycles of media latency. It sends each 4 KiB read packet for a Read chosen at
       random among those whose data is ready, and completes out of order. PI type 1 with every check on 512 B + 8 B, in extended LBA
       or separate metadata, or no PI. Data bytes each way are counted over 40,000 cycles
       after 6,000 of warm-up, PI not counted, and each figure must reach 13.5 GB/s. The
       load must average at least 15.5 commands of each direction in flight over the
       window. Over the same window each test counts the read and write requests into the
       commands' buffers and divides each by the 512 B blocks moved that way. Each ratio must
       stay at or below 1.25. With 512 B payloads and read requests, a 4 KiB unit of eight
       blocks carries 4,160 B in extended LBA (4,096 B and a 64 B metadata piece with
       separate metadata), so it needs at least nine requests, 1.125 a block, and a little
       more where a cut misses a 512 B boundary. A PI piece moved as a request of its own
       brings the ratio near two.
   * - throughput with walker load
     - ``throughput_sgl_pi_separate``, ``throughput_sgl_pi_extended``: 12 Reads and 12 Writes
       of 128 KiB submitted together on four SQs, with the host above but write responses
       after 2 cycles, and the FTL answering after one cycle, with read packets and completions
       in random order as above. PI type 1, each command
       described by an SGL of 4 KiB Data Block descriptors on page-aligned buffers, eight to
       a segment (32 descriptors in four segments with separate metadata at a contiguous
       MPTR, and a fifth segment for the last 2 KiB in extended LBA). ``throughput_prp_many``:
       the same host and FTL without PI on PRP lists, one read and one write on each of 16
       SQs, each replaced on its SQ as it completes, so 32 commands are in flight against
       eight PRP walkers. Same window, targets and request ratio as
       above, and each fails when a direction has run out of commands by the end of the
       window. They sit in ``dv/tests/unv_tb_xlat_tests.svh``.
   * - held segment reads
     - ``sgl_segment_hold_read`` and ``sgl_segment_hold_write``: a 128 KiB command on SQ 1
       described by Data Blocks of 160 to 224 bytes (about 21 to a 4 KiB unit), 32 to a
       segment, whose middle segment's first read the host holds for 30,000 cycles, with
       4 KiB commands of the same direction on SQs 2 and 3 (PRP and SGL in turn, 16 in
       flight, reads of other IDs passing the held one). The background CQEs are counted over
       20,000 cycles before the held command and over 20,000 cycles from 1,000 cycles after
       the held read went out, and the second count must reach 95 % of the first. The test
       also fails when the held command completes before its read returns.
       ``sgl_segment_hold_read_few`` and ``sgl_segment_hold_write_few`` do the same with
       Data Blocks of 400 to 600 bytes (about 8 to a unit), and ``sgl_segment_hold_cross``
       holds a write's segment read beside background reads. ``sgl_segment_hold_read_paused``
       and ``sgl_segment_hold_read_few_paused`` run the two read tests in a build with a read
       pause cap of 2 (``RD_PAUSE_UNITS`` 2) instead of the default 8. ``sgl_segment_hold_read_first``, in the same build,
       runs ``sgl_segment_hold_read`` with the FTL model sending the held Read's packets
       whenever it may and the other tags out of order, taking read pauses with ready high
       half the time and applying each resume 200 cycles after it takes it. It also fails
       when the FTL took no pause. ``sgl_small_descriptors_cross`` runs two such 128 KiB
       writes at a time, none held, beside the background reads, and compares the same two
       windows. Every command's data is checked against the model. They sit in
       ``dv/tests/unv_tb_sglhold_tests.svh``, in the group ``rules``.
   * - read pauses
     - The FTL model takes pause and resume messages, starts no packet of a paused tag, drops
       messages taken during an abort and every pause at its acknowledge. In every top-level
       test the checker ``rtl/chk/unv_top_pause_chk.sv`` fails the run when a packet of a
       tag starts after the FTL took its pause, when a message changes or is withdrawn before
       it is taken outside an abort, or when one is offered past the abort's first cycle.
       Every top-level build sends pauses, with a cap of 8 units at the reset quota, and
       ``sgl_segment_hold_read_paused``, ``_read_few_paused`` and ``_read_first`` use a cap
       of 2. ``cmd/pause_order`` drives the pause unit alone with a cap of one unit and an FTL
       that takes each message late, and checks that a resume goes out ahead of the pauses
       queued behind its tag's pause.
   * - rules without a test of their own
     - ``fw_state_events`` (firmware sees EVT_CC_ENABLE, EVT_SHUTDOWN, EVT_CC_DISABLE,
       EVT_FETCH_ERR naming the SQ, EVT_NSSR and then EVT_FLR, and an SQE read error sets
       CSTS.CFS until the end of the next reset), ``doorbell_strobes`` (an SQ tail doorbell
       written with byte 0 alone and with byte 1 alone is not taken, and with both it is),
       ``qcfg_errors`` (QCFG_STATUS reports an error for queue ID 0, for SQ and CQ bases not
       4 KiB aligned, for an SQ create while CC.IOSQES is 5 and a CQ create while CC.IOCQES
       is 3, and queues made afterwards carry traffic), ``rr_priorities`` (under round robin,
       three backlogged SQs of priorities 1, 2 and 3 share 48 fetch reads of one SQE 16 each,
       with weights 3, 1 and 0 written), ``unmapped_space`` (every firmware offset missing
       from the register table below 2000h and one in 64 above, and BAR0 offsets outside the
       registers, doorbells, MSI-X table and PBA, read zero after a write of all ones, no
       register changes and no event is raised), ``largest_queues`` (admin queues of 4,096
       entries, an I/O pair of 65,536 and one of 2 carry commands, none of them wrapping).
       They sit in ``dv/tests/unv_tb_rules_tests.svh``.
   * - joined host writes
     - ``join_reads`` (idle 4 KiB reads on PI type 1, 512 B blocks, in extended LBA and with
       separate metadata, at 128 B, 256 B and 512 B payloads and at buffer offsets 000h, 040h
       and 1F8h). The data writes of each read must number exactly the fewest that its
       buffer allows, cutting each host range at 4 KiB pages and at the payload size, and
       the scoreboard checks every buffer byte at the CQE.
   * - arbitration
     - ``wrr_weights`` (49 grants of one SQE split 28, 14 and 7 for the weights 3, 1 and 0,
       one SQ a class), ``wrr_pairs`` (two SQs a class, bursts of four: over 400 fetch reads
       the classes split 240, 120 and 40 for the weights 5, 2 and 0, and the two SQs of a
       class take turns), ``rst_pulse_fetch`` (one cycle of ``rst_n`` at a different offset
       into the delivery of 32 fetched SQEs each time, then a clean bring-up and traffic),
       ``wrr_class_shares`` (high, medium and low backlogged with Flush commands while slow SQE
       reads pace the controller; over 40 rounds each class gets its weight in fetch reads
       within one grant), ``urgent_bound_0``, ``urgent_bound_1`` and ``urgent_bound_3`` (all
       128 I/O SQs 64 deep, weighted commands held at the FTL so that contexts and landing
       space run short, the urgent doorbell rung at random points with 0, 1 or 3 other
       urgent SQs non-empty; each fetch is held to the cycle bound of the urgent bound and
       the worst figure is printed), ``wrr_disabled`` (a build with ``WRR_EN`` 0 reads CAP.AMS
       0 and refuses CC.AMS 001b with CSTS.CFS)
   * - resets under full load
     - ``cc_disable_1000`` (CC.EN cleared with 1,000 commands and at least 128 host reads in
       flight), ``reset_load_cc``, ``reset_load_shn_normal``, ``reset_load_shn_abrupt``,
       ``reset_load_nssr``, ``reset_load_flr`` and ``reset_load_rst`` (each reset alone,
       with reads and writes from 512 B to 128 KiB on 16 queues and data moving both ways),
       ``reset_flr_in_nssr``, ``reset_flr_in_nssr_clear``, ``reset_rst_in_cc``,
       ``reset_rst_in_cc_clear`` and ``reset_cc_reenable`` (a reset during another reset's
       drain or clear). Each checks that no host address is offered from the third cycle of
       the drain, that the reset ends within the drain bound computed from the longest read,
       write, packet and abort times the run saw, the admin queue registers, a stray FTL
       completion and read beat offered during the clear and not taken, BAR0 and firmware
       reads right after the end, and traffic against the model afterwards.
   * - clear boundaries
     - ``clear_bounds_cc``, ``clear_bounds_nssr`` and ``clear_bounds_flr`` check the ports
       against the table of the interface specification (Enable, shutdown and resets, The
       clear at the ports). In each reset the FTL model acknowledges the abort in a cycle the
       test chooses (A), and two rounds make offers in A + 1 and A + N + 1, then in A + 2 and
       A + N + 2: a BAR0 read of CSTS with a doorbell write to SQ 200, a firmware read of GEN
       with a completion post, and an FTL completion and read beat of a tag with no command.
       Each offer must be taken in its own cycle, the FTL beats only outside the clear. GEN
       must read the new generation at both points, CSTS.RDY must read 0 only in A + N + 2,
       the doorbell must raise EVT_DB_NO_QUEUE only after the clear, both posts must read
       rejected as stale and count in ERR_COUNT, and ``ep_flr_done`` must pulse in A + N + 2
       alone for a function-level reset and never otherwise. A monitor fails the run on a
       host address from A + 1 until the re-enable, on an FTL command, write or pause valid
       from A + 1 to A + N + 2, and on an FTL or host R and B ready against the table. The
       host then enables the controller again and runs commands against the model.
       ``clear_bounds_shutdown`` makes the same offers at the CC.SHN write, at SHST 01b, in
       the cycle after the flush, at the flush completion and in the cycle after SHST 10b,
       with two Writes and two Reads held at the FTL, and each must be taken as in normal
       operation. ``clear_stale_post`` (DR-19) holds an AER and a Get Log Page over a CC.EN
       clear and posts a transfer and a completion with their old handles inside the clear
       and again in A + N + 2. Each must read rejected as stale and count in ERR_COUNT,
       no host memory may change and no CQE may come, and one new admin command must then
       complete once. ``clear_late_count`` (DR-20) fills the contexts outside the reserve
       from four weighted SQs with the FTL holding every completion, then rings two of them
       together and an urgent SQ 0, 40 or 2,000 cycles later. The urgent fetch must meet the
       urgent bound with k = 0, the weighted commands may hold no context of the reserve
       and must have taken their whole share, and no SQE read may exceed a burst, the max
       read request size or a 4 KiB page. ``clear_walk_start`` and
       ``clear_walk_start_seed2`` (DR-21) start the design from a random state, write CC.EN
       during the clear walk after ``rst_n``, and ring two admin commands back to back as soon
       as CSTS.RDY reads 1, which must not be inside the walk, then an I/O command, all
       against the model. ``clear_rst_valids`` (DR-22) drops ``rst_n`` in mid-traffic with
       every input valid and ready driven high, and fails unless some handshake output was
       high in the cycle before and the ``tb_top`` assertion saw at least 8 cycles of
       ``rst_n`` low, then brings the controller up again. ``clear_post_edge`` holds a
       vendor admin command in firmware and posts its completion (CPL_STATUS), then its
       transfer (XFER_CTRL), once in each of A - 3 to A + 5, each in a CC.EN clear of its
       own with the abort acknowledge in a cycle the test chooses. Both AXI4-Lite channels
       are offered in one cycle, and the test fails unless the later beat is taken in that
       cycle. A post taken up to A must leave CPL_RESULT or XFER_STATUS at zero from A + 4 and
       after the clear, with no ERR_COUNT step and no ``EVT_STALE``. One taken from A + 1 must
       read rejected as stale, step the stale count of ERR_COUNT once and raise one
       ``EVT_STALE``. The other result register must read zero after the clear, the clear
       monitor runs in every trial, and no new host address may be offered from the fourth
       cycle after the BAR0 data beat that clears CC.EN. The tests sit in
       ``dv/tests/unv_tb_clear_tests.svh``.
   * - fused commands
     - ``fused_two_pairs`` (overlapping pairs on two SQs, exactly one Compare matches and the
       other is issued after the winning Write completes), ``fused_with_writes`` (plain
       overlapping writes before and after a pair, in FTL order), ``fused_errors`` (a failed
       Compare, a missing or lone half, FUSE 11b, halves that differ), ``fused_lock_full``
       (eight pairs against four lock entries with slow FTL completions, then four pairs on
       four SQs with the FTL holding every Write completion and a fifth pair and plain writes
       over held and free ranges behind them; it counts the pairs whose Compare reached the
       FTL while the fifth waits and fails unless the table was full, and checks that each
       Compare waits for the Writes issued before it in its lock buckets, and the fifth for
       a free entry, and no longer, and that the writes on free ranges go past the parked
       fifth pair and the parked overlapping write), ``fused_lock_order`` (the same case,
       with the count printed but not checked), ``fused_smoke`` (a matching pair, a failed
       Compare ending its Write with 0/09h, halves naming different ranges, a first half
       followed by a plain Read and a lone second half, plain writes around a pair on the same
       range, a first half left waiting when its SQ is deleted), ``fused_reset``
       (CC.EN cleared with pairs waiting, then the same ranges again)
   * - wait list
     - ``park_hol`` (4 KiB reads and writes on two other SQs while a pair waits 20,000
       cycles on a write held by the FTL; fails below 95 % of the CQEs of the same window
       without the pair), ``park_two_pairs`` (two pairs and a plain write on one range from
       three SQs behind a held write), ``park_full_list`` (a full wait list of writes on a
       held range at arbitration burst 1, a pair's Write fetched after them),
       ``park_abort`` (an Abort of a parked Write and of a draining Compare),
       ``park_shutdown_fused`` (CC.SHN set while a first half waits and its second half's
       fetch is outstanding: the pair runs, a lone first half gets 0/0Ah)
   * - abort
     - ``abort_smoke`` (Aborts that find nothing: a finished command, an unknown CID, SQ 0
       and a missing SQ, and the reused CID then runs normally), ``abort_in_sq`` (an Abort of a
       command held in its SQ by a full CQ, aborted where it is delivered),
       ``abort_cases`` (a command still in its SQ, one waiting for FTL issue, one already
       issued, a completed CID reused, SQ 0 and a missing SQ), ``abort_slots`` (four Aborts
       waiting and a fifth refused), ``abort_unfetched`` (an Abort of a command behind a full
       CQ gives up after 65,536 cycles with DW0 1, all four slots can be armed again, and the
       command then runs), ``abort_waiting`` (an Abort of a write parked behind a held entry,
       and of a Compare that holds its entry while it waits for an earlier write, whose Write
       gets 0/09h, and a pair on the range runs afterwards), ``park_abort_timeout`` (an Abort
       behind a full CQ completes with DW0 1 after its time-out)
   * - wait list, more cases
     - ``park_rate`` (background 4 KiB reads and writes on two SQs keep at least 90 % of
       their rate alone while a pair's Compare waits 20,000 cycles for a held write, and
       while a plain write waits for a held entry), ``fused_three_sq`` (two pairs and a
       plain write on one range from three SQs, with both Compares carrying the old data:
       the first matches, and the second must see the plain write delivered ahead of it),
       ``fused_wait_full`` (at arbitration burst 1, a first half, nine writes in its range
       from nine SQs, and its second half last, once freely and once behind a pair that
       holds the range, so the writes fill the wait list), ``fused_lock_shared`` (a full lock
       table with two pairs in one bucket, a fifth pair held for a free entry, then an Abort
       of a Compare that holds its entry while its bucket drains, and a pair on the same
       range that must still wait for that write), ``fused_write_wait_data`` (a pair compares
       against a plain write that the FTL holds), ``fused_overlap_reorder``
       (``fused_overlap`` with slow, reordered FTL completions), ``shutdown_fused_fetched``
       (CC.SHN written while a first half waits and the read of its second half is out, and
       the pair runs)
   * - list reads after the CQE
     - In every top-level test the host model fails a new read (the first cycle of ARVALID) of
       a command's PRP list pages or SGL segment pages offered after the first cycle of the
       address valid of the write that holds its CQE. A read offered earlier may still return.
       ``sgl_reftag_late_segments`` (eight Reads of 40 blocks of 512 B, PI type 1 in extended
       LBA with every check on, under an SGL of one Data Block of 200 to 700 bytes and a
       pointer in each segment, host reads 100 to 400 cycles, a wrong reference tag in one of
       the first four blocks: 2/84h), ``prp_misaligned_late_list`` (16 Reads and Writes of 64
       to 128 KiB with PRP1 not dword aligned and a PRP list, half of them chained from the
       list's first entry, ARREADY high in 30 % of cycles and valid Writes on a second SQ:
       0/13h)
   * - firmware transfers
     - ``fw_sgl_transfer`` (Dataset Management ranges moved into the firmware chunk under
       PSDT 01b and 10b, from one descriptor in the SQE up to three segments, and compared
       with the host buffer), ``fw_transfer_offsets`` (transfers of both directions at every
       4 KiB offset in a random order, the first not at offset 0, under PRP lists that chain,
       a PRP2 data pointer, an entry with an offset and SGL segments),
       ``fw_xfer_offsets`` (transfers of 4 to 128 bytes at 4 KiB
       offsets in any order: an admin command of 12 KiB under a PRP list whose first transfer
       is at 8,192, one of 20 KiB at 0, 12,288 and 4,096, the same to the host, I/O commands
       under an SGL of three segments in both directions, and a command on a context that an
       earlier command left at offset 8,256. Each transfer must end within 20,000 cycles with
       status 0, the window must hold the host bytes at its offset, and the host buffer must
       hold the window's bytes at the CQE)
   * - firmware registers
     - ``error_log`` (one error of each kind in the error log, the Error Information log page
       through the firmware model, and the overflow), ``aen_sources`` (each hardware event
       source in AEN_PENDING and AEN_DW0, and an AER completed with it), ``features``
       (Number of Queues, Arbitration, Interrupt Coalescing, Interrupt Vector Configuration
       and Asynchronous Event Configuration through Set and Get Features, and their reset
       values), ``lba_formats`` (the LBA format table and 32 namespaces),
       ``fw_register_reads`` (IRQ_ENABLE, CTRL, the CC and CSTS images and the completion
       registers read back), ``fw_byte_writes`` (byte writes to FEAT_ARB and to the firmware
       window each change only their own byte)
   * - max read request size
     - ``max_read_req`` (traffic at 4,096, 128, 1,024 and 2,048 bytes, every host read
       within the size and the largest above half of it below 4,096 bytes)
   * - force unit access
     - ``fua`` (reads and writes with FUA set and clear, each checked at the FTL command
       port)
   * - port rules and bound checkers
     - ``pause_resume_first`` (in a build with a read pause cap of 1, ``RD_PAUSE_UNITS`` 1, two
       to six Reads of one to three units are kept in flight while the host takes write
       addresses in 5 to 15 % of cycles and the FTL model takes each pause 300 to 2,500 cycles
       after its offer. A resume is owed while the FTL holds a pause of a tag whose Read has
       its CQE and no packet of that tag has started since the Read's FTL completion. The test
       fails when a pause is offered while a resume is owed, when a tag is still paused 5,000
       cycles after the last CQE, or when no message was offered while a resume was owed),
       ``err_addr_high`` (the first data write of a one-block Read at C15_497E_7000h answers
       SLVERR: ERR_COUNT must count one host write error, and ERR_ADDR_LO and ERR_ADDR_HI must
       read 497E7000h and C15h), ``fw_reset_all`` (from a random two-state start in the
       simulator, every firmware register but the window is read right after ``rst_n`` and
       again after the clear, and each must hold its reset value, the MBOX registers among
       them), ``drain_read_landing`` (three NSSR and three CC.EN drains, each started with at
       least 12 host reads and some host writes out while the FTL read stream is busy. Each
       drain is checked as in the reset tests, and the cycles from the last host response to
       the abort request are printed), ``reset_flr_in_cc_clear`` (a function-level reset 500 to
       1,000 cycles into the clear of a CC.EN reset under a light load: CSTS.RDY must fall
       within the drain bound and one more clear, ``ep_flr_done`` must pulse once within the
       drain bound of its request, GEN must advance by two, and CC, the admin queue registers
       and the features must read their function-level reset values), ``wait_fail_and_issue``
       (8 SQs on one CQ send Writes, Write Zeroes and fused pairs on LBA 0 or 8 with 1 to 10
       blocks, and half the Compares carry data that never matches. The FTL model holds each
       completion 50 to 400 cycles and sends them in groups of four. Each pair must end as the
       fused outcomes table gives it, no Compare may reach the FTL while an earlier overlapping
       write is open, and no overlapping command between a Compare and the FTL completion of
       its pair's Write. The media are not checked, because the order in which the SQs are
       served decides them), ``fw_post_in_quiesce`` (firmware posts the completion of a Get Log
       Page it holds 1 to 8 cycles after the BAR0 data beat that clears CC.EN, one reset for
       each distance. No CQE and no MSI-X message may follow, CPL_RESULT must read 0 after the
       reset, and the drain is checked as in the reset tests). They sit in
       ``dv/tests/unv_tb_corner_tests.svh``.

Units
-----

``cpl``, ``xlat``, ``dma``, ``buf`` and ``pi`` have testbenches as the requirements ask,
and ``cmd``, ``regs`` and ``ram`` have smaller ones. ``regs`` drives unv_regs, unv_doorbell
and unv_irq together.

The ``cmd`` testbench lands write units in random order, and the checker's
``a_egr_block_order`` fails when a command's units reach the egress port out of block
order. Its runs give the write direction a quota of 10 chunks, so each command may hold 5,
and ``cmd/cmd_quota1`` gives a quota of one chunk, at which each of the two generator slots
still holds one.

The PRP testbench of ``xlat`` also sends requests at 4 KiB offsets in a random order, one at
a time, each a new walk unless it goes on from the one before as unv_cmd marks firmware
transfers. A list read that holds the entry of a page before a new walk's request fails the
run, as do the checker's ``a_walk_not_behind``, ``a_skip_chain_only`` and
``a_reload_saved``.

``pi`` offers read chunks in one phase only while unv_pi asks for one, so a chunk taken
without the offer is caught. It also sends read packets cut short or run long at random, in the middle of a block
or at a block end, and checks each block report's status and the failing block's position
in the command on both streams. ``dma/dma_evt_slow`` takes a write-error event one cycle in
64 with a write error one response in four, so BREADY is held low, and checks that every
error is reported in order with its whole 64-bit address. ``dma/dma_pieces1`` and ``dma/dma_pieces2`` send about two in
three requests in pieces, the rest of each going back behind the requests queued meanwhile,
and check every landed byte, host byte and report as the other runs do. One host-to-controller
request in eight fails a host read in its first page, so that an earlier piece's failure
must reach the last piece's report, and every run checks that a failed host read is told on
``fail_valid`` before its request reports.

The buffer models of ``pi`` and ``dma`` put every write into their RAM image one to six
cycles after taking it, in order on each port, and report it then as the buffer does. ``pi``
fails when a landing strobe names a piece with a word still waiting, and checks the words
and tuple of every block report in the image. ``dma`` gives each piece a taken strobe and a
landing strobe one to eight cycles later, fails when a buffer read meets a piece that has not
landed, and checks every host-to-controller report against the image. ``buf`` fails when the
landing, FTL ingress or PI ingress port has reported fewer writes than it took once traffic
has stopped, and its checker when a port reports more. At the top level ``unv_landed_chk``
fails when a read of the host write side, FTL egress or egress PI port meets an older write
to its word that is still queued or merging in its bank.

The scenario ``no_stall`` of ``xlat/xlat_sgl_seed1`` to ``_seed3`` gives a read request 41
descriptors in two segments, the second held for 600 cycles. It fails when a later PRP
request of either direction, sent after the walk has used up its queue, takes more than 100
cycles to its first segment, or when the long request was not cut in pieces. The scenario
``held_context`` sends a read of six units whose first unit waits for such a held segment,
then its five later requests at once, then a PRP request of each direction on two other
contexts, and fails when either of those takes more than 200 cycles to its first segment.
The five later requests are more than the parking places hold, so the scenario fails when
they can stop the request port. The scenario
``told_failed`` tells the translation unit of a failed data read of such a request while its
walk waits for the held segment, and fails unless the rest of the request ends within 50
cycles with 0/04h. The scenario ``walk_end`` gives a 4 KiB read a chain of 40 segments of
two descriptors (a 512 B Data Block and the pointer to the next) and fails on any segment
read of the chain, other than one already offered on the port, after the gate's end of its
context, or after a failed data read of a second such read was told. ``xlat/xlat_seed1`` to
``_seed3`` fail on any list read of a command whose PRP1 is not dword aligned, in either
direction. The ``cmd`` testbench holds ``list_wait`` high in a fifth of cycles and fails
when a new completion request follows a cycle with it high, or comes before its context's
end was sent to translation. Eight mixes of a read and a write on 512 B blocks with PI, in extended
LBA and with separate metadata, from MPTR or through a metadata SGL, use descriptors of 1
to 64 bytes, so that requests are cut inside a block's data, inside its PI and in the
metadata walk. They fail below 20 cuts (each seed makes about 60), and every byte is checked
against the reference walk as in the other scenarios.

``buf/buf_landing_mix`` and ``buf/buf_landing_mix_seed3`` give the buffer the access
pattern of the top level: landing words from eight interleaved 16-word runs, each word from
a run picked at random, while the source, egress and ingress streams ask for consecutive
words every cycle. Each fails when any of the four streams takes fewer than 0.75 words a
cycle, and every landed word is then read back and checked.

``buf/buf_stream_alone`` runs each of the four streams alone for 4,000 cycles and fails below
0.99 words a cycle. ``buf/buf_race`` and ``buf/buf_race_seed5`` put every port on one data
word and one PI word, with every write partial and no idle cycles, and check each read
against the order in which the requests were accepted. They also count merges that meet
back to back on one word and source reads held by a queued ingress write, and fail when
either is rare, so a change that stops the races also fails them.

Deliberate test bugs
--------------------

These are deliberate test bugs, applied to a copy of the tree and never to the design. The
mutant table in ``dv/mutants/table.rst`` holds only drawn one-line faults, so hand-planted
bugs are listed here.

No assertion bounds a command's wait for its CQE, because the specification gives no such
bound, so a CQE that never comes must be caught by the testbench's end-of-test checks
(``drain`` and ``check_quiet`` in ``dv/tb``). To show that they do, we ran a copy of the
tree (``git archive HEAD | tar -x -C build/planted``) in which unv_cpl takes the completion
request of every I/O command whose CID ends in 05h and drops it. The copy's
``dv/tests/tests.txt`` gained two lines that run ``+test=prp_4k`` and ``+test=random
+seed=1`` with ``+max_cycles=2000000``, so that the drain's own 500,000-cycle limit comes
before the cycle watchdog. Both ran in the simulator with

.. code-block:: text

   python3 scripts/run_tests.py --build build/planted_run -j 2 --no-verilator \
       --sim "sim=<SIM_RUN of tools/tools.mk>" --filter 'tests/planted_(prp_4k|random)$'

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - run
     - result
   * - ``prp_4k``
     - failed: ``drain: 1 commands still outstanding after 500000 cycles`` and ``SQ 1 CID
       105 (opcode 02) never completed``
   * - ``random``, seed 1
     - failed: ``drain: 4 commands still outstanding`` and one ``never completed`` line for
       CID 105, 205, 305 and 405 of SQs 1 to 4

No assertion fired in either run. The design itself passes ``tests/prp_4k`` and
``tests/random_seed1``.

Three more copies each took one new feature out again, and the tests written for it failed
on them in the simulator:

- the error log's block index forced to zero: ``tests/pi_error_log`` reported the SLBA in
  all four entries against the failing block's LBA
- the event FIFO's dropped count never incremented: ``tests/event_overflow`` read EVT_STATUS
  80000010h against 16 events with 240 dropped
- the read packet length check off: ``tests/ftl_long_packet`` saw the read complete with
  success and no error log entry, and ``tests/ftl_short_packet`` saw no CQE for the cut
  read and ended at the cycle watchdog

Two copies of the tree took the read pauses apart, and ``tests/sgl_segment_hold_read_first``
ran on each in the simulator, seed 1. They were made from an earlier form of the pause unit,
which counted every chunk a tag holds with a cap of 2 and was always built; neither fault
depends on the count:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - copy
     - result
   * - ``ftl_rd_pause_valid`` tied low in the pause unit
     - failed: 0 background CQEs beside the held Read against 129 alone, and the FTL took
       no pause
   * - the FTL model ignoring its pauses when it picks a packet
     - failed: ``a_no_packet_while_paused`` fired 30 times, each on tag 169, before the
       run was stopped

A copy of the tree with the lock table's per-bucket epoch check forced ready
(``ready[b] = 1'b1`` in the lock unit, so a fused Compare no longer waits for the earlier
writes in its lock buckets) shows that the FTL model catches a missing write wait, since
it applies each write to its media only when it completes that write. It ran in the
simulator, seed 1, with

.. code-block:: text

   python3 scripts/run_tests.py --no-verilator --sim "sim=<SIM_RUN of tools/tools.mk>" \
       --filter 'tests/(fused_write_wait_data|fused_with_writes|fused_lock_shared|fused_overlap|fused_overlap_reorder)$'

``tests/fused_write_wait_data`` failed on it (each Compare read the held write's old data and
ended with 2/85h), and so did ``tests/fused_with_writes`` and ``tests/fused_lock_shared``.
``tests/fused_overlap`` and ``tests/fused_overlap_reorder`` passed on it, because lock entries
keep overlapping pairs apart. On the design before the wait list, the same fault written as
the lock's drained output tied high gave the same failures and passes, apart from
``fused_lock_shared``, which was not run there.

Two more copies check the translation unit's held store. In one, every request entering the
store was made the head of its context's list at once (``held_head[held_free] <= 1'b1``),
so a context's held requests could leave out of order. All six ``xlat/`` runs failed on it
in the simulator, seed 1, on the checker's ``a_port_order`` and on the testbenches' segment
order checks. The other is the design before the store, with the scenario ``held_context``
added: ``xlat/xlat_sgl_seed1`` failed there, the other contexts' first segments coming 589
and 601 cycles after they were sent, behind the held segment read.

Two more copies took the landing reports out again, and the unit tests failed on them in the
simulator, seed 1:

- unv_pi's landing queue releasing each piece as soon as it is taken: ``pi/pi_random``
  failed with ``chunk 27 reported 1 pieces landed while word 15 still waits`` and 8,406
  errors in all
- unv_dma's buffer-read queue ignoring the landing count: ``dma/dma_seed1`` failed with
  ``buffer read of chunk 4 data word 0 with 0 pieces landed``

Coverage
--------

``make coverage`` runs every unit and top-level test in Verilator built with
``--coverage-line --coverage-user``, merges the points of all runs over every instance and
testbench, and reports lines and branches for the whole design and for each unit (a folder
of ``rtl/``). The target is 90 % of lines and 90 % of branches, for the design and for each
unit.

- A line is a source line inside a statement block that Verilator counts (``v_line``
  points), hit when any block holding it ran.
- A branch is a ``v_branch`` point: the taken and the not-taken arm of every ``if``
  (with an implied ``else``) and both arms of every ``?:``. ``case`` items are counted as
  lines. Expression coverage (``--coverage-expr``) is not part of the figure.
- ``dv/coverage/exclusions.txt`` is the one list of what is left out, each with its reason:
  the bound checkers, the SRAM macro models and the testbenches. A unit below the target
  gets tests, not exclusions.

The cover points below are SVA ``cover property`` statements in
``dv/tb/unv_tb_covers.svh``, observed at the top's ports. The report lists each by name with
its hit count over the top-level runs, and a point that no run hits fails the target.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - area
     - cover points
   * - bring-up and queues
     - ``c_bar0_doorbell_write``, ``c_bar0_register_read``, ``c_sqe_fetch_single``,
       ``c_sqe_fetch_burst`` (one read of several SQEs), ``c_cqe_write``, ``c_msix_write``
   * - PRP and SGL
     - ``c_list_read`` (a PRP list or SGL segment read), ``c_data_read_interleaved`` (read
       data of two IDs interleaved)
   * - errors and backpressure
     - ``c_host_read_error``, ``c_host_aw_stalled``, ``c_host_ar_stalled``,
       ``c_ftl_cmd_stalled``, ``c_ftl_error_completion``
   * - FTL commands
     - ``c_ftl_read``, ``c_ftl_write``, ``c_ftl_write_zeroes``, ``c_ftl_flush``,
       ``c_ftl_compare``, ``c_ftl_fua``
   * - protection information and data streams
     - ``c_ftl_pi_command``, ``c_ftl_write_pi_tuple``, ``c_ftl_write_abandon``,
       ``c_ftl_read_block_end`` (a block end inside a packet)
   * - resets and firmware
     - ``c_ftl_abort``, ``c_flr_done``, ``c_subsys_reset``, ``c_fw_irq``, ``c_fw_write``

Planned
-------

These tests wait for features that are not built yet or for more environment:

- Interrupt coalescing by threshold and time, MSI and INTx at the top level.
