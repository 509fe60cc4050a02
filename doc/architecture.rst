Microarchitecture
=================

The controller is twelve units on one clock (``clk``) with one synchronous active-low reset
(``rst_n``). They talk through SystemVerilog interfaces in ``rtl/if``, and the shared widths,
codes and structs are in ``rtl/pkg/unv_pkg.sv``. ``unv_top`` has flat ports only. This note
describes the units as built and the rules every interface follows. What the outside world
sees is in the interface specification.

Block diagram
-------------

::

                 BAR0 (AXI4 64)                         firmware (AXI4-Lite 32)
                      |                                        |
                  unv_regs ----- ctrl ------------------------ unv_fw -- events
                   |     \                                   /  |   \
               doorbells  MSI-X                        qcfg  mbox cpl xfer  window
                   |        \                           /     |            |
              unv_doorbell   unv_irq <--+      unv_doorbell   |            |
                   |  qstate    |       |                     |            |
               unv_arb -- grant -- unv_fetch -- sqe -- unv_cmd ---- ftl cmd/cpl, read pause
                                       |               |  |   \
                                       |            xreq egr  ing
                                       |               |  |     \
                                       |          unv_xlat unv_pi --- FTL streams
                                       |               |      |
                              host AXI4 (256) ---- unv_dma -- unv_buf
                                       |               |
                                       +---- cqe, irq -+-- unv_cpl

Interface rules
---------------

We use the same handshake rules on every interface, so a unit can be read without its
partners:

- A ``valid``/``ready`` pair transfers when both are high. ``valid`` never waits for
  ``ready``, and the payload holds still until it is taken.
- A ``*_done`` or ``rsp_valid`` signal is a one-cycle pulse with no backpressure. The receiver
  always takes it, so a requester keeps room for every response it can get.
- Every output that crosses a unit boundary comes from the unit's own flops, directly or
  through a few gates (a two-way select, a byte swap), and never from an input of the unit.
  FIFO heads that leave a unit are registers (``unv_fifo`` with ``HEAD_REG``). Per-queue
  arrays in ``unv_qstate_if`` are flop arrays of their only writer. unv_dma's
  ``cqe_wr.ready`` is an AND of about seven of the unit's flops (two gate levels), kept so
  that a CQE does not lose a cycle.
- The sequencer announces every clear a cycle ahead (``clear_next`` and its siblings). Each
  unit takes the announcement into a clear flop of its own (``unv_clear_stage``), and every
  ready and valid that must be low while the unit is cleared is a flop loaded from the
  announcement. While its clear flop is high a unit accepts nothing and issues nothing.
- Because every unit output leaves from the unit's flops, the unit port budgets in
  ``syn/unv_top.sdc`` are a fifth of the period before each input and a fifth for each
  output to leave, which leaves four fifths for the first stage behind an input.
- A staging-buffer word counts as landed only once the buffer has reported its write in the
  RAM, never when the write is accepted. Host write addresses may leave on acceptance, but
  buffer reads, block reports and chunk releases wait for the report.

.. list-table:: Interfaces
   :header-rows: 1
   :widths: 18 20 62

   * - interface
     - from, to
     - content and rules
   * - ``unv_ctrl_if``
     - regs to all
     - ``run`` (enabled and ready), ``quiesce`` (reset drain: no new AXI request, no new grant,
       no new FTL command), ``ftl_discard`` (FTL abort in progress: the FTL read stream and
       completion port take and drop every beat), ``clear_next`` (the soft state is cleared
       from the next cycle, a level held for ``NUM_CTX + 64`` cycles, during which each unit
       must finish its own clearing), ``clear_start_next``, ``clear_func_next``,
       ``clear_flr_next`` and ``clear_nssr_next`` (the same announcement for the clear's
       first cycle and its kind), ``gen`` (reset generation, advanced in the cycle that
       announces a clear and never cleared by one), ``shutdown`` (CC.SHN set: no new grant,
       in-flight commands finish, then the FTL flush). Status back: ``dma_busy``,
       ``pi_busy``, ``cmd_busy`` (commands a shutdown waits for), ``flush_done``,
       ``admin_load_done``, ``fetch_cfs`` (also read by cmd for the shutdown), ``fw_cfs``.
       The announcement and every unit's clear flop reset active, so ``rst_n`` is followed
       by a clear.
   * - ``unv_db_if``
     - regs to doorbell
     - One doorbell a transfer. A 64-bit write that covers two doorbells gives two transfers,
       lower address first.
   * - ``unv_qcfg_if``
     - fw to doorbell
     - Static queue fields. Create sets the queue's valid bit and clears its host pointer.
       Delete clears the valid bit. Each pointer owner (fetch for SQ heads, cpl for CQ tail
       and phase) resets its pointer when it sees the valid bit rise. The admin pair is loaded
       through the same port when ``ctrl.admin_load`` pulses.
   * - ``unv_qstate_if``
     - doorbell, fetch and cpl to all
     - Per-queue flop arrays. Doorbell: valid, tail, size, CQ binding, priority, CQ head,
       vector, interrupt enable. Fetch: fetch head ``sq_fhead`` (advanced at grant) and
       delivered head ``sq_head`` (reported in CQEs), and ``grant_*``, a pulse for every
       fetch granted with its SQ, the SQ's CQ and its SQE count. Cpl: CQ tail and phase (advanced when a slot is
       taken), ``cq_credit`` (free slots not promised to a fetched command, saturating at
       zero, which may lag low but never high) and ``sq_busy`` (the SQ has fetched commands whose CQE write is not issued).
   * - ``unv_qbase_if``
     - doorbell to fetch, cpl
     - Base address reads from the queue context RAM, answered in order.
   * - ``unv_grant_if``
     - arb and fetch
     - A grant names an SQ, whether it may use the reserve, and the SQEs of tags, landing
       space and contexts the arbiter has debited for it (``count``). Fetch sizes the burst
       within that count (SQEs available, arbitration burst, queue wrap, 4 KiB, max read
       request, CQ credit) and pulses ``done_valid`` with the SQ once the new fetch head is
       visible in ``sq_fhead``, also when the burst came out empty. The arbiter masks an SQ
       from its grant to its ``done``. Fetch returns, from registers, what a grant left
       unused and what a delivered or dropped burst releases (``free_tags``, ``free_land``,
       ``free_ctx``), and gives the largest burst (``burst``).
   * - ``unv_rd_if``
     - fetch, xlat to dma
     - Host reads of up to 4 KiB that never cross a 4 KiB boundary, one tag each. The data
       comes back as bus beats (32-byte aligned windows) in address order per tag, with
       ``rsp_last`` on the request's last beat and ``rsp_err`` on any beat of a failed read.
       The list port's ``req_ready`` is low from a taken read until that read is on AR.
   * - ``unv_sqe_if``
     - fetch to cmd
     - SQEs in SQ order. ``ctx_free`` pulses once for every context returned to the free
       list, and fetch passes it on to the arbiter's context count. ``pending`` (a flop) is
       high while a grant may still be taken or a granted SQE is not yet delivered, and the
       shutdown flush and the drop of a waiting first half wait for it.
   * - ``unv_mbox_if``, ``unv_fwcpl_if``, ``unv_fwxfer_if``
     - cmd and fw
     - Commands handed to firmware with their context, completions posted by firmware (the
       generation is checked inside fw), and one firmware transfer at a time between the
       firmware chunk and the context's host buffer.
   * - ``unv_fwcfg_if``
     - fw to all
     - Arbitration burst and weights, MDTS, coalescing, buffer quotas and the namespace table.
   * - ``unv_xreq_if``
     - cmd to xlat
     - One request a data unit, in data order within a context. A read unit asks when its
       packet takes its chunk, ahead of the data. ``first`` restarts the walker at PRP1.
       ``ready`` is low only during a clear, in the cycle a held request goes back to the
       parking places, while the parking places open to the request's direction are full, or
       while xlat's held store is full, which the chunk count rules out in the full design.
       ``end_valid`` names a context whose completion the gate has just released, and its
       walks then make no more list or segment reads. ``list_wait`` (xlat to cmd, a flop) is
       high while a granted list or segment read may not yet be on AR.
   * - ``unv_seg_if``
     - xlat to dma
     - The request's segments, ``last`` on the final one. A request comes whole or in
       pieces, and each piece is contiguous among the segments of its direction (no other
       request of that direction inside it). Every piece but the last ends with ``last``
       and ``more``, and other requests of the direction may come between two pieces. Each
       segment carries its own buffer offset, so a piece needs nothing from the one before.
       A failed request gives one segment with ``err`` and ``last`` and no transfer.
       ``fail_valid`` (dma to xlat) names the context of a data read that failed, always
       before the request's report.
   * - ``unv_xdone_if``
     - dma to cmd
     - ``valid`` pulses once a request. Host to controller: every byte has landed in the
       buffer, reported as soon as it has, so requests of different commands report in any
       order. Controller to host: every buffer read for it has returned, so the chunk may be
       freed, in the order in which the requests' last pieces arrived on ``seg``.
       ``issued_valid`` pulses once a read unit, before its ``valid``, when the last segment
       of its last piece is in the write splitter, so a CQE offered later cannot pass its
       data.
       ``issued_drained`` says that some of its writes were dropped after a failure.
       ``open_valid`` (cmd to dma) names a context just taken by a read, whose earlier
       failures dma forgets.
   * - ``unv_bufwr_if``, ``unv_bufrd_if``
     - dma, pi to buf
     - Word writes with byte enables (a partial word is merged inside unv_buf) and word reads
       answered in order, 5 cycles after acceptance when nothing holds the request in its
       queue and later when an older access to its word or another port holds its bank.
       Ready comes from a flop and means the port's request queue has a free slot, so a
       stream alone moves one word a cycle. A write accepted in cycle t is seen by every
       read accepted after t on any port, and by no read accepted in or before t. Of two
       writes to one word accepted in the same cycle, the FTL ingress port's lands first,
       then the PI ingress port's, the window's and the landing port's. ``done`` (a flop) on
       the landing, FTL ingress and PI ingress ports counts the port's accepted writes that
       the RAM takes in that cycle, in the order the port handed them over, one at most on
       the landing port. A requester counts a word as landed only on that report, never on
       acceptance.
   * - ``unv_chunk_if``
     - cmd, pi to buf
     - Chunk grants from the write quota (cmd) and the read quota (pi). Only cmd frees chunks.
       Chunk 0 belongs to firmware and is never granted.
   * - ``unv_egr_if``
     - cmd to pi
     - Write units, each context's in block order and the contexts' in the order their host
       data landed, or one abandon beat for a tag (naming the firmware chunk). The done pulse
       comes when the packet or abandon beat has left. unv_cmd hands over one unit of a
       context at a time, so when unv_pi ends a unit with abandon no later unit of that tag
       is inside it.
   * - ``unv_ing_if``
     - pi to cmd
     - ``open_valid`` pulses when a read packet takes its chunk, before any of its blocks is
       reported. Then one report a block, once it is checked and the buffer has reported
       its data and tuple in the RAM. Cmd takes every report and writes a context's check
       settings before its FTL read command leaves.
   * - ``unv_blkchk_if``
     - pi to dma
     - The same packet opens, a taken strobe at the end of every 512 B piece with the
       count of the chunk's pieces the buffer has accepted (at a block's end its PI tuple
       too), a landing strobe with the same count once the buffer has reported those
       writes in the RAM, and a strobe for every block checked, a cycle or more after its
       last piece was taken, saying whether it passed. Write addresses may leave on the
       taken count, and buffer reads wait for the landing count.
   * - ``unv_cplreq_if``
     - cmd to cpl
     - Completions released by the gate. ``done_valid`` pulses when the CQE write is in the
       ordered write queue, and the context is freed then. ``pre_valid`` with ``pre_sqid``
       is a hint, taken from the read register of the gate's SQ table, that a completion for
       that SQ will follow. It may be dropped. ``busy`` (a flop of cpl) is high from the take
       of a completion until its CQE beat has left, and ``dma_busy`` holds from there until
       the write response. A completion in a CQ's wait list is not counted, and the shutdown
       flush waits for ``busy`` low.
   * - ``unv_hwr_if``
     - cpl, irq to dma
     - Single-beat writes accepted into the ordered write queue behind every data write
       already committed. A CQE is not accepted while the write splitter holds data pieces.
       ``beat_done`` pulses when the beat leaves on W.
   * - ``unv_irqev_if``
     - cpl to irq
     - One event for every CQE accepted by dma.
   * - ``unv_event_if``
     - doorbell, fetch, dma to fw
     - Events for the firmware event FIFO.

Units as built
--------------

unv_regs
  The BAR0 slave decodes registers, doorbells and the MSI-X region, and splits a 64-bit
  write over two doorbells into two transfers. The BAR0 readies are not gated by the clear,
  and BAR0 opens in the first cycle after ``rst_n``. A doorbell counts in the
  cycle its data beat is taken, and one taken from A to A + N + 1 is dropped without an
  event (A is the cycle the abort acknowledge is sampled, N is ``NUM_CTX + 64``).

  The sequencer walks idle, admin load, run, shutdown, quiesce, abort and clear. Every reset
  but ``rst_n`` goes through quiesce (settle 8 cycles, then wait for ``dma_busy`` and
  ``pi_busy`` to be low together), the FTL abort handshake and a clear of N cycles. It
  announces the clear in A + 1 and holds ``clear_next`` through A + N, so every unit's clear
  flop is high from A + 2 to A + N + 1. The reset generation advances in A + 1 and is never
  cleared by a soft clear, so a firmware post inside the clear is stale. CSTS.RDY reads 0
  and ``ep_flr_done`` pulses in A + N + 2. An FLR or NSSR that comes during quiesce or abort
  joins the drain, and one that comes during the clear restarts it with
  ``clear_start_next`` pulsed again, so unv_fw sees every clear begin. ``clear_flr_next``
  and ``clear_nssr_next`` tell unv_fw which reset asked for the clear, for its event. The
  release of ``rst_n`` starts the clear walk without the drain, with the announcement and
  the clear flops reset active, so no port opens before the walk ends. The drain bound holds only while the units keep the promises that the
  interface specification lists, and the top-level checker asserts each of them. The
  controller registers and the sequencer are in ``unv_regs_ctrl``, which takes the registered
  write beat and the read offset from the slave.

unv_doorbell
  A doorbell is captured in one cycle, its queue's fields are looked up in the next, and it is
  checked in the third. It then either raises an event or writes the tail or head flops in a
  fourth cycle, from registers. A head write that has not landed by the lookup or the check of
  a later doorbell to the same CQ is taken from the write stage. The base addresses of SQs and CQs are in two RAMs, each
  with one reader (fetch and cpl) and firmware as the only writer. A queue command is decoded
  to one-hot create and delete strobes as it is taken, and applied from them a cycle later.

unv_arb
  Four stages: per-SQ flags (SQ non-empty, CQ credit), requests sorted by class with the
  class choice, the winners of the nine groups of sixteen, and the grant register. Round
  robin puts every SQ into one class. Weighted round robin takes admin, then urgent, then
  high, medium and low by their credit counters, which reload together once no class with a
  request has credit left. Each class keeps its own round-robin position (group and index),
  and the last stage picks the rest of that group first, then the next group with a
  request, so the order is round robin by SQ ID.

  - A grant is loaded at most every four cycles (``LoadGap``, asserted), and only while the
    last one has been taken. By then the SQ mask, the CQ hold, the positions and the credits
    written by the previous grant have reached the group winners. Fetch takes a grant every
    other cycle at most, so this costs nothing at line rate.
  - The arbiter keeps the counts of free fetch tags, landing space and contexts that it
    grants against (DR-20). A grant debits its whole size in the cycle it is loaded, and
    fetch credits back what the burst left unused and, later, what a delivered or dropped
    burst releases, which reaches the counts 2 to 3 cycles after the release. Weighted grants
    leave a reserve of 64 SQEs of landing, two tags and ``NUM_CTX / 64 + NUM_CTX / 16``
    contexts, urgent grants may use all but the admin share of ``NUM_CTX / 64`` contexts,
    and admin grants may use everything. The size each class may take is worked out from
    the counts a cycle old, to keep the debit adders off that path. The four-cycle gap
    between grants makes this safe, since the sizes then always include the previous debit.
  - A granted SQ is masked until fetch reports its new head. Its CQ is held from the grant
    until four cycles after fetch's done, because unv_cpl's CQ credit shows a burst only
    then. Together with the counts this keeps grants from coming back empty.
  - The room of the grant's class is read in the cycle the grant is loaded. The older copy
    in the request stage only steers the class choice. The group stage also registers
    whether SQ 0 wins, which is what decides between the admin room and the class room, so
    the load of a grant does not wait for the winner's SQ ID. The group winners of all five classes are found side by side, and the
    class choice only selects one set of them.

unv_fetch
  Grant, queue state, burst limits and commit, then the read address. Tags, landing space and
  contexts come with the grant from the arbiter's counts. The commit stage sizes the burst
  within the grant's count and returns the rest. The new fetch head is written from registers
  a cycle after the commit, which keeps the burst size off the write enables of every SQ,
  and ``done_valid`` follows a cycle later too. The SQ stays masked in the arbiter until
  then. The landing buffer holds 128 SQEs, bursts are delivered in grant order, and
  a burst for a CQ waits three cycles after the previous grant to that CQ, because the CQ
  credit in unv_cpl follows a grant two cycles later.

  - The queue state stage works out the SQ's own limits: the distances to the tail and to the
    queue's end, and the least of the 4 KiB page, the burst and the CQ credit. A tail never
    passes the queue's end, so the commit stage takes the distance to the tail, or to the
    end once the tail has wrapped, and the minimum of four. A burst that reaches the queue's
    end is found by an equal compare, and the fetch head then goes to zero.
  - The credits back to the arbiter leave from registers: at the commit a grant's unused
    SQEs, and its tag when the burst came out empty, and at release a burst's tag and landing
    space, with its contexts when it was dropped. Contexts returned by unv_cmd pass through
    the same register.
  - Read responses are registered before the tag table gives the landing slot, because the
    tag arrives late from the DMA unit's routing. The slot is registered again with the data
    in front of the landing RAM. Delivery of a burst starts the cycle after its last beat is
    registered and reads from its first beat, so every beat is written before it is read
    and the extra stage adds no latency.
  - The landing read address is a register that steps with each beat read and skips a dropped
    burst. Landing space is taken and freed in grant order, so it always points at the head
    burst without a tag table lookup.
  - The burst's CQ credit is read through a one-hot CQ
    select registered in the queue state stage.
  - The landing buffer, the tag table and in-order delivery are in ``unv_fetch_land``. The
    issue, base and output queues are the shared FIFO.
  - ``pending`` is registered from the grant port's ready, the three pipeline stages, the
    tag table holding a burst, the delivery stage and the output queue. Each of these takes
    over in a cycle the one before it still covers, so the flag has no gap from a grant to
    the delivery of its last SQE, and unv_cmd's intake covers the SQE from the cycle after
    its delivery. A dropped burst leaves the tag table, so SQEs lost to a read error are not
    waited for.

unv_cmd
  Decode, issue, data and gate parts. Decode checks the namespace, the fields and the LBA
  range (the 64-bit compare over two stages, in ``unv_cmd_range``) and sends admin and
  unknown commands to the mailbox. The data part (``unv_cmd_data``) generates write units in
  ``unv_cmd_wunit`` and orders them for the FTL in ``unv_cmd_order`` (see Write units below).
  For reads it keeps a chunk table entry from the packet's open,
  and a read unit stage (``unv_cmd_runit``) turns each open into the unit's segment request (unit number from a per-context count in a 1R1W RAM, context fields
  from the context RAM), or drains the unit without one once the command has failed. A read
  chunk goes back to the buffer when its packet has landed and dma has made its buffer reads.
  The segment request port takes a waiting write unit ahead of the read units. Read units
  ask for segments as soon as their chunks are allocated, long before the data lands, and
  the host reads of the write units would otherwise queue behind that backlog. The read unit
  stage reads the context RAM from a register that holds the head of its open queue, and a
  firmware transfer reads it first, so the RAM's read address comes from flops. The head of
  the write order waits in a register with its context before its flags are looked up, so a
  write unit leaves at most every third cycle. Its packet takes at least 16.

  Write units. The write queue (two commands) feeds two generator slots, each walking one
  command's units. A slot asks for a chunk while its command holds fewer units that have not
  left the egress head than its share, which is half the write quota rounded down and at
  least one chunk. The oldest slot that may ask goes first. A taken unit keeps its chunk
  only until its own host data lands and it leaves, which waits on no other command, so the
  oldest unit of every command always moves on and no command can stop the others by
  taking every chunk. A command whose host data is late keeps at most half the quota, and
  the other slot goes on with the commands behind it. A slot
  whose command has failed is freed into a term register, from which the gate takes the
  term event without counting that slot as busy.

  ``unv_cmd_order`` links each unit behind the previous unit of its command while that unit
  is not done, that is, handed on by unv_pi (its done pulse) or dropped at the egress head.
  A unit is ready once it is taken, not linked, and its host data has landed. An age matrix
  over the 32 chunks (one bit for each ordered pair, set when a unit is taken) picks the
  oldest ready unit into the head register, so a unit that waits for its host data holds
  back only the later units of its own command. The pick is a one-hot AND-OR over flops,
  and the head's context comes through the same one-hot select.

  The gate keeps its per-context flags in flops. Decode registers the allocated context a
  second time as a one-hot row and column, and every per-context flag of the unit is cleared
  or set by the AND of the two, so no single net carries the context to all of them. A write, and a read that has failed, opens
  when the FTL has completed and nothing of the context is left in the data path. A read
  opens when the FTL has completed and every unit is issued and has had every block
  checked, so its CQE follows the issue report of the last unit and the check of the last
  block, and chunks still being read out do not hold it. A unit that dropped writes or
  failed a check counts as pending until its chunk goes back, by which time its error is in
  the status table. The sent flag of a released context is set a cycle after the release,
  from a register that the next event compares with its own context. The issue report
  and the last block's report each go to the gate in the cycle they arrive when no other
  chunk event waits. A completion leaves three cycles after
  the event that opens the gate.

  The gate tells unv_xlat the end of every context it releases, a cycle after the release,
  and its first stage does not move while xlat's ``list_wait`` is high. The flag covers every
  read granted up to the release's cycle, and xlat grants none of the context's after it, so
  every list or segment read of the command is on AR before its CQE is requested. A
  completion waits only while some list or segment read is held before AR, three cycles a
  read when AR takes it at once, and with none in flight it still leaves three cycles after
  the event.

  The status table holds the status that each context's completion will carry. An event
  whose own status would win writes it when it is taken. A context whose first data error
  is stored, or whose FTL completion failed, keeps that word, and a later data error
  replaces an FTL error. The status and identity tables are read as the first completion
  stage moves, from that stage's context register, so neither the event choice (which can
  follow an issue report in the same cycle) nor the open decision reaches their read address
  or enable. Their read registers hold the request to cpl while it waits. At a read's FTL
  completion that finds data still leaving, the gate gives cpl a hint with the context's SQ,
  read from a table of its own that the FTL intake register addresses.

  Fused pairs are formed at the intake. A first half is parked with its SQE in one of four
  pairing entries. When the next SQE of its SQ reaches the intake head, the first half is
  copied into a register and decoded from there in the following cycle, ahead of that SQE, so
  the two halves always pass decode back to back and the lookup by SQ stays off the decode
  path. A first half whose SQ is deleted, or that is still waiting when shutdown starts, is
  injected the same way and completed with an error. At shutdown that waits until fetch's
  ``pending`` is low, nothing of that SQ is in the intake and 64 cycles have passed, so a
  second half granted before the shutdown still pairs. After an SQE read error
  (``fetch_cfs``) it waits for the 64 cycles alone. The drop flags
  of the four entries are registered, which keeps the lookup by each entry's SQ ID off the
  injection choice.

  The issue stage sends a command to the FTL, parks it in an 8-entry wait list beside the
  stage, or completes it. A Write or Write Zeroes parks when it overlaps a held lock entry or
  a parked command, a fused Compare always parks, and the pair's Write parks right behind
  it until the Compare's completion request is released. A Compare leaves the head only
  with two list entries free, so its Write always finds one. When nothing older overlaps it,
  an entry is free and the epochs it would reuse are empty, the Compare takes one of four
  lock entries at the head and parks to drain, or parks first and takes the entry from the
  list later. Each parked entry keeps, as bit vectors fixed at its park, the older entries
  and the lock entries that it overlaps. The vectors only shrink as those leave or are
  released, except that an entry's lock is added to every vector that holds the entry when
  the entry takes it, so an overlapping command stays behind the pair after its Compare has
  issued. No range is compared after the park, so the list needs one set of compares, at the
  head, in two stages like the lock's. The write epochs are kept in 16 buckets, each
  with two epochs and an in-flight counter for each. A Write or Write Zeroes counts in the
  buckets of its LBA regions (32 blocks, region mod 16), and one over 16 regions or more
  counts in all. A take flips the epochs of the pair's buckets and the pair waits for the
  old counters to reach zero, which covers every write issued before it that could overlap
  it. Each draining entry clears a pending bit per bucket as its old epoch empties, and a
  take waits until the epochs it will reuse are empty, so several pairs can drain at once.
  The bucket mask and epochs of each issued command are kept by context in a 1R1W RAM and
  read back on its FTL completion. Parked commands whose condition has cleared go to the FTL
  command register ahead of the head, lowest entry first. The issue stage and the FTL
  command register are each loaded only when empty. A command then needs two cycles a
  stage, far above the command rate, and neither the FTL's ready signal nor the lock and
  abort checks reach the decode stages' backpressure.

  Abort is matched without a search. Each of the four slots records the SQ's tail minus its
  delivered head, plus the SQEs of that SQ in the intake FIFO, over three pipelined stages
  while the intake pauses. SQEs of that SQ taken from the intake count against that number
  and carry a candidate bit per slot down to the issue stage, and the commands already past
  the intake get the bit when the slot arms. A candidate whose CID matches at the intake or
  at the issue stage, or while parked in the wait list, is completed with 0/07h. A slot
  finishes when it has matched, when its count is used up and no candidate bit is left in
  flight, or 65,536 cycles after its Abort was taken while SQEs before its tail are still
  unfetched, unless a parked match is waiting for its answer.

  The read pause unit (``unv_cmd_pause``) keeps its own copy of the read chunk owners: the
  tag of each packet open from unv_pi, with a waiting bit that the unit's issue report from
  unv_dma or the chunk's free clears. Each open, and each issue or free that clears a
  waiting bit, asks for its tag's count, so three checks can start in one cycle. A check
  compares its tag with all 32 owners in one stage, counts the waiting matches in the next
  (bytes first, then their sum) and reaches the pause list in the third, so the count is
  that of the table after the check's own change and the last check of a tag sees its
  latest count. The list has 16 entries, each a tag with the state the controller wants and
  the state the FTL has taken. Only an open makes an entry. An issue or free only updates
  one, and an entry goes once both states say resumed and no message of it waits. The
  message register is loaded from the lowest entry whose two states differ, resumes first,
  so every message leaves from flops. In the cycle the FTL takes a message its entry already
  counts as told, so a resume of that tag goes ahead of pauses that were queued behind it. The pause is offered in the sixth cycle after the
  first beat that reached the cap. With ``RD_PAUSE_UNITS`` 0 no entry is ever
  made and the outputs stay idle. No pause or resume is offered from the cycle after the
  abort acknowledge to the last cycle of the clear (asserted).

  The gate's FTL completion port takes one completion every second cycle. Its ready is a
  flop: high with every beat dropped from the cycle after ``ftl_abort_req`` rises through
  A + 1, low from A + 2 to A + N + 1, and high again in A + N + 2. A beat taken while beats
  are dropped never reaches the intake register. ``sqe.ready``, the firmware completion
  ready and the ingress block ready are flops loaded from the clear announcement. A command
  loaded into the FTL command register in the cycle before ``quiesce`` rises can still be
  offered in quiesce's first cycle.

  Errors that the hardware completes are fed to the firmware error log. The NSID, SLBA and
  parameter error location of each command are written by context in a 1R1W RAM at delivery
  and read back when the gate releases a completion with a non-zero status. A PI or read
  packet error carries the failing block's index in the command from unv_pi through the
  chunk table and the gate's status RAM. The error log adds it to the low 16 bits of
  the SLBA and carries into the upper bits a cycle later.

unv_xlat
  A request that its walker cannot take at once waits in a list of four parked requests,
  where its offset sums are made. Each cycle the oldest parked request whose walker can
  take it is dispatched, and a request at the port may go straight on. A request never
  passes an older one of its own context. The choice is registered, and the walker starts
  and the position RAMs are read from that register in the following cycle. The engine it
  names counts as busy for the next choice, and a list or segment read that the engine
  makes ready in that cycle belongs to its previous request, so it is not granted.
  The last parked place is kept for host-to-controller requests.

  At most one request of a context is parked. A request whose context already has one
  parked, or has requests held, goes to a held store instead, in which each context's
  requests are linked in port order. The store has a place for every buffer chunk, and
  every request in flight holds its own chunk, so it never fills in the full design and the
  port stops only when the parking places are full. A context whose walk waits on a list or
  segment read therefore takes one parking place, and its later units wait in the store
  while the port goes on for every other context, in both directions. The head of a
  context's list goes back once the context has nothing parked. It is read from the store
  (a 1R1W RAM, with the contexts and links in flops) and enters from the RAM's output
  register as an arrival ahead of the port, which stays closed for that cycle, so one
  arrival a cycle reaches the parking places. The compare of a held list's context with the
  parked requests is registered (``held_alone``), which makes a held list head go back one
  cycle later. ``xreq.ready`` is a flop, so no compare of the
  request's context reaches unv_cmd, and unv_cmd needs no report of waiting contexts.
  Firmware transfers take the same path.

  Eight PRP walker engines hold eight prefetched list entries each and one list tag each.
  Every list or segment read is sized a cycle before it is asked for, so no dispatch decision
  reaches a read grant, and no read starts while the controller drains for a reset.
  Eight SGL walker engines each run two descriptor walks, one for the data SGL and one for
  a metadata SGL (PSDT 10b), with a list tag for each. A walk reads a segment ahead of use
  into a queue of decoded descriptors, sixteen for the data walk and eight for the metadata
  walk, at most one descriptor fewer than the queue a read, never past the segment's end or
  a 4 KiB boundary, and follows a Segment or Last Segment descriptor as soon as it is
  decoded. Descriptors are assembled from qwords across beats and reads, since segments need
  only qword alignment. Every rule of the specification's SGL error table is checked at
  decode, and a failing descriptor, a read error or the end of the SGL is queued as a mark
  at its place in the walk, so it fails a request only when the transfer reaches it. A walk
  counts the Segment and Last Segment descriptors it follows after the last descriptor that
  stands for bytes, and the 17th is queued as a mark with 0/0Dh instead of being followed,
  so a chain that loops without data ends its command. An engine offers a request to the
  segment generator only once its queue holds all of the request's bytes, or a mark, or is
  full. The data queue has sixteen entries, at which the SGL throughput tests meet their
  target (README, Measured results).

  A request that needs more descriptors than the queue holds is cut in pieces. When a
  generator step uses up the last queued descriptor of a walk that the request still needs,
  that segment goes out with ``last`` and ``more``, and the generator hands its place in the
  request (phase, bytes left of the block or PI piece, buffer offsets, PI address) back to
  the engine and takes the next job. The engine parks the rest and offers it again, as a
  continuation, under the same rule as a new request, so every piece starts with a full
  queue or with all the descriptors the rest needs. Later requests of the same direction go
  ahead meanwhile. The cut comes on the step that pops the descriptor, from the queue's
  count, so a descriptor that is decoded in that same cycle does not prevent it.

  A walker makes no list or segment read once it holds a sticky error (a failed request, or
  a failed data read told to an SGL engine), while its PRP1 is not dword aligned, or from the
  cycle in which the gate's end of its context arrives, until it takes another request. At
  that end every request of the command has left xlat, because the gate waits for them, and
  a stopped walker stays free to evict. A read already out still returns, and its beats are
  used or dropped as before.

  When unv_dma reports a failed data read of a context, the SGL engine bound to that
  context takes a sticky error (0/04h). A request of it that waits for descriptors, parked
  or not yet offered, is then offered at once as a failed request, without waiting for the
  segment read. This lets a failed command complete while its read-ahead is still out, and
  the generation of the read makes its late return harmless. Firmware transfers are not
  told, since the firmware decides what follows a failed one.

  Firmware transfers come through the same request port with the command's SGL flag (an
  I/O command with PSDT 01b or 10b), so they use the same engines and rules as hardware
  commands. unv_cmd marks a transfer as the first request of a new walk from DPTR unless the
  transfer before it was of the same command, ended with status 0 and started at most 4 KiB
  before it. So no walk belongs to an earlier command on the context, and a PRP walk never
  stands past its request (an SGL walk that does restarts itself, as below). The 4 KiB limit keeps a PRP entry that was read ahead past the last
  transfer from failing a later transfer that a new walk would not reach.

  A new PRP walk whose request starts past the list's first entries moves there by list
  pages. At each page before the request's entry it reads only the chain entry, and then
  jumps to the entry's slot, so no entry of an earlier page is read. Each jump is planned from
  registers in one cycle and made in the next.

  A new command restarts its walker at once, even while a list or segment read of the old
  command is out. Every list tag keeps a one-bit generation of the walk that owns it and
  the generation its read in flight was issued with. A restart for a new command flips the
  tag's generation, the beats of a read with the old one are dropped before the walker, and
  the tag takes its next read only after that read's last beat, since a list ARID is never
  reused while outstanding. A second restart waits until the stale read has returned, so
  two generations are enough. Engines with a stale read out are neither free nor evictable.
  The generations and the round robin of the list read port are kept in ``unv_xlat_list``.

  The walker position of every context is kept in a 1R1W RAM indexed by context, one for
  PRP engines and one for SGL engines. An SGL engine saves the data walk's head descriptor
  as far as it was used, the place and count of the descriptors after it, the stream
  position and the sticky error, and a reload reads the rest of the segment again. The
  metadata walk is not saved: after a reload it starts again at MPTR and skips to its
  place. A request that does not start where the walk stands restarts the walk from SGL1
  and skips forward. The skip's compares are registered.

  A request whose context has lost its engine reloads the position and waits a host read
  latency for its list or segment read, and it holds an engine meanwhile. The FTL may send
  the read packets of many commands in turn, so the engine counts are sized for the stated
  throughput load with packets alternating at random between 16 Reads beside 16 Writes.

  Each direction has a segment generator of its own, which emits one segment a cycle, and
  the two take turns a segment at a time into a two-entry queue in front of the port. A generator never waits on a segment read, since it cuts the request instead.
  For an SGL request a generator copies the head
  descriptor, cuts it at host pages, blocks and PI pieces, takes the next one as each is
  used up, and writes the rest of a partly used descriptor back to the walk at the end of
  the request. A Bit Bucket on a read becomes discard segments. A mark ends the request
  with one error segment after the segments made before it. A generator takes a request
  only while unv_dma's segment queue for its direction has room for a whole unit, and the
  two segments that the port queue can hold are not in that count. The port queue's head
  is a register, so every ``seg`` field leaves from a flop, as does ``rd.req_valid``.

unv_dma
  Segments arrive in one 32-entry queue for each direction. Each queue tells unv_xlat
  whether it has room for the 20 segments of an extended-LBA unit. The segment port's ready
  is one flop for both queues, so a queue that fills holds the other direction's segments
  too. The room flags keep a queue from filling unless both generators start units of one
  direction together.

  The read side joins host-contiguous segments into one read of up to the max read request
  size and lands beats through per-tag leftover bytes, so whole buffer words are written.
  Every landing write waits in a 32-entry queue until the buffer reports it in the RAM, and a
  tag counts as landed when its last write leaves that queue.
  A read being joined stays open while the splitter waits for a free tag, so a short tag
  pool does not cut reads short. Its 16 request slots are taken in ring order, and each
  reports once all of its tags have landed, so a read waiting on a slow host delays only its
  own report. Each piece of a request takes a slot of its own. A slot of a piece with
  ``more`` is freed without a report once its tags have landed, and it counts as a piece
  still out of its chunk until then. The last piece reports only when its chunk has no
  piece out, with the data transfer error of any earlier piece that failed, kept by chunk.
  A chunk belongs to one request until its report, and firmware makes one transfer at a
  time, so the chunk names the request. The first failed tag of a hardware request is told
  to unv_xlat at once (``fail_valid``). A fetch or list read held for
  the AR channel does not count as busy for the reset drain, and the clear drops it. The
  oldest read beat waits in a head register with its piece, beat number and the piece's
  link already looked up, one cycle after the 8-beat landing FIFO. The
  write side is one ordered queue for data, CQEs and interrupts on AWID 00h. Up to 63 writes
  may await their B response. The read address channel and the client responses are in
  ``unv_dma_ar``, the read splitter's piece lengths in ``unv_dma_rd_piece``, the landing FIFO
  and the head register that hands each beat to its pieces in ``unv_dma_rd_data``, the write
  side's buffer reads and request reports in ``unv_dma_wr_src``, the W beats in
  ``unv_dma_wbeat`` and the write responses in ``unv_dma_bresp``.

  The splitter joins host-contiguous pieces of one read unit into one write. A write may run
  from its first byte to the end of the beat the max payload size further on, and never past
  its 4 KiB page, so the splitter keeps the end of that room for the open write and cuts each
  piece there. Every piece keeps its own buffer reads and its own W queue entry, and the W
  beat unit hands the partial last beat of a piece to the next piece of the burst, so data,
  PI and the next block's data share beats. The address is queued with the piece that closes
  the burst. A burst holds at most eight pieces, because its beats wait for its address.
  The W and buffer-read queues hold 16 pieces, so the small pieces at the end of a unit
  (a page cut and the last PI) do not stall the splitter, and the splitter's second register
  refills in the cycle it empties. The AW queue holds eight.

  Controller-to-host segments wait in a 16-entry store (``unv_dma_rel``) in arrival order.
  The head's data leaves in parts as the buffer takes the pieces of its chunk, counting the
  taken strobe of the same cycle, so a piece that closes its write has that write's address on
  AW two cycles after its taken strobe, ahead of its block's check and of its landing. A PI
  segment of a 512 B format leaves once its slot's tuple is taken. A 4 KiB block's tuple
  comes with the block's last piece, and its PI segment leaves behind the unit's data and
  Bit Bucket segments, each of which waits for the pieces under its bytes, although a Bit
  Bucket writes nothing. Each part carries the taken count at which it left, and the
  buffer-read queue makes a part's reads only once the landing count of its chunk, counting
  the strobe of the cycle, has reached that number. The W beats therefore
  follow the address by the landing time, and the CQE's data beat stays behind them on the one
  write ID. What is left of a chunk whose block failed, or of a context with a failed block or
  segment, is dropped whole. Firmware and error segments leave at once. The
  splitter holds one segment and a second one behind it. It reports a unit issued when it
  takes the unit's last segment and keeps CQEs out of the ordered queue while it holds
  pieces, which is what lets the gate open before the pieces reach the AW queue. A segment
  with ``more`` ends a piece of the unit, and it closes its write and gives neither the issue
  report nor the done report. Both come with the last segment of the last piece, and only
  that piece's segments count towards ``issued_drained``.

  The store marks each segment that is host-contiguous with the one stored before it in the
  same unit. The splitter may leave a part's last piece open only when what follows is known
  to continue it: the rest of the part's segment, still to land, or a marked segment in its
  next register or at the head of the store when the piece is taken, whether that segment
  is released yet or not. It also needs the write to have room left after the piece. What it waits for lands with the same packet or sits in the firmware chunk, so
  the wait never depends on a chunk that this write has to free, even at a read quota of
  one chunk. A unit's last piece always closes its burst. While a burst is open, CQEs and
  interrupt writes stay out of the ordered queue. When the awaited piece is dropped after a
  failed check, a flush entry closes the burst with the held partial beat, or with a beat
  without strobes when the last beat was whole. When the segment behind a part has not
  reached the store by the time the part's last piece is taken, that write is not joined
  with the next one.

  A segment is made only for a unit whose packet already holds its chunk, and that packet
  lands whatever the host side does. Every stored segment is therefore released or dropped
  once its own packet has landed, the store waits on nothing but the read stream, and read
  chunks still drain to posted writes, so the buffer's argument against deadlock holds. A
  full store only holds up the controller-to-host segment queue. Each stored segment keeps
  its command's failed flag and its page ends, so the drop decision and the cut need no
  lookup by context.

  The read splitter works out a new read's cut budget from registers (``acc_cut``), and the
  landing link of a beat is looked up from registers. Every ready of the unit is a flop
  loaded from the clear announcement, except ``cqe_wr.ready``, which is an AND of about seven
  flops of the unit so that a CQE is not held a cycle. R and B ready are low exactly in the
  clear. R ready is high in the first cycle after it, and B ready too unless four
  write-error events wait for the event FIFO, which is kept through a clear.

unv_buf
  Four data banks and a PI store, each behind ``unv_ram_sp``, shared by seven ports: the
  landing writes and source reads of unv_dma, the FTL data read and write of unv_pi, the
  firmware window, and a PI store read and write port of each FTL stream. The PI ports
  reach only the PI store, so the tuples never take a cycle from a stream's data port.
  Consecutive words sit in consecutive banks. Partial words are read, merged and written
  back. The chunk allocator offers one chunk a direction at a time. The seven port readies
  and both chunk offers are flops loaded with the negated clear announcement, so they are
  low in every cycle of the clear.

  Every port ends in a request queue inside the unit (``unv_buf_reqq``), and the bank
  arbitration, the ordering check and the RAM address and enables are computed from the
  queue heads, so no path runs from a requester through the arbitration into another unit
  or a RAM pin. Six ports have a two-entry queue. Its ready flop is high when the queue
  holds at most one request in the cycle, so a push never depends on the pop of the same
  cycle and a stream alone still moves one word a cycle. The landing words do not form a
  stream, because the host interleaves read data between read IDs and each read lands in
  its own place, so they hit the banks in random order. The landing port therefore has a
  four-word queue per target, and its ready flop is high when every one of them has a free
  slot.

  The queue heads are arbitrated per target round robin. A stream of consecutive words then
  settles into a rotation with the other streams and sees no conflicts. A landing queue's
  head takes its target in a cycle that no other head asks for. It goes ahead of the other
  heads when the queue is full, or in the cycle after another head waited for a word that
  the queue holds. Queued requests are still served while the unit's clear flop is high,
  because they were accepted before it.

  A merged word is written back in a cycle in which the bank has no access. A merged landing
  word that finds the bank in use waits in a held register of the bank, and the slot is
  forced once it has waited 8 cycles (``HOLD_LIMIT``) or the next partial write reaches
  merge stage 2. Other partial writes are written back from stage 2 in a forced slot,
  because their requesters count the report from the pop. The arbiter keeps every access
  off the held word's row, as for merge stages 1 and 2, so the held word also stays in the
  ordering check until it is in the RAM.

  Acceptance is the ordering point. ``unv_buf_order`` keeps, for each of the 32 queue slots,
  one bit for every other slot that holds an older request to the same word, where at least
  one of the two is a write. The bits are set from the request and the queued keys when the
  request is accepted, and cleared in the cycle after those slots pop, so the arbiter sees
  only an OR of flops and the pop does not reach them. A partial write stays in view after its pop, through the bank's merge stages, until
  its write-back is in the RAM. The check therefore covers every write not yet in the RAM on
  every writing port (landing, FTL ingress, PI ingress, window) and every read-merge-write
  between its read and its write. Two requests accepted in the same cycle are ordered with
  the read first and then the writes in port order, landing last.

  Each queue holds its head request in a register of its own, loaded at the pop from the next
  slot or, when the queue runs dry, from the port's request of that cycle, so the arbiter
  and the bank address start at flops. A head's match against merge stages 1 and 2 is found
  a cycle early from stages 0 and 1, for both of the head's next values, and registered.
  Stage 0 needs no match of its own, because the ordering bits of a popped slot stay set for
  the cycle after its pop. The checker asserts that no grant meets a word in any merge stage.

  A granted write's data reach the RAM a cycle later from the popped queue slot, which is
  not loaded again before the end of that cycle, so the write data path also starts at
  flops. A read answers four cycles after its pop.

  A requester counts a word as landed only once its write is in the RAM, so the buffer
  reports every write of the landing, FTL ingress and PI ingress ports on the port's
  ``done``, in the cycle the RAM takes it and in the order the port handed the writes over.
  A full write reaches the RAM in the cycle after its pop and a partial one of the FTL
  ingress or PI ingress port four cycles after, when the merged word is written back. Each
  of those queues keeps its counts due in a four-stage shift register (``unv_buf_done``),
  and a full write popped behind a partial one is counted together with it, so the counts
  never pass each other. A full write accepted into an empty queue is reported two cycles
  after its acceptance. The landing words leave the five target queues in no common order,
  so each target counts its own writes and a 32-entry queue of targets, in landing order,
  hands the counts back to the port one word a cycle (``unv_buf_land_done``). A full landing
  word is reported in the cycle after its pop when no merge is ahead of it in its bank. A
  merge, with the full words behind it, is reported a cycle after its RAM write, five
  cycles after its pop at the earliest. The landing port's ready also falls while that queue is
  full. The firmware window's writes are not reported, because firmware counts no landed
  words.

  The unit test ``buf/buf_landing_mix`` (``make test``) drives landing words from eight
  interleaved 16-word runs against the three other streams, all four busy every cycle, and
  fails any stream below 0.75 words a cycle (README, Measured results). The landing port
  waits when any landing queue is full. ``buf/buf_stream_alone`` fails a stream alone below
  0.99 words a cycle, and ``buf/buf_random`` fails a stream below 0.99 alone or below 0.75
  with all four busy.

unv_pi
  Both streams run at one beat a cycle with PI on. The CRC-16 of a beat is a constant XOR
  matrix computed between stage 1 and stage 2, and the running CRC is carried across beats
  by a 16-by-16 matrix in the block-check stage. Each stage holds at most one 32-bit add.

  Egress accepts a unit into a next-unit register, so data reads run from one unit into the
  next without a gap. The unit's PI words (one, or two for more than four 512 B blocks) are
  read on the PI port when the unit is accepted and wait in a four-word queue. A block's
  last beat leaves stage 1 only once its PI word is there, and a word is released after its
  last block. The expected reference tag of each block is stepped at read issue and travels
  with the beat. The increment of its upper half is made a cycle ahead
  (``a_reftag_upper_current`` asserts that it is current when used). Stage 3 takes the unit's settings from a register loaded from the unit
  queue, checks the host tuple (guard, then application tag, then reference tag, unless the
  escape value is present) or inserts a tuple under PRACT. The first failing block ends the
  packet with the abandon bit, and the rest of the unit is read and dropped. While
  ``quiesce`` is high a unit's first beat waits in stage 3, so no packet starts during a
  reset drain.

  Ingress holds one empty chunk ahead of the next packet, so a packet's first beat is taken
  in the cycle after the previous packet's last beat. The context's check settings and its
  running reference tag are read from two 1R1W RAMs by the first beat's tag. The settings
  RAM is written by unv_cmd before the FTL read command leaves. The reference-tag RAM is
  written by ingress after each packet with the tag of the block that follows it, and a flag
  per context, cleared by the settings write, says whether it holds a tag yet. The last
  write-back is forwarded to a packet of the same context that opens before it lands. Stage
  1 writes the data word and the block's tuple on separate ports, and a piece's taken strobe
  goes to unv_dma once both are taken. The tuple is written as a whole PI word, with the
  tuples of the earlier blocks that share the word kept in registers beside it, so the
  buffer takes it without a read-merge-write and reports it as early as a data word. Slots of
  later blocks hold stale tuples until their own blocks write the word again.

  Each piece end and block end then waits in an eight-entry queue with the number of writes
  each port had taken by then. It leaves once the buffer's reports on both ports reach those
  numbers, and sends the landing strobe. A block report goes to unv_cmd only when its block is
  both checked and landed, so the last block of an idle read is reported three cycles after
  stage 1, one cycle after its check.

  The reference-tag RAM also keeps the blocks of the command received so far. Two cycles
  after a packet opens, its last word is known from that count, the command's block count
  and the block size, all held in the settings RAM. A ``tlast`` at another word, or none
  at that word, marks the packet's last block as failed, and the beats of a long packet
  after that word are taken and dropped until ``tlast``. A one-beat packet can reach stage
  1 in the cycle its settings are read, so its settings are not queued.

  Every handshake of the unit is a flop. The FTL read stream's ready is high with every beat
  dropped from the cycle after ``ftl_abort_req`` rises through A + 1 and low from A + 2 to
  A + N + 1. After that it follows the normal rule and waits for a chunk held for the next
  packet, about two cycles after the buffer grants the first one.

unv_cpl
  An input FIFO, the CQ read stage, the slot stage with forwarding, the outcome and base FIFOs
  and the CQE write, each queue a ``unv_fifo``. The outcome and base FIFOs, the CQE register and
  the interrupt event FIFO are in ``unv_cpl_write``, the wait lists in ``unv_cpl_wait`` and the
  CQ credits and SQ busy counts in ``unv_cpl_credit``. Per-CQ state is read by CQ through AND-OR
  lookups that read zero past the last CQ, each a ``unv_cpl_select``. The SQ busy counts take
  grants and CQE writes one cycle late, from registered one-hot selects. A completion that finds the input FIFO empty goes
  straight to the CQ read stage, and a slot decision whose base is known goes straight to the
  CQE register, so the CQE is requested three cycles after the completion. The base of the CQ
  last read is kept and used without a read. A hint from the gate reads the base of its CQ when
  the port is free, so a read's completion finds it. A completion that finds its CQ full, or
  finds waiters on it, joins that CQ's wait list, a linked list through the context index in a
  1R1W RAM. The list resumes whenever its CQ has a free slot. The CQ to resume is picked over
  two registered stages, the lowest eligible CQ of each group of 16 with its list head and then
  the lowest group. The pick is checked against the current flags before the pop, and a pick
  whose list head was written since it was read waits for the next one. The two pick stages add
  two cycles to a resume. The slot stage reads the list tail one stage early, with the tail
  written by the completion ahead of it forwarded. Slots are still taken in the order
  completions arrive, so CQEs to one CQ keep the order in which their commands became ready.

  The CQ credit is kept per event. Each CQ has a signed balance of free slots less the slots
  promised to fetched commands, and the port reads it clamped at zero. A slot taken lowers
  both, so only a grant and a head doorbell change the balance, each through one shared
  read, add and write for the CQ it names. A head change is found by comparing each CQ head
  with the head last counted (one 16-bit inequality per CQ). The lowest marked CQ is
  registered, and its old and new heads and size are read, the slots freed worked out and
  added over four stages, which wait together while a grant to the same CQ holds the last
  one. A head doorbell therefore reaches ``cq_credit`` four cycles after the head flop, one
  more for each lower-numbered CQ head written in the same cycle and each cycle of such a
  wait, and the credit only ever lags low. ``full_q`` is still worked out for every CQ every
  cycle.

  Every handshake of the unit is a flop, low in every cycle of the clear, and ``cplreq.ready``
  is high again in the first cycle after it.

unv_irq
  The MSI-X table and PBA in flops, one counter and the aggregation state per vector, a
  global 100 us tick, and a pending scan across groups of sixteen vectors. INTx compares the
  tail and head of every CQ. Every handshake is a flop, low in every cycle of the clear, and
  ``irqev.ready`` is high again in the first cycle after it.

unv_fw
  The AXI4-Lite slave serves one access at a time. A chunk window request is held in its own
  flag, which alone waits on the window's ready, and the access moves on a cycle later. A
  rejected stale handle is counted and raised as an event a cycle after its register write. The mailbox is a 64-entry FIFO in a
  one-port RAM, the event FIFO holds 16 events fed round robin from a register for each source, whose
  ready is that register being empty, and through one more register, and a small sequencer loads
  the admin queue pair through the queue configuration port. Queue commands and the admin
  load sit in ``unv_fw_qcfg``, and so does the posting of completions and transfers.

  The slave takes every transfer, in the clear too. A post counts in the cycle the later of
  its address and data beats is taken, and one taken from A + 1 to the end of the clear is
  rejected as stale, since the generation has advanced by then. In A + 1 a completion that
  unv_cmd has not yet taken is dropped, and CPL_RESULT and XFER_STATUS return to their reset
  values, ahead of anything else in that cycle. A post taken up to A whose register write
  comes in A + 1 or later (a cycle after its take at the earliest, later behind a read) is
  dropped as well, with no rejection, event or count. Rejections after that survive the
  clear and count as stale. The error log is a 16-entry FIFO fed by unv_cmd, and the
  asynchronous event bits are set by doorbell events and by CSTS.CFS rising. The features the
  hardware acts on are plain registers on ``unv_fwcfg_if``.
