Test plan
=========

Every test runs under ``make test`` in the simulator and in Verilator, with its bound
checkers on. Unit testbenches check their unit against a model of their own, and the
top-level tests check every CQE, the host memory image and the FTL media against the
transaction-level model in ``dv/tb``. The list of tests is in each folder's ``tests.txt``.

Top level
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - area
     - tests
   * - bring-up
     - ``init_sequence`` (the initialization sequence of "Understanding NVMe over PCIe",
       section 6.4), ``init_with_reads`` (no admin CQE before its data), ``enable_early``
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
     - ``read_errors``, ``write_fail_reuse``, ``compare_mismatch``, ``io_opcodes``
   * - firmware
     - ``firmware_paths``, ``delete_busy_sq``, ``fw_stale_handle``, ``fw_irq_clears``,
       ``fw_reset_values``
   * - resets and shutdown
     - ``reset_traffic``, ``flr_mid_traffic``, ``nssr_mid_traffic``, ``cc_disable_traffic``,
       ``cc_disable_one_write``, ``shutdown_with_aer``, ``shutdown_full_cq``
   * - buffer quotas
     - ``write_quota_16``
   * - random
     - ``random_seed1``, ``random_seed2``, and ``init_random_start`` and
       ``prp_4k_random_start``, which start the design from a random two-state value in the
       simulator (Verilator starts every test from random values)
   * - protocol model cases
     - ``pm_msg1``, ``pm_msg2``, ``pm_msg3``, ``pm_pipe1_2``, ``pm_pipe1_3``,
       ``pm_pipe1_16``, ``pm_pipe2``, ``pm_pipe3``, ``pm_pipe4``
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
       read error, PSDT 11b)
   * - protection information
     - ``pi_type1``, ``pi_type2``, ``pi_type3`` (each type on 512 B and 4 KiB formats, in
       extended-LBA and separate layout, PRACT off and on, writes read back and reads of
       preloaded blocks under an application tag mask), ``pi_errors`` (a guard, an
       application tag and a reference tag error in a write and in a read in both layouts,
       no host byte of a later block, the escape values, type 3
       reference tags never checked), ``pi_error_log`` (the error log entries of PI errors)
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
       sequential reads and writes mixed evenly on four SQs, 512 B payloads and read
       requests, 600 cycles of host latency with data out of order between IDs, the FTL at
       full rate, PI type 1 on 512 B + 8 B (or none). Data bytes each way are counted over
       40,000 cycles after 6,000 of warm-up, PI not counted, and each figure must reach
       13.5 GB/s. Over the same window each test counts the read and write requests into the
       commands' buffers and divides each by the 512 B blocks moved that way. Each ratio must
       stay at or below 1.25. With 512 B payloads and read requests, a 4 KiB unit of eight
       blocks carries 4,160 B in extended LBA (4,096 B and a 64 B metadata piece with
       separate metadata), so it needs at least nine requests, 1.125 a block, and a little
       more where a cut misses a 512 B boundary. A PI piece moved as a request of its own
       brings the ratio near two.
   * - joined host writes
     - ``join_reads`` (idle 4 KiB reads on PI type 1, 512 B blocks, in extended LBA and with
       separate metadata, at 128 B, 256 B and 512 B payloads and at buffer offsets 000h, 040h
       and 1F8h). The data writes of each read must number exactly the fewest that its
       buffer allows, cutting each host range at 4 KiB pages and at the payload size, and
       the scoreboard checks every buffer byte at the CQE.
   * - arbitration
     - ``wrr_class_shares`` (high, medium and low backlogged with Flush commands while slow SQE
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
       a free entry, and no longer), ``fused_lock_order`` (the same case, with the count
       printed but not checked), ``fused_reset``
       (CC.EN cleared with pairs waiting, then the same ranges again)
   * - abort
     - ``abort_cases`` (a command still in its SQ, one waiting for FTL issue, one already
       issued, a completed CID reused, SQ 0 and a missing SQ), ``abort_slots`` (four Aborts
       waiting and a fifth refused)
   * - firmware registers
     - ``error_log`` (one error of each kind in the error log, the Error Information log page
       through the firmware model, and the overflow), ``aen_sources`` (each hardware event
       source in AEN_PENDING and AEN_DW0, and an AER completed with it), ``features``
       (Number of Queues, Arbitration, Interrupt Coalescing, Interrupt Vector Configuration
       and Asynchronous Event Configuration through Set and Get Features, and their reset
       values), ``lba_formats`` (the LBA format table and 32 namespaces)

Units
-----

``cpl``, ``xlat``, ``dma``, ``buf`` and ``pi`` have testbenches as the requirements ask,
and ``cmd``, ``regs`` and ``ram`` have smaller ones. ``regs`` drives unv_regs, unv_doorbell
and unv_irq together.

``buf/buf_landing_mix`` and ``buf/buf_landing_mix_seed3`` give the buffer the access
pattern of the top level: landing words from eight interleaved 16-word runs, each word from
a run picked at random, while the source, egress and ingress streams ask for consecutive
words every cycle. Each fails when any of the four streams takes fewer than 0.75 words a
cycle, and every landed word is then read back and checked.

Planned
-------

These tests wait for features that are not built yet or for more environment:

- Interrupt coalescing by threshold and time, MSI and INTx at the top level.
