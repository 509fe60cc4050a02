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
   * - latency targets
     - ``latency``
   * - arbitration
     - ``wrr_weights`` (high, medium and low backlogged with Flush commands while slow SQE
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
       ``reset_flr_in_nssr``, ``reset_rst_in_cc`` and ``reset_cc_reenable`` (a reset during
       another reset's drain or clear)
   * - fused commands
     - ``fused_two_pairs`` (overlapping pairs on two SQs, exactly one Compare matches and the
       other is issued after the winning Write completes), ``fused_with_writes`` (plain
       overlapping writes before and after a pair, in FTL order), ``fused_errors`` (a failed
       Compare, a missing or lone half, FUSE 11b, halves that differ), ``fused_lock_full``
       (eight pairs against four lock entries with slow FTL completions), ``fused_reset``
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

Planned
-------

These tests wait for features that are not built yet or for more environment:

- The 13 KB read split into 3 KB, 4 KB and 4 KB regions with four SGL descriptors, and the
  other SGL descriptor and error cases.
- Protection types 1, 2 and 3 on 512 B and 4 KiB formats in both layouts, PRACT insert and
  strip, and guard, application and reference tag errors at the top level.
- Interrupt coalescing by threshold and time, MSI and INTx at the top level.
- The 13.5 GB/s throughput run in extended LBA with PI, reporting reads per 512 B block.
