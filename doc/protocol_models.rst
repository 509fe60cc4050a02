Queue protocol models
=====================

Three Murphi models check the NVMe queue protocol of the controller.
The message model covers what the host and the controller exchange.
The pipeline model covers the queue-context pipeline of ``unv_doorbell``, ``unv_fetch`` and ``unv_cpl`` cycle by cycle.
The doorbell model covers the CQ head doorbell path of ``unv_doorbell`` and its forward of a head still in its write stage.
All three sit in ``dv/model`` and run with ``make model``, which calls ``dv/model/run.sh``.
The script generates each verifier with rumur, compiles it with ``-O2 -mcx16`` and runs it.
It then runs every negative variant and expects each one to fail with its own message.
It exits non-zero if a model finds an error, a deadlock, a failed liveness property or an unhit cover, or if a variant is not caught.
The models are not part of CI.

Message model
-------------

``unv_queue_msgs.m`` has two SQs that share one CQ, a host, a controller and three links:

- the host writes an SQE into host memory and rings the SQ tail doorbell,
- the controller fetches (fetch head), the read returns, and SQEs are delivered in SQ order (delivered head),
- the controller writes the data, then the CQE (SQ head, SQ ID, CID, phase), then the MSI-X write, all on one ordered write channel,
- the host consumes CQEs by phase and writes the CQ head doorbell,
- doorbells travel on a second ordered channel, so a doorbell and a CQE can cross.

SQE reads are served out of order, and the read samples host memory when it returns.
A message that the receiver does not expect in its state fails an assertion.
This covers doorbells that pass the SQ head or free unwritten CQEs, data or a CQE for a command that is not outstanding, and a CQE that the host did not expect.
The checks are listed below.

- Ownership: the controller reads only published SQEs, the host never rewrites an SQE that is unread or being read, an SQ head in a CQE never passes an unread SQE, and no CQE lands on a slot that the host has not released.
- Data: a CQE is never visible before its data.
- Order: an MSI-X write never arrives before its CQE, and the phase flips on every CQE written to a slot.
- Deadlock: no state is stuck, and from every state all commands can complete (a liveness property).
- The fetch head never passes the SQ tail.

Pipeline model
--------------

``unv_queue_pipe.m`` fires one rule per clock cycle.
The rule takes the inputs of that cycle (a host doorbell, one environment event and the arbiter's choice among eligible SQs) and updates every register at once.
It contains the tables and only the stalls and bypasses of the design:

- doorbell capture into flop arrays with one writer each (DR-3), the SQ tail and CQ head written one cycle after capture (the doorbell model has the four-cycle path),
- a registered non-empty bit per SQ, computed from the SQ tail and the fetch head,
- the arbiter, which advances the fetch head at grant and masks the SQ until the non-empty bit is computed from the new head (DR-2),
- a per-CQ count of fetched commands without a CQ slot, and a grant only while the CQ has more free slots than that count,
- in-order delivery per SQ with the delivered head,
- the CQ slot read-modify-write in two cycles, with forwarding of the previous cycle's tail and phase to a completion for the same CQ (DR-1),
- a full check against the CQ tail, which advances when the slot is taken, so it counts slots taken but not yet written,
- per-CQ wait lists, resumed when the CQ has waiters and a free slot,
- an ordered CQE write queue.

The host side tracks SQ slot ownership and the host memory of the CQs.
The checks are those of the message model for slot ownership and phase, and these:

- the fetch head never passes the SQ tail, and no slot is fetched twice,
- no completion ever waits for a CQ slot, so a full CQ never holds a context (an invariant),
- from every state, every published command can complete (a liveness property).

The stage counts of the design were cut to the fewest that still show each hazard:

.. list-table::
   :header-rows: 1

   * - path
     - design (cycles)
     - model (cycles)
   * - doorbell capture
     - 4
     - 1
   * - non-empty
     - 2
     - 1
   * - arbiter
     - 3
     - 1
   * - fetch address and AR
     - 5
     - 0 (read issued at grant)
   * - completion accept and context
     - 3
     - 0 (merged into the slot stage)
   * - CQ slot
     - 2
     - 2

Doorbell model
--------------

``unv_queue_db.m`` has the doorbell path as the RTL builds it, one rule per clock cycle: capture, lookup, check and write.
A CQ head doorbell reads the CQ head and tail in the lookup cycle, is checked against them in the next, and writes the head in the cycle after that.
Two forwards give a doorbell that follows another one to the same CQ the head of the earlier one while that head is in its write stage:

- into the lookup, when the later doorbell is captured two cycles after the earlier one,
- into the check, when it is captured one cycle after it.

A forward is taken only from a doorbell that passed its check.
The model has two CQs of three entries.
The host rings any head value, valid or not, in any cycle, and the controller takes the next slot of a CQ whenever the written head leaves one free.
The checks:

- every CQ head doorbell is checked against the head of the newest doorbell of its CQ that passed its check,
- the newest accepted head lies between the written head and the tail, so no accepted doorbell releases a slot that has not been taken (an invariant).

The path is checked in a model of its own because the pipeline model does not finish with it.
With every doorbell on the four stages the pipeline model passed 4.1 million states in 740 s, against 0.97 million for the whole model with one-cycle capture, so the pipeline model keeps the one-cycle capture.

Sizes and results
-----------------

Each model runs at the smallest size at which requests collide.

.. list-table::
   :header-rows: 1

   * - model
     - size
     - states
     - rules fired
     - time, earlier run
     - time, latest run
   * - ``unv_queue_msgs.m``
     - 2 SQs of 3 entries, 1 CQ of 2 entries, 2 CIDs per SQ, 2 contexts, write channel 2 deep, doorbell channel 2 deep
     - 5,130,648
     - 18,856,836
     - 138 s
     - 457 s
   * - ``unv_queue_pipe.m``
     - 2 SQs of 3 entries, CQ 0 of 2 entries for SQ 0, CQ 1 of 3 entries for SQ 1, 2 contexts
     - 966,240
     - 4,742,280
     - 138 s
     - 307 s
   * - ``unv_queue_db.m``
     - 2 CQs of 3 entries
     - 30,051
     - 451,143
     -
     - 3 s

The figures come from ``dv/model/run.sh``, which ``make model`` calls, with two verifier threads on a machine shared with other jobs.
Each time includes the liveness proof.
The whole script, variants included, took about six minutes in the earlier run and 992 s in the latest, at a load average near 70 on the 8-core machine.
Under such a load the message model's liveness proof needs more than the script's default limit of 600 s, so the latest run set ``MODEL_TIME_LIMIT=2400``.
No model found an error in the design, and every variant was caught.
Every cover point was hit: both SQs waiting on the full CQ, one SQ with a command running while the next is read, back-to-back completions to one CQ, a tail doorbell captured in the cycle of a grant to that SQ, a CQ head forwarded into the lookup and into the check, and a doorbell rejected right behind an accepted one.

What the models leave out
-------------------------

- Arbitration classes, weights and bursts (every grant is one SQE).
- PRP and SGL, data splitting (one data write per command), protection information and errors.
- Resets, queue create and delete, the admin queue and firmware-posted completions.
- Interrupt coalescing and masking, and the MSI-X table.
- Doorbell value checks beyond those that the host never violates, in the message and pipeline models. The doorbell model lets the host ring invalid CQ heads.
- In the message model, the host rings the SQ tail after every SQE and the CQ head after every CQE, to keep the state space small, and the message model has no fetch credit.
- In the pipeline model, at most one of an SQE read return, an FTL completion and a CQE write happens per cycle.
- The pipeline model writes the SQ tail and CQ head one cycle after capture, where the design takes four cycles, so a head reaches the slot stage three cycles earlier than in the design. A later head only frees slots later, so the model's full check is the less strict one.
- The doorbell model has no SQ tail doorbells (checked against the queue size only, with no forward), no fetch or completion pipeline (a slot is taken as a free event), no queue create or delete, and no doorbell event to firmware. It does not model two doorbells in one 64-bit write.
- The message model has 2 contexts and a 2-deep write channel. With 3 contexts, a 3-deep write channel and separate steps for the host's doorbells it passed 40 million states in ten minutes without finishing.
- In the pipeline model the host never stops draining a CQ for good. The invariant that no completion waits for a CQ slot covers that case, because only a waiting completion holds a context on a full CQ.

Negative variants
-----------------

Each model has a constant ``VARIANT`` at its top, set to 0 in the committed model.
``run.sh`` writes a copy of the model with another value into the build folder and checks that the copy fails with the expected message.
These are deliberate test bugs, applied to copies only.

.. list-table::
   :header-rows: 1

   * - model
     - variant
     - fix removed
     - message
   * - message
     - 1
     - the MSI-X write leaves on its own path instead of the ordered channel
     - interrupt passed its CQE
   * - message
     - 2
     - the CQE reports the fetch head as SQ head instead of the delivered head
     - SQ head reported past an SQE the controller has not read
   * - message
     - 3
     - data writes leave on their own path
     - CQE visible before its data
   * - pipeline
     - 1
     - no same-CQ forwarding in the CQ slot stage (DR-1)
     - CQE lands on a slot the host owns
   * - pipeline
     - 2
     - no arbiter mask after a grant (DR-2)
     - SQ slot fetched past the written tail
   * - pipeline
     - 3
     - the doorbell writes back the whole context row (DR-3)
     - invariant "fetch head within the written tail"
   * - pipeline
     - 4
     - no per-CQ count of fetched commands in the grant
     - invariant "no completion waits for a CQ slot"
   * - doorbell
     - 1
     - no CQ head forward from the write stage
     - CQ head doorbell checked against an old head
   * - doorbell
     - 2
     - the forward into the check only
     - CQ head doorbell checked against an old head
   * - doorbell
     - 3
     - the forward into the lookup only
     - CQ head doorbell checked against an old head

The counterexamples, in words:

- Message 1. The host submits one command. The controller fetches it, writes the data and the CQE into the channel, and sends the MSI-X write on the other path. The host receives the interrupt while the CQE is still in the channel.
- Message 2. The host submits A and B to a 3-entry SQ. The controller issues both reads, A returns and runs, and B's read is still out. A's CQE reports SQ head 2, which hands slot 1 back to the host while B is being read from it.
- Message 3. One command. Its data goes out on the other path and its CQE on the channel, and the CQE lands first.
- Pipeline 1. Two SQEs on SQ 1. Both are granted, delivered and completed by the FTL on consecutive cycles. The second completion reads the CQ tail in the cycle that the first one writes it, so without forwarding both take slot 0. The first CQE lands at slot 0, and the second lands on the same slot while the host still owns it.
- Pipeline 2. One SQE on an idle SQ. It is granted, and in the next cycle the non-empty bit still comes from the old fetch head, so the SQ is granted again and slot 1, which the host never published, is fetched.
- Pipeline 3. The host rings SQ 0 with tail 1, and rings again with tail 2 in the cycle that SQ 0 is granted. The second doorbell read the row with fetch head 0 and writes it back a cycle later. Once slot 0 is delivered, the fetch head is behind the delivered head, so slot 0 would be fetched a second time.
- Pipeline 4. SQ 0 is bound to a 2-entry CQ with one free slot. Two SQEs are granted back to back, the first completion takes the slot and the second waits on the CQ 0 list. We did not run the consequence, which follows by reasoning: if the host then stops reading CQ 0, the waiting commands hold their contexts, and once they hold every context no other SQ is granted.
- Doorbell 1 and 3. The controller takes slot 0 of CQ 0 while the host rings head 1, and the host rings head 0 in the next cycle. The second doorbell looked up head 0 while the first was in its check, and without the forward into the check it is checked against head 0, so a doorbell that moves the head back passes.
- Doorbell 2. As doorbell 1, with one idle cycle between the two doorbells. The second looks up the CQ head while the first is in its write stage, so without the forward into the lookup it reads head 0.

Rules for the interface specification
-------------------------------------

Writing the models forced these decisions, which the interface specification must state:

- The SQ head in a CQE is the delivered head when the CQ slot is taken. It never passes an SQE whose read has not returned.
- A tail doorbell and a fetch of that SQ may meet in any order. The doorbell writes only the SQ tail and the grant writes only the fetch head, so every published SQE is fetched exactly once.
- An SQ is masked from the grant until the non-empty bit computed from its new fetch head reaches the arbiter. In the RTL, with two non-empty stages and a three-stage arbiter, that mask must cover every stage between the fetch head register and the grant.
- The arbiter grants an SQ only while the fetched-command count of its CQ is below the free slots of that CQ. The check and the count update must see each other's grants, so a multi-stage arbiter must count grants still in its pipeline. The model has a one-stage arbiter and does not check this.
- With that grant rule, a fetched command never waits for a CQ slot (the pipeline model proves it at its size), so a full CQ holds only its own completions. The wait lists are then reached only by completions posted without a fetch credit, which the model does not contain.
- A CQ head doorbell and a CQE to that CQ may meet in any order. The CQ slot stage reads the CQ head when the completion enters it, so a doorbell written in the same cycle is seen by the next completion only. The CQE never lands on a slot the doorbell has not released.
- A CQ resumes its first waiter whenever it has waiters and a free slot, not only on the cycle of a CQ head doorbell. Otherwise a completion that joins the list in the cycle of the doorbell waits for a doorbell that has already come. This follows by reasoning, and no variant checks it.
- The MSI-X write follows its CQE, and the CQE follows the command's data, on one AXI write ID.

Directed tests
--------------

Each counterexample becomes a test for the top-level testbench:

.. list-table::
   :header-rows: 1

   * - from
     - stimulus
     - expected
   * - message 1
     - one read on an idle I/O queue with coalescing off, the host memory model stalling AW for 50 cycles after the CQE address
     - the MSI-X write follows the CQE's last beat on the same AWID, and no interrupt is seen before the CQE is in host memory
   * - message 2
     - two SQEs in a 3-entry SQ with arbitration burst 1, the host memory model returning the second SQE read 2 µs late, the FTL completing the first command at once
     - the first CQE reports SQ head 1, and the second SQE is executed with its original contents
   * - message 3
     - a 4 KiB read with the write channel backpressured on every other beat
     - every data write of the command precedes its CQE in the host write order
   * - pipeline 1
     - two reads on one 3-entry CQ completed by the FTL on consecutive cycles while the write channel is backpressured, and the same on a 16-entry CQ
     - two CQEs in consecutive slots with the current phase, each with its own CID
   * - pipeline 2
     - one SQE and its tail doorbell on an idle SQ, repeated back to back, alone and with an urgent queue active
     - exactly one SQE read per doorbell, and no read of a slot beyond the tail
   * - pipeline 3
     - two tail doorbells to one SQ, the second swept from 0 to 8 cycles after the first grant
     - every SQE is read once and completes once, and the CQE count equals the SQE count
   * - pipeline 4
     - SQ 1 on a 2-entry CQ with the host not reading that CQ, eight SQEs on SQ 1, then traffic on SQ 2 bound to another CQ
     - at most one command of SQ 1 is fetched, and every command of SQ 2 completes
   * - doorbell 1 to 3
     - eight completed reads held in CQ 1, then four FIXED BAR0 bursts to the CQ 1 head doorbell, each a head that releases one CQE, 0 to 3 beats without strobes, and the old head (``tests/formal_cq_head_forward``)
     - every second doorbell is rejected with a CQ head event, and later traffic completes. BAR0 takes a beat only once the previous doorbell has left, so the two doorbells reach the doorbell unit at least three cycles apart and the forwards themselves are not reached
