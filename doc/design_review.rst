Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the
plan. They worked concrete cases through it and reported the faults they could show, each
with its failing case. A second review of the plan later added six cases. This note keeps
the result. A test name is ``<folder>/<name>`` as ``make test`` runs it. A proof is a line of
``dv/formal/proofs.txt`` run by ``make formal``, and a protocol model runs under
``make model``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 7 27 8 28 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Two completions to one CQ a cycle apart read the same tail, and the second CQE
       overwrites the first.
     - high
     - The CQ slot is taken in one read-modify-write stage with same-CQ forwarding, and the
       full check counts slots taken but not yet written.
     - proof ``cpl_order`` (bounded, depth 20); ``tests/cq_burst_2``,
       ``tests/cq_burst_16``, ``tests/pm_pipe1_2``, ``tests/pm_pipe1_16``;
       ``cpl/cpl_seed1``
   * - DR-2
     - An SQ holding one SQE is granted again before its fetch head moves, and the SQE is
       fetched twice.
     - high
     - The fetch head advances at grant and the SQ is masked until the new head reaches the
       arbiter.
     - proof ``fetch_tail`` (bounded, depth 26); ``tests/sq_single_doorbells``,
       ``tests/pm_pipe2``
   * - DR-3
     - A tail doorbell writes back a whole queue-context row and rolls the fetch head back.
     - high
     - Static fields in RAM written only by firmware. Every pointer is a flop array with one
       writer.
     - protocol model ``unv_queue_pipe``; ``tests/doorbell_races``, ``tests/pm_pipe3``
   * - DR-4
     - The last entry of a PRP list page is taken as a chain pointer although it is the last
       data pointer.
     - high
     - The last entry chains only when more than one page of data remains.
     - ``xlat/xlat_seed1``, ``xlat/xlat_seed2``, ``xlat/xlat_seed3``; ``tests/prp_128k``
   * - DR-5
     - A firmware completion overtakes its Identify data.
     - medium
     - Firmware completions pass the per-context gate, which waits for every transfer of
       the context.
     - ``tests/init_with_reads``; ``cmd/cmd_random``
   * - DR-6
     - A write that fails in mid-transfer never ends at the FTL, and its context leaks.
     - high
     - An abandon bit in the write stream. The FTL completes the tag once and the CQE
       carries the first error.
     - ``tests/read_errors``, ``tests/write_fail_reuse``; ``cmd/cmd_random``
   * - DR-7
     - The reset drain hangs on an FTL beat without a chunk, or takes a stale beat after the
       reset.
     - high
     - The FTL read stream and completion port drop every beat from the abort request to the
       acknowledge, and clearing starts after the acknowledge.
     - proof ``drain_bound`` (bounded, depth 200, with the units' drain promises assumed and
       each promise asserted in every top-level test); ``tests/cc_disable_traffic``,
       ``tests/cc_disable_1000``, ``tests/reset_load_cc``, ``tests/reset_load_nssr``,
       ``tests/reset_load_flr``, ``tests/reset_load_rst``
   * - DR-8
     - A firmware handle from before a reset lands on a reused context.
     - high
     - Every firmware handle carries the reset generation, and stale ones are rejected and
       logged.
     - ``tests/fw_stale_handle``
   * - DR-9
     - A read cannot reach its CQE address within 12 cycles of the FTL completion, because
       its last unit goes to the host only after the whole packet.
     - high
     - A read unit's segments are made when its packet takes its chunk. unv_dma holds them
       and lets each 512 B piece's writes go as it lands, ahead of its block's check. The
       gate opens a read once its last unit is issued to the write splitter, which keeps
       CQEs behind the pieces it holds, and its last block is checked. unv_cpl reads the CQ
       base from a hint given at the FTL completion.
     - ``tests/latency`` fails on any figure above 12: 10 cycles for a 4 KiB read at the
       512 B format, 8 at the 4 KiB format, and 7 for a 4 KiB write at both, without PI.
       ``tests/latency_formats`` measures the same with PI type 1: 9 cycles at the 4 KiB
       format, and 14 at the 512 B format, a listed miss. ``tests/read_cut`` and the
       ``tests/read_cut_*`` tests check the CQE against its data. ``dma/dma_seed1`` to
       ``dma/dma_seed3`` check the release, the drop after a failed block and the CQE order
       at unit level.
   * - DR-10
     - Misaligned host reads need two read-modify-writes a beat and overload the banks.
     - high
     - Per-tag leftover bytes in 1R1W register files, and split points on buffer words.
     - ``dma/dma_seed1``, ``dma/dma_seed2``, ``dma/dma_seed3`` (interleaved misaligned
       tags); ``tests/throughput_pi_extended``, which reaches 15.83 GB/s host to
       controller against 13.5.
   * - DR-11
     - WRR reads fill the fetch landing buffer, and an urgent doorbell waits about 600
       cycles.
     - medium
     - The admin and urgent reserve holds landing space for one maximal burst as well as tags
       and contexts.
     - ``tests/urgent_bound_0``, ``tests/urgent_bound_1``, ``tests/urgent_bound_3`` (all 128
       I/O SQs 64 deep, worst 17, 15 and 37 cycles against 40, 942 and 2,731);
       ``tests/urgent_bound``
   * - DR-12
     - A separate read for every 8-byte PI piece needs more than the link carries.
     - medium
     - unv_dma joins host-contiguous segments into one read and routes bytes per segment.
       The write side joins the host-contiguous pieces of a read unit into writes up to the
       max payload size, so a block's data, its PI and the next block's data go in one
       burst, and routes bytes per piece.
     - ``dma/dma_perf`` reports 1.19 reads and 1.14 writes per 512 B block in extended LBA
       at unit level, against 2.99 writes before joining. ``dma/dma_join1`` to
       ``dma/dma_join3`` check every write of extended-LBA and per-block separate-metadata
       reads against the expected joined bursts. The top-level count per block is not
       measured on this branch.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 7 27 8 28 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - A write that fails frees its context while later units still hold data, and those
       units leave for the FTL under the tag of the next command.
     - high
     - The gate also waits until every unit the command took has landed and has been sent
       or discarded. Units go to unv_pi one per context at a time, so none follows an
       abandon.
     - ``tests/write_fail_reuse``; ``cmd/cmd_random``
   * - R2-2
     - Deleting a queue does not wait for its commands, which later write to freed memory.
     - high
     - unv_cpl counts each SQ's fetched commands without a CQE, and firmware completes a
       delete only when that count is zero.
     - ``tests/delete_busy_sq``
   * - R2-3
     - Two overlapping fused Compare and Write pairs both succeed or deadlock.
     - high
     - A pair waits at the issue stage, before it takes a lock entry or issues its Compare,
       until no held entry overlaps its range, and then waits for every write issued before
       it in its lock buckets (write epochs by LBA region). Its own Write bypasses the lock
       through the fused hold.
     - unit test ``cmd/lock_random``; ``tests/fused_lock_full`` (four pairs hold the
       table); ``tests/fused_smoke`` (pairs against plain writes
       before and after them); ``tests/fused_overlap`` (two pairs on one range from two SQs,
       exactly one Compare matches)
   * - R2-4
     - One full CQ takes every context and stops all other queues, admin included.
     - high
     - An SQ is granted only while its CQ's free slots cover the commands already fetched
       for it, and admin has a context reserve of its own.
     - protocol model ``unv_queue_pipe`` (variant without the check fails);
       ``tests/full_cq_isolation``, ``tests/pm_pipe4``
   * - R2-5
     - An abort slot armed after its command completed never resolves and aborts a later
       command with the same CID.
     - medium
     - A slot counts the SQEs before the tail it recorded and matches only those. It
       finishes as not aborted when they have all been delivered and none is left before
       FTL issue.
     - unit test ``cmd/abort_random``; ``tests/abort_smoke`` (an Abort of a completed
       command whose CID is then reused); ``tests/abort_in_sq`` (a command held in its SQ by
       a full CQ, and more Aborts than slots); ``tests/abort_cases`` (a command still in its
       SQ, one waiting for FTL issue, one already issued, a completed CID reused);
       ``tests/abort_slots``. An Abort racing its command's CQE is not tested.
   * - R2-6
     - Shutdown never finishes while an Asynchronous Event Request is outstanding.
     - high
     - Shutdown does not wait for AERs held by firmware or for completions waiting only for a
       CQ slot.
     - ``tests/shutdown_with_aer``; ``tests/shutdown_full_cq`` reaches SHST 10b with a full CQ,
       but the fetch credit of R2-4 keeps any completion from waiting for its slot, so the
       waiting case itself is not produced
