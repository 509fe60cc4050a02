Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the
plan. They worked concrete cases through it and reported the faults they could show, each
with its failing case. A second review of the plan later added six cases, a review of later
plan changes six more, and a review of the registered clear five more. This note keeps the
result. A test name is ``<folder>/<name>`` as ``make test`` runs it. A proof is a line of
``dv/formal/proofs.txt`` run by ``make formal``, and a protocol model runs under ``make
model``.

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
     - ``tests/latency`` (PI off) and ``tests/latency_formats`` (PI off and type 1) fail on
       any 4 KiB read or write at the 512 B or 4 KiB format that takes more than 12 cycles
       (README, Measured results). ``tests/read_cut`` and the
       ``tests/read_cut_*`` tests check the CQE against its data. ``dma/dma_seed1`` to
       ``dma/dma_seed3`` check the release, the drop after a failed block and the CQE order
       at unit level.
   * - DR-10
     - Misaligned host reads need two read-modify-writes a beat and overload the banks.
     - high
     - Per-tag leftover bytes in 1R1W register files, and split points on buffer words.
     - ``dma/dma_seed1``, ``dma/dma_seed2``, ``dma/dma_seed3`` (interleaved misaligned
       tags); ``tests/throughput_pi_extended``, which fails below 13.5 GB/s either way
       (README, Measured results).
   * - DR-11
     - WRR reads fill the fetch landing buffer, and an urgent doorbell waits about 600
       cycles.
     - medium
     - The admin and urgent reserve holds landing space for one maximal burst as well as tags
       and contexts.
     - ``tests/urgent_bound_0``, ``tests/urgent_bound_1``, ``tests/urgent_bound_3`` (all 128
       I/O SQs 64 deep, each failing past the bound its run computes; README, Measured
       results);
       ``tests/urgent_bound``
   * - DR-12
     - A separate read for every 8-byte PI piece needs more than the link carries.
     - medium
     - unv_dma joins host-contiguous segments into one read and routes bytes per segment.
       The write side joins the host-contiguous pieces of a read unit into writes up to the
       max payload size, so a block's data, its PI and the next block's data go in one
       burst, and routes bytes per piece.
     - ``dma/dma_join1`` to ``dma/dma_join3`` check every write of extended-LBA and
       per-block separate-metadata reads against the expected joined bursts.
       ``dma/dma_perf`` reports the reads and writes per 512 B block of extended LBA at unit
       level, and the throughput tests fail above 1.25 host requests per 512 B block
       (README, Measured results).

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
     - A pair waits in the issue stage's wait list, before it takes a lock entry or issues
       its Compare, until no held entry overlaps its range, and then waits for every write
       issued before it in its lock buckets (write epochs by LBA region). Its own Write
       waits for the Compare in the wait list and is never held by its own entry.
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

Review of the later plan changes
--------------------------------

One reviewer later read the requirements and the changed plan sections: parked commands,
the buffer's request queues, the bounded Abort and the bounded SGL segments.

.. list-table::
   :header-rows: 1
   :widths: 7 27 8 28 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-13
     - With parking, C1 takes its lock and issues, FW1 parks behind it, and C2 on the same
       range finds no earlier write and issues, so both Compares read the old data. Holding
       C2 behind FW1's lock entry instead deadlocks once FW2 parks behind FW1.
     - critical
     - A pair counts as a writer of its range. Its Compare parks while a held entry or an
       older parked command overlaps it and takes its entry from the wait list only then.
       A command that overlaps a parked Compare inherits the Compare's entry when it is
       taken, so it stays behind the pair after the Compare leaves the list.
     - ``cmd/park_cases`` (two pairs and a plain write on one range from three SQs behind a
       write held by the FTL, with reads and writes elsewhere issued while they wait);
       ``tests/park_two_pairs`` (the same at the top level, exactly one Compare matching the
       held write's data); ``tests/park_hol`` (reads and writes on other SQs must complete
       95 % of the CQEs they complete without the pair, in 20,000 held cycles);
       ``tests/fused_three_sq`` (two pairs and a plain write on one range from three SQs,
       the FTL holding completions, each Compare checked against the data it must see).
   * - DR-14
     - C1 takes its lock entry, writes over it fill the wait list, one more stalls the head
       of the issue stage, and C1's Write behind it can never issue.
     - critical
     - A pair takes its entry only with both halves at the issue stage, and its Compare
       leaves the head only when two list entries are free, the second kept for its Write.
     - ``cmd/park_cases`` (a full list of writes on a held range, one more at the head and a
       second pair behind it; a Compare waiting at the head with one entry free); the
       assertions of ``unv_cmd_issue_chk``; ``tests/park_full_list`` (the same at
       arbitration burst 1, the pair's Write fetched after the writes);
       ``tests/fused_wait_full`` (a first half, nine writes on its range from nine SQs and
       its second half last, at arbitration burst 1, once freely and once behind a pair
       that holds the range).
   * - DR-15
     - A one-entry request register halves every buffer stream. With the landing stream
       alone, ready is low in the cycle after each accept, so it moves 0.5 words a cycle.
     - high
     - Every port has a two-entry request queue, and its ready flop means that the queue
       holds at most one request in the cycle.
     - ``buf/buf_stream_alone`` (each stream alone, at least 0.99 words a cycle);
       ``buf/buf_landing_mix`` and ``buf/buf_landing_mix_seed3`` (all four busy, at
       least 0.75 each); ``tests/throughput_nopi``, ``tests/throughput_pi_separate``,
       ``tests/throughput_pi_extended``. On a copy whose ready falls in the cycle after each
       accept (a deliberate test bug), the first two measure 0.500 and fail.
   * - DR-16
     - Two partial words of one buffer word come from two host read tags. The second
       read-merge-write reads the word while the first is between its read and its write,
       and writes back stale bytes. Likewise a source read that wins the bank ahead of a
       queued FTL ingress write returns old data.
     - critical
     - The ordering check covers every write not yet in the RAM: the queued words of every
       writing port and every read-merge-write from its read to its write-back. Requests to
       one word leave their queues in the order they were accepted.
     - ``buf/buf_race`` and ``buf/buf_race_seed5`` put every port on one data word and one
       PI word with only partial writes and no idle cycles, check every read against the
       acceptance order, and fail unless merges to one word meet back to back and source
       reads wait on queued ingress writes at least 100 times each.
       On copies with the ordering bits or the merge check removed (deliberate test bugs)
       both fail with stale words. The extended-LBA
       data tests (``tests/pi_*`` and ``tests/throughput_pi_extended``) run the top-level
       case.
   * - DR-17
     - An SGL Write's data read fails while its next-segment read-ahead is outstanding. The
       command completes, its context is reused by an SGL Read, and the old segment read
       returns and is walked as the new command's descriptors.
     - high
     - Every list and segment read carries the generation of the walk it was issued for.
       A new command restarts its walker at once and turns the old read stale, and the beats
       of a stale read are dropped before they reach the walker. The tag takes its next read
       only after the stale one's last beat.
     - unit test ``xlat/xlat_sgl_seed1`` to ``xlat/xlat_sgl_seed3`` (scenario
       ``stale_read``: a new command on the context while its old segment read takes 600
       cycles, once needing no read and once needing a read on the same tag), with the
       ``a_stale_dropped`` and ``a_one_stale`` assertions of the translation checker in every
       run. ``tests/sgl_stale_segment`` fails a data read with a segment read held by the
       host model, reuses the context and checks the new command against the model. It
       fails unless the failed command completes while the held read is still out, which
       holds because unv_dma tells unv_xlat of the failed read and the requests waiting on
       the segment read end at once.
   * - DR-18
     - A Write parks on a lock entry and then an Abort names it. The slots were compared only
       at delivery, FTL issue and completion, so the Abort timed out as not aborted and the
       Write ran later.
     - low
     - Parked commands carry the slots' candidate bits like the rest of the issue stage. A
       parked match leaves with 0/07h, the Compare's Write then gets 0/09h and its lock
       entry is released with that completion, and a match waiting for its answer holds the
       slot's time-out.
     - ``cmd/park_cases`` (aborts of a parked Write, of a parked Compare before its entry and
       of one draining with its entry); ``cmd/abort_timeout`` (a held match wins over the
       time-out); ``tests/park_abort`` (an Abort of a parked Write and of a draining
       Compare); ``tests/park_abort_timeout``; ``tests/abort_waiting`` (an Abort of a parked
       write and of a Compare draining with its entry); ``tests/fused_lock_shared`` (an
       Abort of a Compare draining while its bucket holds a write).

Review of the registered clear
------------------------------

One reviewer read the requirements and the plan's new paragraphs on the clear announced a
cycle ahead, registered unit outputs and the unit budgets.

.. list-table::
   :header-rows: 1
   :widths: 7 27 8 28 30

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-19
     - Firmware posts a transfer and a completion for an admin context during a CC.EN clear.
       The firmware slave takes them in the first cycle after the clear, before the reset
       generation has advanced, so the completion reaches the kept admin CQ with a stale
       CID.
     - high
     - The generation advances in the cycle that announces the clear's start and is never
       cleared. A post during the clear is rejected as stale, and one after it is checked
       against the new generation.
     - ``tests/clear_stale_post`` (posts quoting the old generation in the clear and in its
       first cycle after: no host memory change, no CQE, the post reads rejected as stale);
       the sequencer checker's ``a_gen_steps_on_announcement`` and ``a_gen_steps_each_clear``
       in every top-level run
   * - DR-20
     - One burst of landing space is free outside the urgent reserve and two WRR SQs wait.
       With registered outputs the arbiter grants the second SQ before the fetch unit's
       debit reaches it, and its SQEs land in the reserve.
     - high
     - unv_arb keeps the counts of fetch tags, landing space and contexts, debits a grant's
       need in the grant cycle and is credited back by the fetch unit on release.
     - ``tests/clear_late_count``, with the arbiter checker's assertions that a weighted
       grant never takes from the reserve and that the landing space never overflows in
       every top-level run; ``tests/urgent_bound_0``, ``_1`` and ``_3``
   * - DR-21
     - After ``rst_n`` from a random state, the free list, queue enables and MSI-X masks in
       RAM hold arbitrary values, and two admin commands draw one context.
     - high
     - The release of ``rst_n`` starts the clear walk without the drain. The announcement
       and every unit's clear flops reset active, so every port stays closed until it ends.
     - ``tests/clear_walk_start`` and ``tests/clear_walk_start_seed2`` (a random start, two
       admin commands as soon as the controller is ready, then an I/O command);
       ``tests/reset_idle``, ``tests/init_random_start``
   * - DR-22
     - The block is reset alone. In the first cycle of ``rst_n`` the synchronous flops still
       hold AWVALID high, the host side takes the AW, and its W beats never come.
     - low
     - ``rst_n`` gates every top-level valid as it gates the readies.
     - ``tests/clear_rst_valids`` (``rst_n`` in mid-traffic), and the testbench's assertion
       that no handshake output is high while ``rst_n`` is low, in every top-level test
   * - DR-23
     - An input with a third of the period before it leaves 1.11 ns to the first flop,
       against 1.1 ns for a 32-bit add alone.
     - low
     - Every unit output comes from the unit's own flops, so the budgets are a fifth before
       each input and a fifth for each output to leave, which leaves four fifths for the
       first stage.
     - the synthesis report of paths that cross a unit without a register (``make
       pnr-synth``), and ``make pnr`` on every unit with ``syn/unv_top.sdc`` (README, Place
       and route)
