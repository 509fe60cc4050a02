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
     - ``latency``, which fails on any figure above its target
   * - read completion path
     - ``read_cut``: reads of 512 B to 128 KiB whose last blocks land while earlier ones
       still wait for a slow write channel, reads whose packets land slowly beside writes,
       and an FTL error on a read's last block, each CQE checked against its data

Units
-----

``cpl``, ``xlat``, ``dma``, ``buf`` and ``pi`` have testbenches as the requirements ask,
and ``cmd``, ``regs`` and ``ram`` have smaller ones. ``regs`` drives unv_regs, unv_doorbell
and unv_irq together.

Planned
-------

These tests wait for features that are not built yet or for more environment:

- Two overlapping fused Compare and Write pairs on two SQs: the second pair's Compare sees
  the first pair's write and fails, and neither pair deadlocks.
- An Abort armed while its command is finishing: the Abort reports that nothing was
  aborted, the slot disarms, and a later command that reuses the CID runs.
- The 13 KB read split into 3 KB, 4 KB and 4 KB regions with four SGL descriptors, and the
  other SGL descriptor and error cases.
- Protection types 1, 2 and 3 on 512 B and 4 KiB formats in both layouts, PRACT insert and
  strip, and guard, application and reference tag errors at the top level, among them a
  guard error on a read's last block and the latency figures with protection on, and a
  random mix of reads and writes of 512 B to 128 KiB with protection on.
- Interrupt coalescing by threshold and time, MSI and INTx at the top level.
- The urgent arbitration bound with 128 queues 64 deep and 0, 1 and 3 other urgent queues.
- The 13.5 GB/s throughput run in extended LBA with PI, reporting reads per 512 B block.
- CC.EN cleared with 1,000 commands and 128 reads in flight.
