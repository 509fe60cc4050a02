Interface specification
=======================

Unna-NVMe is the NVMe host interface of an SSD controller. On one side it is a PCIe
endpoint's application: BAR0 accesses arrive on a 64-bit AXI4 slave and host memory is
reached through a 256-bit AXI4 master. On the other side sit the flash translation layer
(FTL), with a command port, a completion port and a data stream in each direction, and the
firmware CPU on a 32-bit AXI4-Lite slave. Everything runs on ``clk`` (600 MHz) with the
synchronous active-low reset ``rst_n``.

This document gives everything seen at those ports and registers. Register layouts follow
the NVM Express Base Specification, Revision 2.0 (controller registers in section 3.1, the
queue entries in section 4, PRP in section 4.1, protection information in the NVM Command
Set Specification section 5.2). Where this document and the base specification differ, this
document describes what the block does.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - parameter
     - default
     - meaning
   * - ``NUM_IOQ``
     - 128
     - I/O queue pairs. Queue 0 is the admin pair, so ``NQ = NUM_IOQ + 1`` queue pairs.
   * - ``NUM_CTX``
     - 1024
     - command contexts, the commands in flight
   * - ``BUF_KIB``
     - 128
     - staging buffer in KiB, in 4 KiB chunks
   * - ``NUM_RTAGS``
     - 128
     - host read tags for data
   * - ``NUM_NS``
     - 32
     - namespaces
   * - ``DSTRD``
     - 0
     - doorbell stride, 4 << DSTRD bytes, 0 to 5
   * - ``SGL_EN``, ``PI_EN``, ``WRR_EN``
     - 1
     - SGL, protection information and weighted round robin are built
   * - ``RD_PAUSE_UNITS``
     - 8
     - largest read pause cap in units, 0 for no read pauses (see FTL ports, Read pause)

Builds: the full build uses the defaults. The reduced place-and-route build has 8 queue
pairs, 64 contexts and 16 KiB of buffer. The formal build has 4 queue pairs, 8 contexts,
4 read tags and SGL, PI and WRR left out.

Every output of every unit comes from the unit's own flops, directly or through a few
gates, never from one of its inputs, so that no path runs from one unit's logic into
another's. The reset sequencer announces each clear a cycle ahead, every unit takes the
announcement into a clear flop of its own, and the readies and valids that must be low during
a clear are flops set from the announcement. The only outputs of the block with a path from
an input through logic are the handshakes gated by ``rst_n`` (see The clear at the ports).

Ports
-----

.. list-table:: Clock, reset and endpoint control
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - the only clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low, clears everything
   * - ``ep_flr_req``
     - in
     - 1
     - function-level reset request, a level held until ``ep_flr_done``
   * - ``ep_flr_done``
     - out
     - 1
     - one-cycle pulse when the function-level reset has finished
   * - ``ep_max_payload``
     - in
     - 3
     - max payload size, 128 << n bytes
   * - ``ep_max_read_req``
     - in
     - 3
     - max read request size, 128 << n bytes
   * - ``ep_bus_master_en``
     - in
     - 1
     - bus master enable. An address decided before ``ep_bus_master_en`` falls may be
       offered in its first low cycle, and is held until taken. None is offered from the
       second low cycle.
   * - ``ep_msix_en``, ``ep_msix_fmask``
     - in
     - 1, 1
     - MSI-X enable and function mask
   * - ``ep_msi_en``, ``ep_msi_addr``, ``ep_msi_data``, ``ep_msi_mme``
     - in
     - 1, 64, 16, 3
     - MSI enable, address, data and multiple message enable
   * - ``ep_intx``
     - out
     - 1
     - INTx level
   * - ``ep_subsys_reset``
     - out
     - 1
     - one-cycle pulse when NSSR is written with 4E564D65h

``s_bar0_*`` is a 64-bit AXI4 slave with 8-bit IDs and 32-bit addresses (AW, W, B, AR and R
with ``id``, ``addr``, ``len``, ``size``, ``burst``, ``data``, ``strb``, ``resp`` and
``last``). ``m_host_*`` is a 256-bit AXI4 master with 8-bit IDs and 64-bit addresses.
``s_fw_*`` is a 32-bit AXI4-Lite slave with 16-bit addresses, and ``fw_irq`` its interrupt,
a level. The FTL ports follow.

.. list-table:: FTL ports
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - meaning
   * - ``ftl_cmd_valid``, ``ftl_cmd_ready``
     - out, in
     - 1
     - command handshake
   * - ``ftl_cmd_tag``
     - out
     - 10
     - command tag, the context index
   * - ``ftl_cmd_nsid``
     - out
     - 32
     - namespace ID, FFFFFFFFh for the shutdown flush
   * - ``ftl_cmd_slba``
     - out
     - 64
     - first LBA
   * - ``ftl_cmd_nlb``
     - out
     - 16
     - block count minus one
   * - ``ftl_cmd_opc``
     - out
     - 3
     - 0 read, 1 write, 2 write zeroes, 3 flush, 4 compare
   * - ``ftl_cmd_fua``, ``ftl_cmd_pi``
     - out
     - 1, 1
     - force unit access; the data streams of this command carry PI tuples
   * - ``ftl_cpl_valid``, ``ftl_cpl_ready``
     - in, out
     - 1
     - completion handshake
   * - ``ftl_cpl_tag``, ``ftl_cpl_status``
     - in
     - 10, 15
     - tag and status field (DNR, M, CRD, SCT, SC from bit 14 down), zero for success
   * - ``ftl_wr_t*``
     - out
     - 256 data
     - write data stream: ``tvalid``, ``tready``, ``tdata``, ``tid`` (10), ``tuser`` (66),
       ``tlast``
   * - ``ftl_rd_t*``
     - in
     - 256 data
     - read data stream, the same signals
   * - ``ftl_rd_pause_valid``, ``ftl_rd_pause_ready``
     - out, in
     - 1
     - read pause message handshake
   * - ``ftl_rd_pause_tag``, ``ftl_rd_pause_on``
     - out
     - 10, 1
     - the tag, and 1 to pause its read packets or 0 to resume them
   * - ``ftl_abort_req``, ``ftl_abort_ack``
     - out, in
     - 1, 1
     - abort handshake used by every reset but ``rst_n``

Reset and the first cycle
-------------------------

``rst_n`` low for at least one cycle clears every register of the block. ``rst_n`` is the
reset of the BAR0, host and firmware AXI interfaces and of the FTL ports, so the endpoint's
application side, the firmware bridge and the FTL must be reset with it. In the first
cycle after ``rst_n`` rises, BAR0 and the firmware slave accept transfers and registers
read their reset values. The block then clears its tables for ``NUM_CTX + 64`` cycles
(1,088 at the default size). CC.EN may be written during that time; CSTS.RDY rises only
after it. No port accepts a transfer whose logic is being cleared: the doorbell writes of
that period are dropped, because no queue exists yet.

BAR0
----

BAR0 decodes 128 KiB. Registers may be read and written with 32-bit or 64-bit accesses,
with any strobes, in INCR or FIXED bursts. Reads of unmapped space return zero and writes
to it are dropped. Every response is OKAY.

.. list-table:: Controller registers
   :header-rows: 1
   :widths: 10 10 18 62

   * - offset
     - name
     - reset
     - fields as built
   * - 00h
     - CAP
     - see fields
     - MQES FFFFh, CQR 1, AMS bit 0 = ``WRR_EN``, TO 2 (1 s), DSTRD, NSSRS 1, CSS bit 0
       (NVM command set), MPSMIN 0, MPSMAX 0, every other field 0
   * - 08h
     - VS
     - 00020000h
     - 2.0
   * - 0Ch
     - INTMS
     - 0
     - write 1 to mask an MSI vector, reads the mask
   * - 10h
     - INTMC
     - 0
     - write 1 to unmask, reads the mask
   * - 14h
     - CC
     - 0
     - EN, CSS, MPS, AMS, SHN, IOSQES, IOCQES
   * - 1Ch
     - CSTS
     - 0
     - RDY, CFS, SHST, NSSRO
   * - 20h
     - NSSR
     - 0
     - writing 4E564D65h starts an NVM subsystem reset
   * - 24h
     - AQA
     - 0
     - ASQS, ACQS (entries minus one)
   * - 28h
     - ASQ
     - 0
     - admin SQ base, 4 KiB aligned
   * - 30h
     - ACQ
     - 0
     - admin CQ base, 4 KiB aligned

The doorbell of SQ y's tail is at 1000h + (2y) * (4 << DSTRD) and that of CQ y's head at
1000h + (2y + 1) * (4 << DSTRD). Doorbells are decoded for y from 0 to 255, and one above
NUM_IOQ raises ``EVT_DB_NO_QUEUE``. A doorbell reads as zero, and a write to it is taken only
when both of its low byte strobes are set. A 64-bit write that covers two doorbells (DSTRD 0)
writes both, the lower address first.

BAR0 is never closed, a clear included. It takes one read every third cycle and one write
every fifth while RREADY and BREADY are held high. Doorbells written during a clear
are dropped without an event. MSI-X table and PBA accesses made during a clear are answered
after it. PBA writes are dropped.

The MSI-X table is at 10000h, 16 bytes an entry for NQ entries (message address low and
high, message data, vector control with the mask in bit 0, reset value 1). The PBA is at
11000h, one bit a vector. Both take 32-bit and 64-bit accesses.

Enable, shutdown and resets
---------------------------

Enabling
^^^^^^^^

When CC.EN is written from 0 to 1, the controller checks CC and AQA. CC.MPS must be 0,
CC.CSS must select the NVM command set, CC.AMS must be round robin (000b) or, where
``WRR_EN`` is set, weighted round robin with urgent (001b), and both AQA sizes must be at
least 1 (two entries). With a bad value the controller sets CSTS.CFS and CSTS.RDY stays 0
until CC.EN is written 0, which runs the drain and clears CFS. A build without ``WRR_EN``
reads CAP.AMS as 0 and refuses CC.AMS 001b this way. CSTS.CFS set by a fetch error or by
firmware stays set until the end of the next reset. With good values the controller loads
the admin queue pair from AQA, ASQ and ACQ by itself and sets CSTS.RDY. Firmware does not
take part, but it is told by an event (``EVT_CC_ENABLE``). Admin SQEs and CQEs are 64 and 16
bytes, and CC.IOSQES and CC.IOCQES must be 6 and 4 when I/O queues are created.

Resets
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - reset
     - kept
     - cleared
   * - ``rst_n``
     - nothing
     - everything
   * - function-level (``ep_flr_req``)
     - namespace formats
     - all function state, the MSI-X table, CC, AQA, ASQ, ACQ, features
   * - NSSR
     - namespace formats
     - as function-level, and CSTS.NSSRO is set
   * - CC.EN 1 to 0
     - AQA, ASQ, ACQ, the MSI-X table, features, namespace formats
     - I/O queues, commands, chunks, waiting completions
   * - shutdown (CC.SHN)
     - everything
     - nothing

Every reset but ``rst_n`` runs the same sequence of three phases:

- Quiesce. Arbitration and fetch stop, and no unit starts a host read or write request, an
  FTL command or an FTL write packet. A write burst whose address has left finishes its
  beats, and an FTL write packet already started finishes too. The controller waits at
  least 8 cycles and then until every outstanding host read has returned its last beat and
  every host write has its response.
- Abort. ``ftl_abort_req`` rises. From the next cycle until the cycle after
  ``ftl_abort_ack`` the FTL read stream and completion port take every beat (ready held
  high) and drop it. The acknowledge means
  that the FTL will send nothing more for any tag, and it ends every read pause (see Read
  pause).
- Clear. The soft state is cleared for ``NUM_CTX + 64`` cycles (1,088 at the default
  size). In the first cycle after it CSTS.RDY reads 0 (CC.EN, NSSR) or ``ep_flr_done``
  pulses (function-level reset). No command is started before that. The reset generation
  advances in the cycle before the clear's first, so firmware handles quoted from before
  the reset are rejected from then on.

From the fourth cycle after the BAR0 data beat that clears CC.EN or writes NSSR, and from
the third cycle after ``ep_flr_req`` rises, until the clear ends, no host read or write
address is offered that had not been offered before. While a unit is being cleared none of its ports accepts
a transfer: the FTL ports take nothing but the beats dropped during the abort, and BAR0
follows the rules given under BAR0. A function-level reset clears CC, AQA, ASQ and ACQ in
the first cycle of its clear, so the host may write them again while the tables are still
being cleared.

``rst_n`` clears every register at once and then runs the clear phase alone. In the first
cycle after ``rst_n`` rises, BAR0 and the firmware slave accept transfers.

The clear at the ports
^^^^^^^^^^^^^^^^^^^^^^

Let A be the cycle in which ``ftl_abort_ack`` is sampled high while ``ftl_abort_req`` is
high, and N be ``NUM_CTX + 64``. The clear takes cycles A + 2 to A + N + 1, and A + N + 2 is
the first cycle after it. The table gives what each port does around it. The same holds
for CC.EN, function-level reset and NSSR. A shutdown runs no clear, and its ports keep
working as in normal operation.

.. list-table::
   :header-rows: 1
   :widths: 24 19 19 19 19

   * - port
     - A + 1, before the clear
     - A + 2, first cycle
     - A + N + 1, last cycle
     - A + N + 2, first cycle after
   * - FTL completion
     - ready high, the beat is dropped
     - ready low
     - ready low
     - ready high, the beat is taken as usual
   * - FTL read data
     - ready high, the beat is dropped
     - ready low
     - ready low
     - as in normal operation: ready once a chunk is held for the next packet, which takes
       a few cycles after a clear
   * - FTL command, FTL write data, read pause
     - no valid
     - no valid
     - no valid
     - no valid until a command is fetched
   * - BAR0
     - as given under BAR0, doorbell writes dropped
     - as given under BAR0, doorbell writes dropped
     - as given under BAR0, doorbell writes dropped
     - as given under BAR0, doorbell writes taken as in normal operation
   * - firmware slave
     - every transfer taken
     - every transfer taken
     - every transfer taken
     - every transfer taken
   * - firmware completion or transfer post (CPL_STATUS, XFER_CTRL)
     - rejected as stale
     - rejected as stale
     - rejected as stale
     - checked against the generation as usual
   * - host AXI master
     - no new address
     - no new address, ready low on R and B
     - no new address, ready low on R and B
     - R ready, B ready unless four host write errors wait for firmware, addresses as
       work arrives

The FTL read stream and completion port take and drop every beat from the cycle after
``ftl_abort_req`` rises through A + 1. A doorbell counts in the cycle its data beat is taken,
and one taken from A to A + N + 1 is dropped without an event. A doorbell taken from the
reset write (or the rise of ``ep_flr_req``) until A is checked as in normal operation, so one
to a queue that does not exist raises ``EVT_DB_NO_QUEUE`` with its value, which also sets
AEN_PENDING bit 0, and the pointer that a valid one writes is lost in the clear. A BAR0 register read returns
the value the register holds in the cycle after its address is taken, so a CSTS read taken
in A + N + 1 reads RDY 0. A firmware post counts in the cycle the later of its address and
data beats is taken. In A + 1 the firmware unit drops a
completion that the command unit has not yet taken, and sets CPL_RESULT and XFER_STATUS to
their reset values. A post taken up to A whose register write takes effect in A + 1 or later
(a cycle after the take at the earliest, later behind a read) is dropped as well. It makes no
completion or transfer, counts in no ERR_COUNT field and raises no event. A post rejected
during the clear reads as rejected as stale in them after it, counts in ERR_COUNT and raises
``EVT_STALE`` as any other.

CSTS.RDY reads 0 from A + N + 2 (CC.EN, NSSR), ``ep_flr_done`` is high in A + N + 2 alone,
and the reset generation read in GEN has its new value from A + 1, one more than
before. A clear that restarts (an FLR or NSSR during a clear) starts again from its first
cycle and the generation advances again. After ``rst_n`` the clear takes the first N + 1
cycles after ``rst_n`` rises, with the same port rules, and the generation stays 0.

Every handshake output of the block is low in each cycle in which ``rst_n`` is low:
``s_bar0_awready``, ``s_bar0_wready``, ``s_bar0_bvalid``, ``s_bar0_arready``,
``s_bar0_rvalid``, ``m_host_awvalid``, ``m_host_wvalid``, ``m_host_bready``,
``m_host_arvalid``, ``m_host_rready``, ``ftl_cmd_valid``, ``ftl_cpl_ready``,
``ftl_wr_tvalid``, ``ftl_rd_tready``, ``ftl_rd_pause_valid``, ``s_fw_awready``,
``s_fw_wready``, ``s_fw_bvalid``, ``s_fw_arready`` and ``s_fw_rvalid``. These are the only
outputs with a path from an input, ``rst_n``, through logic. ``rst_n`` is budgeted as a
tenth of the period after the clock edge, so each keeps most of the period.

Resets that meet
^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - ``ep_flr_req`` or NSSR during another reset's quiesce or abort
     - It joins that reset. The sequence runs once, and ends as a function-level reset
       (CC, AQA, ASQ, ACQ and features cleared, ``ep_flr_done`` pulsed if an FLR took
       part).
   * - ``ep_flr_req`` or NSSR during a clear
     - The clear restarts from its first cycle as a function-level clear, so the bound
       grows by up to one more clear.
   * - CC.EN written 0 during a function-level reset
     - Nothing more happens. The reset in progress clears CC anyway.
   * - CC.EN written 1 again before CSTS.RDY falls
     - The reset runs to its end and CSTS.RDY falls for at least one cycle. The controller
       then sees CC.EN set and enables again as if the write had come after RDY fell.
   * - ``rst_n`` during any reset
     - Everything is cleared at once and the clear phase starts again from its first
       cycle. No port accepts a transfer during ``rst_n``.
   * - CC.SHN written during a reset
     - It is kept in CC and takes effect when the controller runs again. With CC.EN 0,
       SHST reads 10b once the reset has ended.

``ep_flr_req`` is taken on its rising edge and must stay high until ``ep_flr_done``.
CC.SHN written while CC.EN is 0 gives SHST 10b at once.

Drain bound
^^^^^^^^^^^

The drain bound, in cycles from the CC.EN write to CSTS.RDY falling, is
``16 + R + W + P + A + NUM_CTX + 64``, where:

- ``R`` is the longest time the host takes from a read address to that read's last beat,
- ``W`` the longest time from a write address to its response, the write's data beats
  included,
- ``P`` the longest time the FTL takes to accept the rest of one write packet (at most 128
  beats), and
- ``A`` the time the FTL takes to acknowledge the abort.

The same bound applies from ``ep_flr_req`` rising to ``ep_flr_done`` and from the NSSR write
to CSTS.RDY falling, plus one clear for each reset that restarts a clear. CAP.TO must cover
it (the controller's own share is 16 cycles plus the clear). With any of these terms
unlimited the bound is not finite, so a host or FTL that never answers holds the controller
in reset.

The bound rests on these promises of the units. Each is held by an assertion in every
top-level simulation, and the ``drain_bound`` proof assumes the unv_dma and unv_pi ones:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - unit
     - promise from the first cycle of quiesce
   * - unv_dma
     - Offers no new read or write address after its second cycle. ``dma_busy`` falls within
       ``8 + R + W`` cycles and stays low until the clear ends.
   * - unv_pi
     - Offers no first beat of an FTL write packet after the first cycle of quiesce. A first
       beat offered before then stays offered, unchanged, until the FTL takes it (AXI4-Stream
       does not let TVALID fall before the handshake), and its packet finishes. ``pi_busy`` is
       high while a beat is offered or a packet is unfinished, falls within ``8 + P`` cycles
       (``P`` counted from the first beat's offer) and stays low until the clear ends.
   * - unv_fetch, unv_xlat, unv_cpl, unv_irq
     - None of their own. A request they hand to unv_dma after quiesce has begun is never
       offered on AXI, does not count in ``dma_busy`` and is dropped by the clear.
   * - unv_cmd
     - Offers no new FTL command after the first cycle of quiesce.
   * - unv_arb
     - Makes no grant from the cycle after quiesce rises until the controller runs again.

Shutdown
^^^^^^^^

CC.SHN set to 01b (normal) or 10b (abrupt) sets CSTS.SHST to 01b and stops new fetches. The
controller treats the two alike. No fetch is granted from the third cycle after the BAR0 data
beat that sets CC.SHN. A fetch granted before that still reads its SQEs. Its read address is
offered by the 20th cycle after the beat while ARREADY stays high, and later by one cycle for
every cycle ARREADY is low. No other SQE read address is offered during the shutdown.
Commands already fetched run to their CQE, fused pairs among them (see Fused Compare and
Write), and so do the commands that such a read delivers.

A command has finished once the write response of its CQE has been taken. When every command
has finished and no host read or write is outstanding, the controller sends one FTL flush
(NSID FFFFFFFFh, a context of its own, no CQE) and sets SHST to 10b when the FTL completes
it, so SHST reads 10b only after every CQE write of the shutdown has been answered. Commands that the shutdown does not wait for are Asynchronous
Event Requests held by firmware and completions waiting only for a slot in a full CQ, because
the host may have stopped serving that CQ. CC.EN written 0 during a shutdown runs the reset
drain described above. SHST returns to 00b at its end, and then reads 10b again if CC.SHN is
still set. CC.SHN written 00b leaves SHST unchanged.

After an SQE read error (CSTS.CFS set) the SQEs of the failed read and of later reads of its
SQ are never delivered, and the shutdown does not wait for them. A first half waiting for its
second half is completed alone as described under Fused Compare and Write, and SHST reaches 10b as usual. CSTS.CFS
stays set, so the host must still reset the controller.

Queues
------

The admin pair is loaded at enable. I/O queues are created and deleted by firmware through
its queue registers after it has checked the admin command. Queue sizes are 2 to 65,536
entries for I/O queues and 2 to 4,096 for the admin queues. Only physically contiguous
queues are supported. One slot of every queue is left empty, so a queue of N entries holds
N - 1.

A doorbell is ignored, and raised to firmware as an event, in these cases:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - case
     - event
     - data
   * - queue y does not exist (not created, deleted, or y > NUM_IOQ)
     - ``EVT_DB_NO_QUEUE`` (3)
     - the value written
   * - SQ tail at or beyond the SQ size
     - ``EVT_DB_SQ_TAIL`` (1)
     - the value written
   * - CQ head not between the current head and the current tail
     - ``EVT_DB_CQ_HEAD`` (2)
     - the value written

An SQ is fetched only up to the tail the host wrote. Every fetch reads at most one
arbitration burst of SQEs and never crosses the queue's end or a 4 KiB boundary. SQEs of one
SQ are taken in SQ order, and their CQEs follow the order in which the commands complete.
The SQ head in a CQE is the index of the next SQE the controller has not yet taken from its
landing buffer: it is at least one past the completed command's slot and never beyond the tail.

A fetch is granted to an SQ only while the commands already fetched for its CQ, counting
grants still inside the arbiter, leave a free slot in that CQ. A fetched command therefore
rarely waits for a CQ slot. When one does (the CQ was shrunk by a head doorbell race or a
firmware completion came without a fetch), it joins that CQ's wait list, which resumes
whenever the CQ has a free slot, not only on the cycle of a head doorbell.

A fetch granted to an SQ before its delete takes effect still reads its SQEs. Its read
address is offered by the 9th cycle after the QCFG_CMD write is taken while ARREADY stays
high, and later by one cycle for every cycle ARREADY is low. Its commands run to their CQE
before the delete completes. No other SQE read of the SQ is offered after the write.
QCFG_STATUS reads done once every command of the SQ has its CQE queued behind its data on
the one write ID. The Delete's completion, posted after that, is written after them, so no
command of a deleted SQ writes host memory or posts a CQE after the host sees the delete
complete.

Arbitration
-----------

The arbiter picks an SQ and grants it one fetch of up to one arbitration burst of SQEs.
The burst is 2^AB SQEs, with AB in FEAT_ARB bits 2:0 (Set Features Arbitration), and AB
111b means no limit. A fetch also ends at the SQEs the host has published, at the end of the
queue, at a 4 KiB boundary, at the max read request size (2 << ``ep_max_read_req`` SQEs),
at the free slots of the SQ's CQ and at the fetch resources its class may use, so one fetch
reads at most 64 SQEs. Both arbitration methods grant an SQ only when all of these hold:

- the SQ exists and its fetch head is not at its tail,
- no grant to the SQ, or to another SQ of its CQ, is still in flight (a grant is in flight
  until its new fetch head and CQ credit are visible to the arbiter, about ten cycles),
- its CQ exists and has a free slot not promised to a command already fetched, and
- the fetch tags, landing space and contexts its class may use leave room for at least one
  SQE after every grant in flight has taken a full burst.

Round robin (CC.AMS 000b) takes every SQ, admin included, in turn by SQ ID, regardless of
the priority field.

Weighted round robin with urgent priority (CC.AMS 001b, built with ``WRR_EN``) sorts the
SQs into classes by the priority set at Create I/O SQ (QCFG_ATTR bits 9:8):

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - class
     - SQs
     - rule
   * - admin
     - SQ 0
     - granted before every other class
   * - urgent
     - priority 00b
     - granted before high, medium and low, in turn by SQ ID among the urgent SQs
   * - high, medium, low
     - priority 01b, 10b, 11b
     - weighted round robin, in turn by SQ ID within each class

High, medium and low each hold a credit of HPW + 1, MPW + 1 and LPW + 1 grants (FEAT_ARB
bits 31:24, 23:16 and 15:8, 0's based). A grant goes to the first of high, medium and low,
in that order, that has an SQ to grant and credit left, and takes one credit from that class.
When no class with SQEs to fetch and a free CQ slot has credit left, all three credits are
reloaded. A class whose SQs all have a grant in flight is passed over and keeps its credit,
so with every class backlogged each round still holds HPW + 1 high, MPW + 1 medium and
LPW + 1 low grants. The order of grants inside a round is free. A weight written while
credits are partly used applies from the next reload.

Each class keeps its own round-robin position and its credit. An SQ that empties, is
deleted, or waits for room in its CQ is passed over without moving either, and a class with
nothing to grant keeps its credit, so no SQ starves while its class is granted.

Admin and urgent fetches have a reserve that weighted grants always leave free: one maximal
burst of landing space (64 SQEs), two fetch tags and ``NUM_CTX / 16`` contexts. The admin SQ
has a further ``NUM_CTX / 64`` contexts of its own. A weighted grant takes whatever is left
outside the reserve, up to one burst.

Urgent bound
^^^^^^^^^^^^

With the admin SQ empty, an urgent SQ that the host has made non-empty gets its fetch read
address (ARVALID) after at most one burst of each other non-empty urgent SQ, besides the
grants of other classes that had already left the arbiter. In cycles, from
the doorbell's BAR0 data beat to the fetch read address, the bound is::

   T = 40 + k * (R + 2 * 128 + 16)

where ``k`` is the number of other non-empty urgent SQs and ``R`` the longest time the host
takes from a read address to that read's last beat (``R`` as in the drain bound). Each
burst ahead of it may hold the reserve's landing space until its SQEs, and the at most 128
SQEs landed before them, have been handed on at two cycles an SQE. The bound in cycles
assumes that the urgent SQ's CQ has a free slot, that ARREADY is not held low, and that
fewer than ``NUM_CTX / 16`` admin and urgent commands (64 at the default size) are in
flight, since contexts come back only when commands complete.

Commands
--------

Read, Write, Write Zeroes, Flush and Compare on I/O queues run in hardware, and so do fused
Compare and Write pairs and the admin Abort command (see "Fused commands and abort"). Other
admin commands and every other I/O opcode are handed to firmware with their context. The
hardware checks each I/O command in this order, and the first failing check completes it
without an FTL command:

.. list-table:: Status mapping
   :header-rows: 1
   :widths: 55 20 25

   * - condition
     - status (SCT/SC)
     - found
   * - NSID not active (Flush with FFFFFFFFh is allowed)
     - 0/0Bh
     - decode
   * - PSDT 11b, PSDT not 00b while SGL is not built, PRINFO not valid for the namespace
       format, transfer above MDTS
     - 0/02h
     - decode
   * - SLBA + NLB beyond the namespace size
     - 0/80h
     - decode
   * - PRP1 not dword aligned, a data page pointer after PRP1 with a page offset, a list
       pointer not qword aligned
     - 0/13h
     - data transfer
   * - host read error on data or a PRP list
     - 0/04h
     - data transfer
   * - SGL descriptor type, segment, descriptor count and length faults (see Scatter gather
       lists)
     - 0/11h, 0/0Dh, 0/0Eh, 0/0Fh, 0/10h
     - data transfer
   * - host read error on an SGL segment
     - 0/04h
     - data transfer
   * - guard, application tag, reference tag
     - 2/82h, 2/83h, 2/84h
     - PI check
   * - FTL status
     - passed through (for example 2/81h, 2/85h)
     - FTL completion

PSDT is checked on Read, Write and Compare. Write Zeroes and Flush ignore it. MDTS limits the
data bytes alone, not metadata interleaved with them (the base specification counts it), and
does not apply to Write Zeroes and Flush. A command that ends with 0/13h may have read its
list page before the fault was found.

The first error of a command sets its status. Every error the controller finds itself
carries DNR set and M and CRD clear. FTL and firmware status fields pass through unchanged. A read whose data fails is still completed
by the FTL. Its host buffer is undefined: blocks that landed before the error was found may
have been written, the failing block among them, and blocks that land after it are dropped
without host writes. No host write of a command follows its CQE. A write-direction command
(Write, Compare) that fails after its FTL command was sent is abandoned at the FTL and gets
one CQE with the first error.

Data transfer
-------------

Data moves in units of 4 KiB of block data (eight 512 B blocks or one 4 KiB block) with
their metadata. PRP1 may carry a page offset and then covers the rest of its page. PRP2 is
the second data page when the transfer ends within two pages, and otherwise points to a PRP
list, at any qword-aligned offset in its page. The last entry of a list page is a pointer to the next list page only when more than
one page of data remains after it. Otherwise it is the last data pointer. Memory page size
is 4 KiB.

Metadata is either inline after each block (extended LBA) or a contiguous buffer at MPTR
(8 bytes a block). With PRACT set on an 8-byte metadata format the PI is inserted or
stripped by the controller and does not cross the host link.

Every PRP list read and SGL segment read carries the generation of the command it was
issued for. A command can end while one of these reads is still outstanding (after a data
read error, for example), and its context can then be given to a new command. Such a read is
stale. When it returns, its beats are dropped and none of its entries or descriptors is used
for the new command or any other. The new command's own list and segment reads are made as
usual. They use the same ARID as the stale read and therefore return after it. An SGL command
whose data read fails does not wait for its own outstanding segment reads before it
completes. No PRP list read or SGL segment read of a command is offered after its CQE
address, whether the command succeeds or fails, so the host may free its lists and segments
once it sees the CQE (a read offered before the CQE may still return after it).

Scatter gather lists
^^^^^^^^^^^^^^^^^^^^

Where ``SGL_EN`` is set, Read, Write and Compare take PSDT 01b and 10b, and DPTR holds the
first descriptor of the data SGL (SGL1). The build reports SGL in bit 0 of the firmware
BUILD register, and firmware then returns SGLS 000F0001h in Identify Controller: SGLs with
byte alignment and granularity, Bit Bucket descriptors, a byte-aligned contiguous metadata
buffer, SGLs longer than the data, and MPTR holding an SGL. Where ``SGL_EN`` is clear, BUILD
bit 0 reads 0, SGLS is 0 and PSDT 01b and 10b end with Invalid Field in Command. PSDT 11b
ends that way in either build. Admin commands use PRP.

A descriptor is 16 bytes: the address in bytes 7:0, the length in bytes 11:8 and the
identifier in byte 15 (type in bits 7:4, subtype in bits 3:0). These descriptors are
supported, each with subtype 0h:

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - descriptor
     - type
     - use
   * - Data Block
     - 0h
     - the next ``length`` bytes of the stream are at ``address`` in host memory
   * - Bit Bucket
     - 1h
     - on a read, the next ``length`` bytes of the stream are dropped and nothing is written
       to the host. On a write or compare the descriptor is ignored and stands for no bytes.
   * - Segment
     - 2h
     - the next segment is ``length / 16`` descriptors at ``address``
   * - Last Segment
     - 3h
     - as Segment, and the segment it points to is the last one

The stream of a command is the data the host sees, in data order. It is the blocks' data
with each block's 8 bytes of metadata after it in extended-LBA layout when the metadata
crosses the link, and the blocks' data alone otherwise. Descriptors are used in order, and
a descriptor of length 0 stands for no bytes. SGL1 counts as a segment of one descriptor. A
Segment or Last Segment descriptor must be the last descriptor of its segment, and the walk
goes on in the segment it points to. The SGL ends with the last descriptor of a segment
whose last descriptor is a Data Block or a Bit Bucket. Data Block addresses and lengths may
have any byte alignment, and a Data Block may cross host pages. A segment must be qword
aligned and may cross host pages.

In separate-metadata layout, when the metadata crosses the link (8 bytes a block, PRACT
clear), the metadata stream of 8 bytes a block is placed by MPTR. With PSDT 01b MPTR is the
address of a contiguous buffer at any byte alignment, as with PRP. With PSDT 10b MPTR is the
qword-aligned address of a segment of exactly one descriptor, the first of the metadata SGL,
which is walked by the same rules over the metadata stream. MPTR is not read in the other
layouts.

An SGL that describes more bytes than the transfer is accepted. The walk reaches, in order,
the descriptors that hold the transfer's bytes, the zero-length descriptors among them and
the Segment and Last Segment descriptors that lead to them. Nothing after the descriptor
that holds the last byte is reached. Descriptors that are not reached are never checked.
They may still be read, because segments are read ahead of use and a Segment or Last
Segment descriptor is followed as soon as it has been read, but a read never goes past the
end of a segment and never crosses a 4 KiB boundary. A command's descriptors are reached
unit by unit, and the first error reached sets the status. When the data SGL and the
metadata SGL both fail within one unit, either of the two statuses may be returned.

A walk may follow at most 16 Segment or Last Segment descriptors in a row without reaching a
descriptor that stands for bytes of the stream (a Data Block of non-zero length, or a Bit
Bucket of non-zero length on a read). SGL1 counts as one of the 16 when it is a Segment or
Last Segment descriptor, and the count starts again after every descriptor that stands for
bytes. The 17th such descriptor is an error, which is reached and reported like the other
rows of the table below. Its segment is not read, so a chain of segments that loops without
data ends the command instead of holding a walker. The data SGL and the metadata SGL are
counted on their own.

We report this error as Invalid SGL Segment Descriptor (0/0Dh). The base specification
gives that status to a Segment or Last Segment descriptor that the controller cannot follow,
while Invalid Number of SGL Descriptors (0/0Eh) is for a segment descriptor that is not the
last of its segment and SGL Descriptor Type Invalid (0/11h) is for a type or subtype that is
not supported. The descriptor past the bound is well placed and of a supported type, so only
0/0Dh describes it.

.. list-table:: SGL errors
   :header-rows: 1
   :widths: 62 18 20

   * - error reached
     - status (SCT/SC)
     - name
   * - a type other than 0h to 3h, or a subtype other than 0h
     - 0/11h
     - SGL Descriptor Type Invalid
   * - a Segment or Last Segment descriptor in a last segment (a segment that a Last
       Segment descriptor points to)
     - 0/0Dh
     - Invalid SGL Segment Descriptor
   * - a Segment or Last Segment descriptor that is not the last descriptor of its segment
     - 0/0Eh
     - Invalid Number of SGL Descriptors
   * - a Segment or Last Segment descriptor whose length is 0 or not a multiple of 16, or
       whose address is not qword aligned, and MPTR not qword aligned with PSDT 10b
     - 0/0Dh
     - Invalid SGL Segment Descriptor
   * - the 17th Segment or Last Segment descriptor in a row without a descriptor that
       stands for bytes
     - 0/0Dh
     - Invalid SGL Segment Descriptor
   * - the data SGL ends before the transfer does
     - 0/0Fh
     - Data SGL Length Invalid
   * - the metadata SGL ends before the metadata transfer does
     - 0/10h
     - Metadata SGL Length Invalid
   * - an error response on the read of a descriptor that is reached, or of any byte of the
       segment before it
     - 0/04h
     - Data Transfer Error

A descriptor that meets several rows takes the first of them. SGL Offset Invalid (0/16h) is
never returned, because the offset subtype belongs to the fabrics transports and takes
0/11h here. Errors on data reads are reported as for PRP. SGL errors are found during the
data transfer, so a read that fails may already have written the host bytes of its failing
unit that come before the failing descriptor. No later byte is written. A write or compare
that fails after its FTL command was sent is abandoned at the FTL as described under
Commands.

Protection information
----------------------

The block checks, inserts and strips end-to-end protection information (PI) with a 16-bit
guard, as the NVM Command Set Specification section 5.2 defines it. The PI of a block is
an 8-byte tuple: the guard in bytes 0 and 1, the application tag in bytes 2 and 3 and the
reference tag in bytes 4 to 7, each field big-endian in host memory.

Formats
^^^^^^^

A namespace format (``NS_TABLE``) has 512 B or 4 KiB blocks, with no metadata or with
8 bytes of metadata a block, and a PI type of 0 (none), 1, 2 or 3. With a PI type the
tuple is the whole of the metadata. The metadata sits after each block in host memory
(extended LBA) or in a contiguous buffer at MPTR, 8 bytes a block in block order (separate
metadata). A PI type on a format without metadata is not valid.

On a format with metadata, the FTL streams carry each block's 8 metadata bytes in TUSER on
the block's last beat and ``ftl_cmd_pi`` is set. Without a PI type the metadata bytes are
carried unchecked in both directions and PRINFO is ignored. The buffer and the FTL always
see the same layout, whatever the host layout and PRACT.

Command fields
^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field
     - use
   * - CDW12 bit 29, PRACT
     - 1: the controller inserts the PI on a write and strips it on a read, so no
       metadata crosses the host link. 0: the PI crosses the host link.
   * - CDW12 bit 28, PRCHK guard
     - check the guard
   * - CDW12 bit 27, PRCHK application tag
     - check the application tag under its mask
   * - CDW12 bit 26, PRCHK reference tag
     - check the reference tag
   * - CDW14
     - initial reference tag, used by types 2 and 3
   * - CDW15 bits 15:0
     - application tag: the expected value, and the value inserted under PRACT
   * - CDW15 bits 31:16
     - application tag mask: a 1 bit is compared

These fields apply to Read, Write and Compare on a namespace with a PI type. Write Zeroes
and Flush move no data and are never checked.

Reference tags
^^^^^^^^^^^^^^

Block i of a command (i = 0 for the block at SLBA) has an expected reference tag that
depends on the type. All sums are modulo 2^32.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - type
     - expected and inserted reference tag
     - reference tag check
   * - 1
     - SLBA bits 31:0 plus i
     - as PRCHK says. CDW14 is not used.
   * - 2
     - CDW14 plus i
     - as PRCHK says
   * - 3
     - CDW14 for every block, when inserted
     - never made. PRCHK bit 26 set ends the command with 0/02h.

Guard
^^^^^

The guard is the CRC-16 of the block's data bytes (512 or 4,096, not the metadata) with
the T10-DIF polynomial 8BB7h, initial value 0000h, no reflection and no final XOR. Bytes
enter in address order, each most significant bit first. The CRC of the nine ASCII bytes
"123456789" is D0DBh.

Checks
^^^^^^

A block is checked when its namespace has a PI type, in both directions, against the
tuple it carries: the host's tuple on a write without PRACT, and the FTL's tuple on every
read. A write with PRACT has no host tuple, so nothing is checked and PRCHK is ignored.
For each PRCHK bit that is set:

- guard: the tuple's guard must equal the CRC-16 of the block.
- application tag: (tuple application tag AND mask) must equal (CDW15 application tag AND
  mask).
- reference tag: the tuple's reference tag must equal the expected reference tag.

Escape values turn every check of one block off. For types 1 and 2 a tuple whose
application tag is FFFFh is not checked. For type 3 a tuple whose application tag is FFFFh
and whose reference tag is FFFFFFFFh is not checked. The escapes apply in both directions.

When several checks fail on one block, the guard is reported first, then the application
tag, then the reference tag. The command's status comes from the first failing block in
LBA order, unless an earlier error of the command has already set it.

A read's data goes to the host as it lands, ahead of its block's check, and the CQE waits
for every block's check. A read that fails a check may therefore have written the host bytes
of its failing block and of the blocks before it, but never of a block that lands after the
failing one. Its CQE carries the PI status and follows every host write of the command.

.. list-table:: PI statuses
   :header-rows: 1
   :widths: 40 20

   * - check
     - status (SCT/SC)
   * - guard
     - 2/82h
   * - application tag
     - 2/83h
   * - reference tag
     - 2/84h

A PI error is recorded in the error log like any other error the hardware finds (see Error
log), with parameter error location FFFFh and the LBA of the failing block (SLBA plus i)
whose check set the command's status.

Writes
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - PRACT
     - from the host
     - to the FTL, TUSER[63:0] of each block
   * - 0
     - data and PI, inline (extended LBA) or at MPTR
     - the host's tuple, unchanged
   * - 1
     - data only
     - the inserted tuple: the guard computed over the block, the CDW15 application tag
       (unmasked) and the expected reference tag

Compare is handled exactly as a Write. When a check fails, the packet that holds the
failing block ends at that block's last beat, which carries ``tlast`` and the abandon bit.
The blocks before it in the packet are sent whole. Nothing more of the command is sent,
its later units are dropped, and the command completes with the PI status after the FTL
completion. The FTL must not store the block that carries the abandon bit, and the media
contents of the command's blocks are then undefined.

Reads
^^^^^

The FTL sends every block's stored tuple on its last beat. The block is checked before any
of its bytes are written to the host.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - PRACT
     - to the host
   * - 0
     - data and the FTL's tuple, unchanged, inline (extended LBA) or at MPTR
   * - 1
     - data only. The tuple is checked and then dropped.

When a check fails, no byte of a block that lands after the failing block is written to the
host. The failing block and the blocks before it may have been written, as described under
Checks. The FTL still sends all of the command's packets, which are taken and dropped, and
the CQE carries the PI status.

Refused commands
^^^^^^^^^^^^^^^^

Read, Write, Compare and Write Zeroes end with Invalid Field in Command (0/02h), without
an FTL command, when PRINFO is not valid for the namespace format:

- the format has a PI type but no metadata
- the type is 3 and PRCHK bit 26 (reference tag) is set
- in a build without ``PI_EN``, the format has metadata or a PI type, or PRINFO is not
  zero.

A build without ``PI_EN`` reports so in ``BUILD`` bit 1.

Host memory master
------------------

.. list-table:: AXI IDs
   :header-rows: 1
   :widths: 25 75

   * - ID
     - use
   * - AWID 00h
     - every write: data, CQEs, MSI and MSI-X
   * - ARID 00h to 7Fh
     - data reads, one ID a read tag
   * - ARID 80h to 9Fh
     - SQE fetches
   * - ARID A0h to BFh
     - PRP list and SGL segment reads

Reads may return in any order and interleaved between IDs. Bursts are INCR with 32-byte
beats, never cross a 4 KiB boundary, and are never longer than the max read request size
(reads) or the max payload size (writes). These limits are lengths, not aligned windows, and
a length runs from the first byte to the end of the last beat. Controller-to-host bytes of
one read unit that are host-contiguous are joined into writes up to these limits, so an
extended-LBA read writes a block's data, its PI and the next block's data in one burst. A
write whose next piece was dropped after a failed check may end with a beat that has no byte
strobes. The CQE address leaves one cycle after the CQE is ready when the write channel is
idle. Writes are issued in the order the events happen: a command's data writes, then its
CQE, then the interrupt. A read's data write address may leave before that data is in the
staging buffer's RAM, and its W beats follow once it is. A read's CQE address may leave
while the W beats of its last data are still being sent, and the one write ID keeps the
CQE's data beat behind them. Nothing waits for a write response. A read error response on a
fetch sets CSTS.CFS and raises ``EVT_FETCH_ERR``.

A write error response (SLVERR or DECERR) is counted in ERR_COUNT bits 31:16, its address
is kept in ERR_ADDR, and it raises ``EVT_HWRITE_ERR`` with the low 32 bits of that address as
the event's data.
unv_dma holds up to four such events for the event FIFO. While four are waiting it holds
BREADY low, so no error response is lost before it reaches the event FIFO. BREADY is low
only briefly, because the event FIFO takes events from its sources in turn whether or not it
has room (see Events).

Completions and interrupts
--------------------------

The CQE carries DW0, DW1, the SQ head, the SQ ID, the CID, the phase tag and the status.
Hardware commands have DW0 and DW1 zero. The phase of a new CQ starts at 1 and flips each
time the tail wraps. CQEs to one CQ are written in the order their commands became ready
to complete. No CQE is written into the slot at the CQ head. A full CQ keeps its waiting
completions and never delays another CQ, and its SQs are not fetched while the commands
already fetched for them would overfill it.

With MSI-X enabled, each CQ with interrupts enabled fires its vector. The admin CQ and
vectors whose coalescing is disabled fire on every CQE. Other vectors fire when the
aggregation threshold (``FW_FEAT_COAL`` bits 7:0, 0's based) is reached or the aggregation
time (bits 15:8, 100 us units) has passed since the vector's first uncounted CQE. One 100 us
tick (60,000 cycles) serves every vector, so a vector fires between (TIME - 1) and TIME ticks
after its first uncounted CQE, and TIME 0 fires the cycle after the CQE is counted. A masked
vector, or every vector under the function mask, sets its pending bit when it would fire
(threshold or time reached), not on every CQE, and its count runs on across the mask. It
fires when unmasked. The MSI-X write is 4 bytes of message data at the entry's address. With
MSI-X off and MSI on, MSI is used. The vector modulo 2^MME (MME taken as at most 5) replaces
the low MME bits of ``ep_msi_data``, INTMS bit (vector modulo 2^MME) masks it, and a message
held by the mask is sent when INTMC clears the bit.
With both off, ``ep_intx`` is high while a CQ with interrupts enabled holds entries not yet
consumed and vector 0 is not masked by INTMS. It rises in the third cycle after a completion
takes its CQ slot, which is one cycle before the CQE's write address is offered when no write
waits ahead of it. It follows an INTMS or INTMC write in the third cycle after the BAR0 data
beat, and a CQ head doorbell in the eighth (the ninth for the upper doorbell of a 64-bit
write), and later only while events of earlier invalid doorbells wait to reach the event
FIFO.

FTL ports
---------

Commands and completions
^^^^^^^^^^^^^^^^^^^^^^^^

Every hardware command goes to the FTL once with its context index as the tag. The FTL
returns exactly one completion for every command it received, in any order. For a read it
sends every data packet before the completion, whatever the status, so a read that fails at
the FTL still delivers all its units. A tag is not
reused before its completion has been taken and the CQE has been issued. Compare goes to
the FTL with its host data like a write, and the FTL returns 2/85h when the data differs.

Data streams
^^^^^^^^^^^^

Both streams carry one packet for every unit: 4 KiB of block data, eight 512 B blocks or
one 4 KiB block, or fewer blocks for the last unit of a command. ``tlast`` ends the packet,
and no beat of another packet comes between its beats, while TVALID may be low between
them. Packets of different tags may alternate. Packets
of one tag go in LBA order.

On the write stream the packets of different tags need not follow the order of their FTL
commands. The next packet is the oldest unit whose host data has landed and whose tag has
no earlier packet still to send, so a write whose host data comes late is passed by the
writes behind it. A tag's next packet starts only after its previous packet has left the
controller. While its units are being made, a write holds at most half the write chunks of
BUF_QUOTA (rounded down, and at least one) in units not yet sent, so a write whose host
data is late leaves the rest of the quota to the others.

.. list-table:: TUSER
   :header-rows: 1
   :widths: 15 85

   * - bits
     - meaning
   * - 63:0
     - the block's PI tuple on its last beat (guard 63:48, application tag 47:32,
       reference tag 31:0), when the command has ``ftl_cmd_pi``
   * - 64
     - block end, on each block's last beat
   * - 65
     - abandon: the controller gives the command up. It comes with ``tlast``. The FTL takes
       nothing more of that tag and completes it.

Read packet length
^^^^^^^^^^^^^^^^^^

unv_pi checks the length of every read packet against its unit. A 512 B block is 16 beats
and a 4 KiB block 128 beats, and a packet holds eight 512 B blocks, one 4 KiB block, or the
blocks left in the command if fewer. A packet is short when ``tlast`` comes before its last
beat, and long when its last beat has no ``tlast``. A packet for a command whose blocks have
all arrived is long too, and its length is taken as one block. For a wrong packet:

- A short packet ends at its ``tlast`` beat. A long packet is ended at its last beat, and
  its further beats, up to and including ``tlast``, are taken and dropped.
- The beats taken up to the end land, and the blocks before the end are checked as usual.
  The block that holds the end is reported as failed.
- The command ends with Internal Error (0/06h), unless an earlier error of the command has
  already set its status. Its later packets are taken and dropped. As for a failed check
  (see Checks), the failing block's landed bytes may have been written to the host, but no
  byte of a block that lands after it.
- The error log entry carries the LBA of the wrong packet's first block.
- The next packet, of any tag, starts with the beat after ``tlast`` and is handled as usual.

TUSER[63:0] is zero on beats that are not a block's last beat. The tuple's fields are
big-endian in host memory, so TUSER[63:0] is the 8 PI bytes of the host layout in reverse
byte order. On the read stream, block boundaries are taken from the block end bit.

``tdata`` carries bytes in little-endian lane order (byte 0 in bits 7:0). A write's FTL
command precedes its first data packet, and a read's FTL completion follows its last data
packet.

Read pause
^^^^^^^^^^

Read data leaves for the host only as the command's host addresses are known, so a Read
whose SGL translation waits (a segment read the host holds) keeps its landed units in the
buffer. We ask the FTL to hold back the packets of such a tag, so that it cannot take the
whole read quota and stop the one read stream for every other tag.

A message names a tag in ``ftl_rd_pause_tag`` and is a pause when ``ftl_rd_pause_on`` is 1
and a resume when it is 0. It is taken in a cycle in which ``ftl_rd_pause_valid`` and
``ftl_rd_pause_ready`` are both high. The three outputs come from flops and stay unchanged
until the message is taken, except at an abort. The FTL must keep to these rules:

- After it takes a pause for tag T, it starts no new packet of T until it takes a resume for
  T. A packet whose first beat was offered before the pause was taken is finished as usual,
  and packets of other tags go on.
- It ignores a resume for a tag that it holds no pause for.
- It takes a pause within 9 cycles of its offer. A slower FTL is still correct, but may
  start further packets of T (see below).

The controller counts, for each tag, the read units that wait for their host writes: a
unit counts from its packet's first beat until its last host write address is issued, or
until its chunk goes back without one (a failed unit). Such a unit holds its chunk, so
these are the chunks that a Read whose translation waits keeps from the other tags. A Read
whose translation keeps up has its writes issued as its data lands, and is rarely paused.
The controller pauses T when its count reaches the cap ``C`` and resumes T when the count
falls below ``C`` again. With ``Q`` the read quota of BUF_QUOTA, ``C`` is ``Q`` / 2
rounded down, at least 1 and at most ``RD_PAUSE_UNITS`` (8 by default). With
``RD_PAUSE_UNITS`` 0 no message is ever offered, and ``ftl_rd_pause_valid`` stays low. The
caps at the reset quota are:

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - build
     - buffer
     - read quota ``Q`` at reset
     - cap ``C``
   * - full
     - 128 KiB
     - 16
     - 8
   * - place and route
     - 16 KiB
     - 2
     - 1
   * - formal
     - 16 KiB
     - 2
     - 1

A pause is offered in the sixth cycle after the first beat of the packet that brings its
tag to the cap, when no other message waits. Resumes go ahead of pauses. A packet of the
right length is at least 16 beats long, so an FTL that takes the pause within 9 cycles
starts no further packet of that tag, and a Read whose translation waits keeps ``C``
waiting units. A packet of T that was begun before the pause was taken still gets a chunk
while T holds fewer than ``Q`` chunks, since the cap leaves at least ``Q - C`` chunks to
the other tags and to the empty chunk that ingress keeps for the next packet. The translation
unit holds a waiting context's later requests apart from its parking places (see Where
requests meet), so the waiting units of a paused tag do not stop the requests of other
Reads. With ``Q`` of 2, a held tag with one late packet takes both chunks, and the other
tags wait until one of them is freed.

The pauses also slow Reads whose host writes lag behind their data, since those units count
as waiting too. The cap is half the quota, at which every throughput test meets its target
(README, Measured results).

The controller keeps at most 16 tags with a pause outstanding, counting those whose resume
has not been taken yet. A tag that reaches the cap while all 16 are in use is not paused,
and its next packet checks it again. With the reset quota and a cap of 8, at most 2 tags
can hold the cap at once.

A Read completes only after the host writes of all its units are issued, so its resume is
decided by then, but the message can still wait at the port when the tag is reused. The
FTL then holds the new command's packets until it takes the resume.

What the FTL sees at each reset:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - reset
     - read pauses
   * - ``rst_n``
     - ``ftl_rd_pause_valid`` is low while ``rst_n`` is low and until a packet reaches the
       cap. The FTL, reset with the controller, starts with every tag resumed.
   * - function-level, NSSR, CC.EN 1 to 0
     - From the second cycle of ``ftl_abort_req`` until the clear has ended no message is
       offered. A message offered in its first cycle may be taken, and the FTL drops every
       message taken while ``ftl_abort_req`` is high. The acknowledge ends every pause at
       the FTL, and the clear forgets them in the controller, so every tag is resumed when
       the controller runs again.
   * - shutdown
     - No change. Pauses and resumes go on while the outstanding Reads finish.

Abort
^^^^^

``ftl_abort_req`` rises during a reset drain. The FTL stops sending, raises
``ftl_abort_ack`` and holds it until ``ftl_abort_req`` falls, then lowers it. After the
acknowledge it sends nothing more for any tag and forgets every command and every read
pause.

The FTL sends a completion or a read packet only for a tag whose command it holds. A beat
for any other tag is outside the protocol and its outcome is not specified, except in the
cycles in which the controller drops every beat (from the cycle after ``ftl_abort_req``
rises through A + 1, see The clear at the ports). The block does not check tags against
the commands it has issued.

Firmware registers
------------------

The firmware slave is 32-bit. Registers not listed read as zero. Every response is OKAY.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - offset
     - name
     - fields
   * - 000h
     - VERSION
     - 00010000h
   * - 004h
     - IRQ_STATUS
     - write 1 to clear: 0 mailbox, 1 event, 2 transfer done, 3 queue command done, 4 error
       log entries waiting, 5 asynchronous event pending (bits 0, 1, 4 and 5 follow their
       source and are not cleared by the write)
   * - 008h
     - IRQ_ENABLE
     - same bits; ``fw_irq`` is the OR of status and enable
   * - 00Ch
     - CTRL
     - bit 0 write 1: set CSTS.CFS
   * - 010h, 014h
     - CC_MIRROR, CSTS_MIRROR
     - read-only images
   * - 018h
     - GEN
     - the reset generation, 3:0
   * - 020h
     - MBOX_STATUS
     - 15:0 entries waiting
   * - 024h
     - MBOX_POP
     - write 1: latch the next entry into the MBOX registers
   * - 028h
     - MBOX_HANDLE
     - 9:0 context, 19:16 generation, 31 valid
   * - 02Ch
     - MBOX_SQID
     - SQ ID
   * - 040h to 07Ch
     - MBOX_SQE
     - the 16 dwords of the SQE
   * - 080h to 088h
     - CPL_HANDLE, CPL_DW0, CPL_DW1
     - the completion to post
   * - 08Ch
     - CPL_STATUS
     - 14:0 status field; the write posts the completion
   * - 090h
     - CPL_RESULT
     - bit 0 accepted, bit 1 rejected as stale, bit 2 busy (the post is still being taken).
       Firmware reads CPL_RESULT until it reads accepted or rejected, and makes no other post
       meanwhile.
   * - 0A0h to 0A8h
     - XFER_HANDLE, XFER_OFFSET, XFER_LEN
     - a transfer: the command, the byte offset (a multiple of 4 KiB) and length (4 to
       4,096 bytes) in its data
   * - 0ACh
     - XFER_CTRL
     - bit 0: 0 chunk to host, 1 host to chunk; the write starts it
   * - 0B0h
     - XFER_STATUS
     - bit 0 busy, bit 1 done, bit 2 rejected as stale, 30:16 status
   * - 0B4h
     - XFER_TOTAL
     - bytes of the command's whole data transfer (for example NUMD of Get Log Page), which
       decides whether PRP2 is a data pointer or a list
   * - 0C0h to 0D0h
     - QCFG_QID, QCFG_BASE_LO, QCFG_BASE_HI, QCFG_SIZE, QCFG_ATTR
     - queue ID, base, entries minus one, attributes (7:0 CQ of an SQ, 9:8 priority, 23:16
       vector, 24 interrupts enabled)
   * - 0D4h
     - QCFG_CMD
     - 1 create SQ, 2 create CQ, 3 delete SQ, 4 delete CQ; the write starts it
   * - 0D8h
     - QCFG_STATUS
     - bit 0 busy, bit 1 done, bit 2 error, set with done (queue ID 0 or out of range, a
       base that is not 4 KiB aligned, or CC.IOSQES not 6 or CC.IOCQES not 4 at a create)
   * - 0E0h
     - EVT_STATUS
     - 15:0 events waiting, 30:16 events dropped since bit 31 was cleared (held at 7FFFh),
       31 overflow (write 1 to clear bits 31:16)
   * - 0E4h
     - EVT_POP
     - write 1: latch the next event
   * - 0E8h, 0ECh
     - EVT_DATA0, EVT_DATA1
     - 7:0 kind, 15:8 queue ID, 31 valid; the event's data
   * - 100h
     - FEAT_ARB
     - 2:0 arbitration burst (log2), 15:8 low, 23:16 medium, 31:24 high priority weight
   * - 104h
     - FEAT_MDTS
     - 3:0 MDTS in 4 KiB pages (log2), 0 for no limit
   * - 108h
     - FEAT_COAL
     - 7:0 aggregation threshold, 15:8 aggregation time
   * - 110h to 120h
     - FEAT_CD
     - coalescing disable, a bit a vector
   * - 130h
     - BUF_QUOTA
     - 7:0 write chunks, 15:8 read chunks
   * - 134h
     - ERR_COUNT
     - 15:0 stale handles rejected, 31:16 host write errors
   * - 138h, 13Ch
     - ERR_ADDR_LO, ERR_ADDR_HI
     - the address of the last host write error
   * - 140h
     - BUILD
     - 0 SGL, 1 PI, 2 WRR built; 15:8 I/O queue pairs; 31:16 contexts
   * - 144h
     - FEAT_NQ
     - 15:0 I/O SQs allocated, 31:16 I/O CQs allocated, both 0's based
   * - 148h
     - FEAT_AEC
     - asynchronous event configuration as the host set it, 31:0
   * - 150h
     - ERRLOG_STATUS
     - 4:0 entries waiting, 31 overflow (write 1 to clear)
   * - 154h
     - ERRLOG_POP
     - write 1: latch the next entry into the ERRLOG registers
   * - 158h
     - ERRLOG_ID
     - 15:0 CID, 23:16 SQ ID, 31 valid
   * - 15Ch
     - ERRLOG_STATUS_LOC
     - 14:0 status field, 31:16 parameter error location
   * - 160h, 164h
     - ERRLOG_LBA_LO, ERRLOG_LBA_HI
     - the entry's LBA (see Error log)
   * - 168h
     - ERRLOG_NSID
     - the command's NSID
   * - 16Ch
     - ERRLOG_TOTAL
     - errors recorded since ``rst_n``, counting overflowed ones
   * - 170h
     - AEN_PENDING
     - write 1 to clear: 0 invalid doorbell register, 1 invalid doorbell write value, 2
       persistent internal error
   * - 174h
     - AEN_DW0
     - read-only, the completion DW0 of the lowest pending event (2:0 type 0, 15:8
       information 00h, 01h or 03h, 23:16 log page 01h), zero when none is pending
   * - 180h to 18Ch
     - LBAF
     - read-only LBA format table, formats 0 to 3: 15:0 metadata size, 23:16 LBA data size
       (log2), 25:24 relative performance 0
   * - 400h to 5FCh
     - NS_TABLE
     - 16 bytes for namespace n at 400h + 16 (n - 1): size in blocks low, high, format (0
       active, 1 4 KiB blocks, 2 8 bytes of metadata, 3 extended LBA, 5:4 PI type), and
       the read-only LBAF index that format bits 1 and 2 select (1:0)
   * - 1000h to 1FFCh
     - WINDOW
     - the firmware chunk, 4 KiB

Events
^^^^^^

``EVT_DB_SQ_TAIL`` 1, ``EVT_DB_CQ_HEAD`` 2, ``EVT_DB_NO_QUEUE`` 3, ``EVT_FETCH_ERR`` 4,
``EVT_HWRITE_ERR`` 5, ``EVT_STALE`` 6, ``EVT_CC_ENABLE`` 7, ``EVT_CC_DISABLE`` 8,
``EVT_SHUTDOWN`` 9, ``EVT_NSSR`` 10, ``EVT_FLR`` 11. Kind 12 is reserved for PRP list read errors,
which are reported in the command's status (0/04h) and raise no event.

``EVT_CC_ENABLE`` is raised when the controller starts running (CSTS.RDY rises),
``EVT_CC_DISABLE`` when a running controller starts any reset's drain, so an FLR or NSSR of a
running controller raises it before ``EVT_FLR`` or ``EVT_NSSR``, and ``EVT_SHUTDOWN`` when
CC.SHN takes effect. An enable refused for bad CC or AQA values raises neither
``EVT_CC_ENABLE`` nor, at the CC.EN 0 that follows, ``EVT_CC_DISABLE``.

A function-level reset raises ``EVT_FLR`` and an NSSR raises ``EVT_NSSR`` when its clear
begins, also when it restarts a clear in progress. A clear that both asked for raises
``EVT_NSSR``. CSTS.NSSRO left set by an earlier NSSR does not change the kind, and ``rst_n``
raises no event.

The event FIFO holds 16 events. When it is full, a new event is dropped, EVT_STATUS bit 31
is set and bits 30:16 count the dropped events, holding at 7FFFh. Firmware writes 1 to bit 31
to clear the bit and the count. The write that clears bit 31 also clears drops counted since
the read. A source is never held back by a full FIFO. Host write
errors are also counted in ERR_COUNT whether or not their event was kept.

Features
^^^^^^^^

The hardware keeps the features it acts on, and firmware answers Set Features and Get
Features from these registers.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - feature (FID)
     - register
     - used by the hardware for
   * - Arbitration (01h)
     - FEAT_ARB
     - arbitration burst and the three weights
   * - Number of Queues (07h)
     - FEAT_NQ
     - QCFG_CMD creates of an SQ above FEAT_NQ bits 15:0 plus one, or of a CQ above bits 31:16
       plus one, end with QCFG_STATUS error
   * - Interrupt Coalescing (08h)
     - FEAT_COAL
     - aggregation threshold and time
   * - Interrupt Vector Configuration (09h)
     - FEAT_CD
     - coalescing disable of each vector
   * - Asynchronous Event Configuration (0Bh)
     - FEAT_AEC
     - nothing; the hardware events below are of the error type, which the host cannot mask

LBA formats
^^^^^^^^^^^

The hardware supports four LBA formats, which LBAF lists for Identify Namespace: format 0
is 512 B blocks with no metadata (00090000h), 1 is 512 B with 8 bytes (00090008h), 2 is
4 KiB with none (000C0000h) and 3 is 4 KiB with 8 bytes (000C0008h). Each of the 32
namespaces selects one through NS_TABLE format bits 1 and 2, and the namespace's fourth
dword reads back its index. Extended LBA, the PI type and the size are set for each namespace on their own.

Error log
^^^^^^^^^

Every CQE with a non-zero status that the hardware completes itself is recorded in a
16-entry error log, in the order the completions are released. An entry made before a reset
stays, even when the reset drops the command's CQE. Completions posted by
firmware are not recorded. An entry holds the SQ ID, CID, status field, parameter error
location, the NSID of the command and an LBA (both zero for an Abort). The LBA is that of the
block whose failure set the status for a PI check error (2/82h, 2/83h, 2/84h) and the first
block of the wrong packet for a read packet of the wrong length (0/06h, see Read packet
length). For every other status it is the command's SLBA. Firmware pops
entries through ERRLOG_POP, with the same latch timing as MBOX_POP, and builds the Error
Information log page from them. When the log is full a new error is dropped, sets the
overflow bit and is still counted in ERRLOG_TOTAL.

.. list-table:: Parameter error location
   :header-rows: 1
   :widths: 60 20 20

   * - status and cause
     - location
     - field
   * - 0/0Bh, NSID not active
     - 0004h
     - NSID
   * - 0/02h, PSDT
     - 0601h
     - CDW0 bit 14
   * - 0/02h, PRINFO
     - 0233h
     - CDW12 bit 26
   * - 0/02h, transfer above MDTS
     - 0030h
     - NLB
   * - 0/02h, fused halves that differ, 0/0Ah
     - 0001h
     - FUSE
   * - 0/80h
     - 0028h
     - SLBA
   * - every other status
     - FFFFh
     - none

Asynchronous events
^^^^^^^^^^^^^^^^^^^

Firmware holds the host's Asynchronous Event Requests and completes them. The hardware
sets an AEN_PENDING bit for each event source, and AEN_DW0 gives the completion DW0 of the
lowest pending bit. A bit stays set until firmware writes 1 to it, so an event repeats
only after firmware has cleared it.

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - bit
     - source
     - information (log page 01h)
   * - 0
     - ``EVT_DB_NO_QUEUE``
     - 00h, write to an invalid doorbell register
   * - 1
     - ``EVT_DB_SQ_TAIL``, ``EVT_DB_CQ_HEAD``
     - 01h, invalid doorbell write value
   * - 2
     - CSTS.CFS rising, for any reason
     - 03h, persistent internal error

Protection information errors are reported in the command's status and the error log, and
raise no asynchronous event.

Reset values
^^^^^^^^^^^^

Every firmware register resets to zero except VERSION, BUILD, LBAF, BUF_QUOTA, which gives
the write direction half of the chunks other than the firmware chunk (rounded down) and the
read direction the rest, and FEAT_NQ, which resets to NUM_IOQ - 1 in both halves. A
function-level reset or NSSR returns FEAT_ARB, FEAT_MDTS, FEAT_COAL, FEAT_CD, FEAT_NQ,
FEAT_AEC and BUF_QUOTA to these values. The namespace table, IRQ_ENABLE, the error log,
ERRLOG_TOTAL and AEN_PENDING see only ``rst_n``, and the event FIFO is kept across every
other reset, so firmware learns of it.

Firmware commands
^^^^^^^^^^^^^^^^^

After a write to MBOX_POP, MBOX_HANDLE bit 31 reads 0 until the entry has been latched, a
few cycles later, and stays 0 when the mailbox was empty. Firmware pops a command from the mailbox, executes it and posts its completion with the
handle it read. When the command moves data, firmware fills or reads the firmware chunk
through the window and requests a transfer of up to 4 KiB at a 4 KiB aligned offset of the
command's data, one transfer at a time. The completion is released to the CQ only after
every transfer of that command has finished. XFER_TOTAL must hold the byte count of the
command's whole data before XFER_CTRL is written, and every transfer must lie within it.
Transfers may come in any order of offsets. A transfer past XFER_TOTAL under a PRP list
stays busy until a reset. A handle whose generation is not the current
one is rejected, counted and raised as ``EVT_STALE``.

A firmware transfer walks the command's data pointer as the hardware would for its own
commands, with the command's data offset from XFER_OFFSET:

- Admin commands always use PRP, whatever their PSDT.
- I/O commands with PSDT 00b use PRP, with XFER_TOTAL deciding whether PRP2 is a data
  pointer or a list.
- I/O commands with PSDT 01b or 10b, where ``SGL_EN`` is set, use the data SGL that starts at
  DPTR. The rules and errors of "Scatter gather lists" apply, with the stream being the
  command's data bytes alone. A firmware transfer moves no metadata, so MPTR is never read
  and PSDT 10b is walked exactly as 01b.
- I/O commands with PSDT 11b, or with PSDT 01b or 10b where ``SGL_EN`` is clear, are walked
  as PRP. Firmware must complete them with Invalid Field in Command (0/02h) and make no
  transfer.

An SGL error or a read error reached by the transfer ends it with that status in
XFER_STATUS bits 30:16. On a transfer to the host, bytes of the transfer that come before
the failing descriptor may already have been written, and no later byte is written.

Fused commands and abort
------------------------

Fused Compare and Write
^^^^^^^^^^^^^^^^^^^^^^^

A fused pair is a Compare with FUSE 01b followed by a Write with FUSE 10b, the next SQE of
the same I/O SQ. SQEs of other SQs may be delivered between the two halves. The pair runs
in hardware with the usual checks on each half, and each half gets its own CQE.

We hold the pair's LBA range in a lock table of 4 entries from before the Compare is
issued to the FTL until the Write's completion is released. The pair runs as follows:

- The first half waits in one of 4 pairing entries until the next SQE of its SQ arrives.
- Both halves pass the decode checks and reach the FTL issue stage back to back, the Write
  right behind its Compare.
- The Compare takes a free entry once no held entry and no older parked command of the same
  namespace overlaps its range.
- It then waits until every Write and Write Zeroes that was issued to the FTL before it and
  shares a lock bucket with it has been completed by the FTL, and is issued.
- The Write waits for the Compare's completion. When the Compare completes with success,
  the Write is issued to the FTL. Its own entry never holds it back.
- The entry is released when the Write's completion is released to the CQ.

While an entry is held, a Write or Write Zeroes of the same namespace whose range overlaps
it waits until the entry is released. Reads, Flushes and Compares that are not fused never
wait for an entry.

Wait list
^^^^^^^^^

A command that must wait does so in a wait list of 8 entries beside the issue stage, so the
commands behind it go on to the FTL. Only a parked command and the later writes to its
range wait. A command reaching the head of the issue stage parks as follows:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - command
     - parks when
   * - Write or Write Zeroes
     - its range overlaps a held lock entry or a parked command of the same namespace
   * - Compare of a pair
     - a held lock entry or a parked command of the same namespace overlaps its range, no
       lock entry is free, or it must wait for earlier writes in its buckets
   * - Write of a pair
     - always, until its Compare's completion is released
   * - any other command
     - never

A parked Compare takes its lock entry from the list once nothing older overlaps it and an
entry is free, and then waits there for the earlier writes. A pair therefore counts as a
writer of its range: a Write or pair that reaches the issue stage after it waits behind it
in the list, and one that reached it before goes first.

A pair takes its lock entry only when both of its halves have reached the issue stage, and
a Compare leaves the head of the issue stage only when 2 list entries are free, one for
itself and one kept for its Write. Any other command parks when 1 entry is free. A full list
therefore never holds back the Write of a pair that holds a lock entry. The head of the
issue stage waits only for conditions that clear by themselves: a free list entry, the FTL
command port, the write unit queue, and for a Compare its Write, which follows it through
decode. A parked command is issued as soon as its condition
clears, ahead of the command at the head of the issue stage. Overlapping writes reach the
FTL in the order they reached the issue stage.

Lock buckets
^^^^^^^^^^^^

A pair waits for earlier writes by lock bucket. The blocks of a namespace are grouped in
regions of 32 blocks (LBA / 32), and region r belongs to bucket r mod 16. A range belongs
to the bucket of every region it touches, and a range over 16 regions or more belongs to
all 16. Ranges that overlap always share a bucket, so a pair never passes an overlapping
write issued before it. The buckets ignore the namespace and the block size, and a pair
therefore also waits for some writes that do not overlap it:

- writes in the same 32-block regions
- writes in regions a multiple of 16 regions (512 blocks) away
- writes of another namespace in those regions
- every write over 16 regions or more (a large Write Zeroes, for example), and every
  earlier write when the pair's own range covers 16 regions or more

Only the pair waits for these writes, and they never wait for the pair. Writes in other
buckets never hold a Compare back. Up to 4 pairs can hold entries at once, each between
its Compare's issue and its Write's completion. A fifth pair parks until a Write's
completion is released and its entry is freed, and the commands behind it go on. A wait
lasts at most as long as the FTL takes to complete the writes in the pair's buckets issued
before it, or to complete the Write of a pair whose entry it needs, plus its own Compare and
Write.

.. list-table:: Fused outcomes
   :header-rows: 1
   :widths: 50 25 25

   * - case
     - first half
     - second half
   * - both halves pass, Compare matches
     - success
     - the Write's own result
   * - Compare fails (2/85h from the FTL, or any error of its own)
     - its own status
     - 0/09h, not issued
   * - either half fails a decode check
     - its own status, or 0/09h when only the Write failed
     - its own status, or 0/09h when only the Compare failed
   * - halves with different NSID, SLBA or NLB, or opcodes other than Compare then Write
     - 0/02h
     - 0/02h
   * - the next SQE of the SQ is not FUSE 10b
     - 0/0Ah
     - that SQE runs on its own
   * - FUSE 10b without a waiting first half
     - (none)
     - 0/0Ah
   * - FUSE 01b when all 4 pairing entries are busy
     - 0/0Ah
     - 0/0Ah, as a second half without a first
   * - FUSE 11b
     - 0/02h
     -
   * - the SQ is deleted while the first half waits for its second half
     - 0/08h
     -
   * - CC.SHN is set while the first half waits, and no SQE fetched before the shutdown is
       left to deliver
     - 0/0Ah
     -
   * - CC.SHN is set while the first half waits, after an SQE read error
     - 0/0Ah
     - 0/0Ah, as a second half without a first, if it is delivered later

A pair, or a parked command, that is waiting when a reset starts is cleared with every other
command and gets no CQE, and the lock table, the wait list and the pairing entries are empty
after the reset.

When CC.SHN is set, a first half that waits for its second half still pairs with the next
SQE of its SQ if that SQE was fetched before the shutdown, and the pair then completes with
the outcomes above (both halves run when both pass). A first half is completed alone with
0/0Ah only when no SQE fetched before the shutdown is left to deliver, and not before the
64th cycle after the BAR0 data beat that sets CC.SHN. After an SQE read error the fetched
SQEs are not waited for, because those of the failed read never arrive. The first half is
then completed alone with 0/0Ah from that 64th cycle on, even when its second half is still
being read from another burst.

Abort
^^^^^

The admin Abort command (08h) runs in hardware. CDW10 bits 15:0 give the SQ ID and bits
31:16 the CID of the command to abort. Abort is best effort. A command is aborted only
while it has not been issued to the FTL, and the aborted command completes with Command
Abort Requested (0/07h). The Abort completes with success, and its DW0 bit 0 is 0 when a
command was aborted and 1 when none was. The other DW0 bits are zero.

The Abort takes one of 4 abort slots. Arming a slot records the tail of the named SQ at
that moment. Only commands before that tail can match. A command of that SQ with that CID
is matched when it is delivered from the SQ, when it reaches the head of the FTL issue
stage, and while it is parked in the wait list, including every command already parked when
the slot arms. A parked command that matches leaves the list with 0/07h and is never
issued. A slot stays armed until one of these happens:

- a command matches, which is aborted, and the Abort reports 0;
- every command before the recorded tail has been delivered and has then been issued to the
  FTL, handed to firmware or completed, and the Abort reports 1;
- the SQ is deleted, and the Abort reports 1;
- 65,536 cycles have passed since the Abort was taken from the intake while some command
  before the recorded tail has not been delivered (the host left it unfetched, behind a
  full CQ for example), and the Abort reports 1.

A match wins over the time-out in the same cycle. A slot that times out is freed, its
Abort's CQE follows, and a command that it named runs normally when it is delivered later.
A command that reuses the CID after the recorded tail is never matched.

.. list-table:: Abort outcomes
   :header-rows: 1
   :widths: 60 40

   * - case
     - Abort CQE
   * - command still in the SQ and delivered within the time-out, or delivered and waiting
       for FTL issue, parked or not
     - success, DW0 0; the command gets 0/07h
   * - command already issued to the FTL, handed to firmware, or completed
     - success, DW0 1 once the slot disarms
   * - commands before the recorded tail still unfetched after 65,536 cycles
     - success, DW0 1 at the time-out
   * - SQ ID 0, or an SQ that is not created
     - success, DW0 1 at once
   * - all 4 slots busy
     - Abort Command Limit Exceeded (1/03h) at once

The Write of a fused pair is matched only when it is delivered. A Compare aborted before
FTL issue (at the head of the issue stage or parked, with or without its lock entry) makes
its Write complete with 0/09h, and its lock entry is released with that completion.
Firmware reports an Abort Command Limit of 3 (0's based) in Identify Controller. A reset
empties the slots, and the Aborts in them are cleared with every other command and get no
CQE.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - requests
     - outcome
   * - SQ tail doorbell and a fetch of that SQ in one cycle
     - The order is free. The doorbell writes only the tail and the grant only the fetch
       head, so every published SQE is fetched exactly once and no slot beyond a written
       tail is ever read.
   * - two doorbells in one 64-bit write
     - applied lower address first
   * - CQ head doorbell and a CQE to that CQ
     - The order is free. The slot stage reads the head when a completion enters it, so a
       doorbell in the same cycle is seen by the next completion. A CQE never lands on a slot
       the host has not released. The doorbell is checked against the tail including every
       slot already taken.
   * - doorbell to a queue being deleted
     - After the delete command is accepted, doorbells of that queue raise
       ``EVT_DB_NO_QUEUE``.
   * - MSI-X table write and an interrupt on that vector
     - A table write lands at least three cycles after BAR0 accepts it. An interrupt event
       taken before the write lands uses the old entry (address, data and mask), and later
       ones use the new entry.
   * - firmware completion and a reset
     - A completion posted before the drain finishes is dropped with its context. One
       posted after it carries an old generation and is rejected.
   * - two fused pairs with overlapping ranges, on any SQs
     - The pair that reaches the FTL issue stage first runs. The other's Compare is issued
       only after the first pair's Write completion has been released, so it compares
       against the data the first Write left, and no two pairs compare against the same
       data.
   * - fused pair and an overlapping Write
     - A Write that reaches the issue stage before the pair's Compare is issued first, and
       the Compare waits for its FTL completion. One that reaches it after the Compare,
       whether the Compare is parked or holds its entry, waits until the pair's Write
       completion is released.
   * - two overlapping Writes, the first parked
     - The second parks behind the first and is issued after it.
   * - Abort arming and a parked command it names
     - The command leaves the list with 0/07h and the Abort reports 0, even when the
       slot's time-out falls in the same cycle.
   * - a parked command's condition clears and the head of the issue stage can issue
     - The parked command goes to the FTL first.
   * - Abort arming and FTL issue of the named command in one cycle
     - The order is free. Either the command gets 0/07h and the Abort reports 0, or the
       command runs and the Abort reports 1.
   * - a command's segment walk waiting on a list or segment read, and data requests of other
       commands
     - The waiting command's later segment requests wait inside the translation unit, one of
       them in a parking place and the rest in a store with room for one request per buffer
       chunk. The segment request port keeps taking requests of other commands in both
       directions while a parking place is free for their direction, and they never wait for
       the held read. Requests of one command keep their order.
   * - CQE and its data
     - The CQE address is issued after the last data address of the command.
   * - interrupt and its CQE
     - The interrupt address is issued after the CQE's address, and its data beat after the
       CQE's data beat, on the one write ID. The MSI-X (or MSI) write address may leave before
       the CQE's last data beat has been accepted when WREADY is low, since AXI keeps the
       writes of one ID in address order. No interrupt address leaves before its CQE's
       address.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - target
     - bound
   * - doorbell write to SQE read request, idle
     - 20 cycles
   * - FTL completion to CQE write address, idle, 4 KiB read and 4 KiB write
     - 12 cycles
   * - CQE last beat to MSI-X write, idle, coalescing off
     - 4 cycles
   * - urgent doorbell's fetch, all 128 I/O queues 64 deep
     - one arbitration burst per other non-empty urgent SQ, in cycles as given under
       Urgent bound
   * - 128 KiB sequential reads and writes mixed evenly, 512 B payloads, 1 us host latency,
       protection on
     - 13.5 GB/s each way
