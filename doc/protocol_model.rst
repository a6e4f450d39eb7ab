Protocol model
==============

The host to rank protocol (credits, rank slot reuse, generations, abort and its fence, teardown, link start and deterministic term order) is checked in Murphi with Rumur before its RTL is written. There are two models. The message model covers the host, the channel and one rank as state machines that exchange packets. The merge pipeline model covers the merge slot read-modify-write cycle by cycle. A message that a state does not expect is an assertion failure in both models. Both are run by ``make model``, which calls ``dv/protocol/Makefile``.

Message model
-------------

``dv/protocol/cnmp_link.m`` abstracts the splitter, channel port and merge into one host. A bag start takes a free merge slot within the tenant's merge quota. The first index for a rank takes a rank slot within the per-rank quota and opens a packet under a credit, keeping one credit back. A close sends the open packet short. Bag end closes the open packet with the last flag or sends an end-only packet on the held-back credit. A failing bag (the splitter abort) is ended the same way with abort-marked packets. The merge grants a completed source after a status shows it complete. A timeout can fire at any time after the bag-end marker. On abort, every port with an unread source sends abort slot, fences the rank slot and acknowledges, and the merge frees the slot and moves its generation on after the last acknowledgment.

The rank has a per-tenant mailbox FIFO at the reserved depth, a decoder that pops any non-empty FIFO in order, rows that are reduced in any order after decode, and cumulative per-tenant credit counters returned in status. A slot is complete once its last instruction has been decoded and all of its rows have been reduced. Reading its last chunk frees it. The request channel of each rank is one ordered stream of packets and read requests, and responses return in order after any delay.

The checker follows each bag with a ghost bit in every copy of its tag, cleared when the bag frees its merge slot. The model asserts the following:

- A merge slot accepts a chunk only while the bag that made the chunk still holds the slot. This check covers stale chunks and generation wrap.
- An accepted partial holds exactly the rows sent to that rank.
- A first instruction finds its rank slot free, and every other instruction finds it held by its own bag.
- No instruction reaches a full mailbox, and the host's view of outstanding credits never exceeds the depth.
- Deterministic terms reach the merge in index order.
- From every reachable state, a state with every merge slot free, every link up and every teardown finished can be reached (Rumur liveness).

.. list-table:: Message model sizes in the Makefile runs
   :header-rows: 1

   * - Item
     - Size
   * - Tenants, ranks
     - 1, 1
   * - Rank slots, merge slots
     - 1, 1
   * - Merge quota, rank slot quota per tenant
     - 1, 1
   * - Generation, reset epoch
     - 1 bit (2 values), 3 values in the reset run
   * - Mailbox depth (credits), credit counter modulus
     - 2, 3
   * - Indices per bag, chunks per partial
     - 1, 1
   * - Request channel, response channel
     - 2 entries, 1 entry

The file itself is set to two tenants and two merge slots, and the Makefile sets one of each with ``TENANTS`` and ``MERGE_SLOTS``. A mailbox depth of 2 is the smallest that works, because a packet is opened only while one credit can be held back for the bag end.

The model is run in two configurations, selected by constants at the top of the file. Configuration A (the default, run as ``cnmp_link_teardown``) has teardown and no resets. Configuration B (``cnmp_link_reset``), which the Makefile derives from the same file, has rank reset and host reset at any time, with link start, and no teardown.

The following are left out of the message model:

- A second rank, so deterministic bags over two ranks and the order trace across ranks are not covered. Term order at the merge is covered by the pipeline model.
- Bags of more than one index, and empty bags.
- Deterministic bags and poisoned rows in the runs below. Both are in the file behind constants, and the timeout path covers the abort that a flagged chunk would cause.
- Tables that are not valid at the rank. A chunk read of such a slot never frees it, so the port handles a flagged chunk like an abort of its own: it sends abort slot and fences the slot until a later status shows it free. That is the model's abort path with the port as the one that starts it, and no model run has been made with this case written in.
- Register read and write packets, quota refusal at the rank, window ownership and the scheduler.
- More than one outstanding read per rank, so status and chunk reads are never in flight together.
- Teardown and resets in the same run.
- A second tenant, so there is no mailbox of another tenant, no teardown of one tenant while the other runs, and no bag of another tenant waiting for a fenced slot. C3 is still reachable, because the same tenant's next bag takes the slot after the fence is released.
- A second rank slot and a second merge slot, so two bags are never live at the rank at once.
- Generation values 2 and 3. Wrap is still exercised, because a stale chunk after two frees carries the current generation again and is caught by the ghost bit.
- The ``credit counter out of range`` assertion can never fire with modulus 3 and depth 2, because every outstanding count it computes is at most 2. A credit returned twice shows up instead as a bag that cannot send, which the liveness check reports in the teardown run. In the reset run a host reset can always restart the link, so liveness there does not catch it.

Merge pipeline model
--------------------

``dv/protocol/cnmp_merge_pipe.m`` steps one lane of the merge one cycle at a time. Stage 1 reads the slot state (valid, aborting, tenant, generation, mode, expected source set, chunks received per source) and the data word of the chunk. Stage 2 checks the tag and adds. Stage 3 writes both back. The RAM returns the old value when it is read and written in the same cycle. We chose forwarding rather than a stall, so that the lane keeps one chunk per cycle. Stage 2 takes the slot state and the data word from stage 3 when stage 3 holds the same slot or the same slot and chunk. Stage 1 takes the value that stage 3 writes in the same cycle. No other bypass or stall is modelled.

Every cycle, one of the following enters stage 1: a chunk, an abort (tagged with tenant and generation, like a chunk), a free, an allocation or a bubble. Chunks of a source arrive in chunk order. Deterministic terms arrive in index order, but any other operation can fall between them. Completion is found at stage 2 when the last expected chunk is accepted, and the slot is freed at stage 3 with its generation moved on. A free is issued only after an abort has been accepted at stage 3. No chunk of the freed bag follows the free into the pipeline, because the ports fence before they acknowledge. An allocation can follow a free in the next cycle, and a completion once it has been written.

The model compares every chunk verdict at stage 2 with a sequential reference that applies each operation when it enters. It checks the slot state against the reference whenever the pipeline is empty. When a bag completes, it checks that every word holds each expected partial exactly once and, for a deterministic bag, that the terms were added in index order. A freed slot's words are set to a value that fails that check, so a missing write of a first partial cannot pass.

.. list-table:: Merge pipeline model sizes
   :header-rows: 1

   * - Item
     - Size
   * - Tenants, merge slots
     - 2, 1
   * - Sources (ranks or terms), chunks per partial
     - 2, 2
   * - Generation
     - 2 bits
   * - Lanes
     - 1

Left out of the pipeline model are a second slot (so a bypass that compares only the chunk index and not the slot is not caught), several lanes in one cycle, bank conflicts, the MEAN division, the write of the final vector, and FP32 values. A sum is represented by the count of each source's adds.

Results
-------

.. list-table:: Runs
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Result
   * - Merge pipeline, final
     - 6,222
     - 22,198
     - 0.34 s
     - pass
   * - Merge pipeline, no stage 3 to stage 1 bypass
     - 45
     - 44
     - 0.01 s
     - fail as expected (chunk verdict)
   * - Merge pipeline, no stage 3 to stage 2 bypass
     - 35
     - 34
     - 0.03 s
     - fail as expected (chunk verdict)
   * - Merge pipeline, two slots
     - over 8.1 million when stopped
     - 
     - 300 s
     - not finished, so cut to one slot
   * - Message model A (teardown, no resets), before discarded packets were counted as credits
     - over 8.1 million when stopped
     - 3.4 million
     - 300 s
     - not finished, no error in the explored states
   * - Message model A without teardown
     - over 4.0 million when stopped
     - 
     - 300 s
     - not finished, no error in the explored states
   * - Message model B (rank and host reset, no teardown)
     - over 4.0 million when stopped
     - 
     - 300 s
     - not finished, no error in the explored states
   * - Message model A, two tenants, one rank slot, 1-bit generation
     - not run
     - 
     - 
     - compile not finished
   * - Message model A, one tenant, before the bag end fix below
     - 35,460
     - 115,152
     - 33 s (unoptimized build)
     - liveness failure (C6)
   * - Message model B, two tenants, two merge slots, one rank slot, 1-bit generation
     - over 3.69 million when stopped
     - 2.2 million
     - 300 s
     - not finished, no error in the explored states
   * - Message model B, one tenant, one merge slot, one rank slot, 1-bit generation, before the bag end fix
     - 41,366
     - 192,205
     - 10 s
     - pass, liveness checked
   * - ``make model``: message model A (``cnmp_link_teardown``) at the Makefile size, with the bag end fix
     - 41,844
     - 139,143
     - 1 s
     - pass, liveness checked
   * - ``make model``: message model B (``cnmp_link_reset``) at the Makefile size
     - 41,366
     - 192,205
     - 2 s
     - pass, liveness checked
   * - ``make model``: merge pipeline
     - 6,222
     - 22,198
     - under 1 s
     - pass

The last three rows are one run of ``make model`` with Rumur 2025.02.02 on the current
model files. Every run finished well inside the 300 s limit, so deadlock freedom with
teardown is now checked at the Makefile size. Most of the 14 minutes of that run went into
compiling the generated C (about 10 MB per message model) at ``-O2`` on a loaded machine.
The C1 to C3 reverts were not rerun at the smaller size.

The first message model runs used two indices per bag, four epoch values, a credit counter modulus of 4, three request entries and two response entries, with teardown and both resets together. They found the counterexamples below within about 6 million states, but after the fixes, no such run finished inside 300 s. The largest reached 13.3 million states. The sizes were then cut to two tenants, two rank slots, two merge slots and a 2-bit generation, and no run at those sizes finished inside 300 s either. The Makefile sizes in the table above came after that. Other jobs were running on the machine at the time, so the times are only a guide.

Counterexamples
---------------

**C1. Abort slot before the first instruction is decoded.** A bag's single instruction (first and last) is in the rank mailbox when the timeout fires, and the abort slot arrives. The rank had not yet taken the slot, so the abort found a free slot. It then either lost the abort or, had it been remembered, would have discarded the next bag's instructions for that slot. We decided that the rank takes a slot when its first instruction is written to the mailbox, not when it is decoded. An abort slot for a slot that is not taken is ignored.

**C2. Stale status after a host reset.** A status read was issued before a host reset and returned after it. The reset host assigns epoch 1 again, the rank already had epoch 1, and the old status showed every slot free and every FIFO empty. The host took that status's credit counters as its baseline. An instruction that had been decoded after the status was taken then showed up as a credit returned beyond what was outstanding. We decided that after its own reset a port issues nothing and discards every response until every read issued before the reset has returned, which is longer than the 32-cycle read bound. Only then does it send reset rank.

**C3. Fence released by a status issued before the abort.** A status read was queued ahead of a failing bag's abort-marked end and its abort slot. It was taken before the rank saw the bag, so it showed the rank slot free. The host dropped the fence, gave the slot to another tenant's bag, and that bag's first instruction reached a slot still held by the aborted bag. We decided that a fence is released only by a status whose read was issued after the fence was set.

**C6. Teardown of a bag before its first index.** Teardown aborted a bag that had started but had sent no index. The bag was marked failing, but bag end needed at least one index and no index could be sent once the bag was failing, so the bag and the teardown never ended. We decided that a bag aborted before its first index ends at once, sends no packet and frees its merge slot.

**C4 and C5. Merge pipeline without one of its bypasses.** Without the stage 3 to stage 1 bypass, a chunk that enters two cycles after its slot's allocation reads the old slot state and is dropped. Without the stage 3 to stage 2 bypass, the same happens to a chunk one cycle behind. Any two operations on one slot within two cycles fail the same way (a chunk behind a chunk loses a partial, and a chunk behind an abort is added). Both bypasses are kept.

Protocol rules
--------------

These rules were decided while writing the models, and they belong in the interface specification.

- Reads and packet writes to one rank's window are carried in issue order. A status or chunk read never passes an earlier packet.
- A rank slot is taken when its first instruction is written to the mailbox. A first instruction for a taken slot, or any other instruction for a slot that is not taken or is held by another bag, is a protocol error.
- Abort slot for a slot that is not taken is ignored and is not an error. For a taken slot it marks the slot aborting. The slot's instructions that are decoded afterwards are discarded, and the slot is freed once its last instruction has been decoded or discarded and its rows in flight have drained.
- Every packet that leaves a mailbox, decoded or discarded, counts as a returned credit.
- A chunk read of a slot that has no complete partial (or no available term) returns a chunk marked not valid, which the host discards.
- A fenced rank slot still counts against the tenant's rank slot quota. It is released only by a status whose read was issued after the fence was set and that shows the slot free.
- A bag aborted before its first index ends at once and sends no packet.
- The splitter uses the merge slot's current generation. The generation is incremented once per bag, when the merge frees the slot on completion or after an abort.
- An abort, like a chunk, is matched on tenant and generation at the merge. An abort that reaches a completed or reallocated slot is dropped, and no free follows it.
- A port's acknowledgement of an abort reaches the merge behind every chunk that the port has already forwarded, so no chunk of a freed bag can enter the merge pipeline after the free.
- The merge pipeline forwards slot state and data from stage 3 to stage 2 and from the stage 3 write to the stage 1 read of the same cycle. At most one chunk per slot enters the pipeline in one cycle.
- During teardown, a port sends one abort tenant after the tenant's last queued packet, in place of abort slot, fences every slot of the tenant and acknowledges the merge at once. The teardown is done at a rank when every fenced slot of the tenant has been released and the tenant's credit counter shows nothing outstanding.
- A link start during a teardown stands in for that rank's abort tenant.
- A rank at epoch 0 drops instruction, abort slot and abort tenant packets, answers status reads, and returns chunks marked not valid, until a reset rank arrives.
- Reset rank clears every slot and mailbox and adopts the epoch that the packet carries. The credit counters are not cleared, so the host takes its baseline from the first status that shows the new epoch with every slot free and every FIFO empty.
- After a host reset, the port waits longer than the read return bound with no read outstanding and discards every response in that time, before it sends reset rank.
- On link start, the host aborts every bag with a source at that rank and treats the source as ended and read. That rank gets no abort slot, because reset rank covers it, and its slots stay fenced until the clean status.

Tests from counterexamples
--------------------------

**C1.** One rank with its window held closed, so that nothing is decoded. Send one single-index bag and let its timeout expire while the instruction is still in the mailbox. Then open the window and run 20 more bags through the same rank slot. Expected outcome: the first bag is aborted and logged as a timeout, and its slot is reported free only after its instruction has been discarded. The 20 later bags complete with correct results, and the protocol error counter stays at zero.

**C2.** Run traffic on one channel and assert the host reset while status and chunk reads are outstanding and instructions are queued at the rank. Expected outcome: no response that was issued before the reset is used. The rank's status after link start shows the new epoch, every slot free and every FIFO empty, and the host's credit baseline equals the counters in that status. New descriptors then complete correctly, with no mailbox overflow or protocol error at the rank.

**C3.** Set a short poll interval so that a status read is in flight. Start a bag for tenant 0 on one rank and abort it in the splitter (an AXI read error on its indices) right after its first index, so that the abort-marked end and abort slot queue behind that status read. Keep tenant 1 backlogged with bags for the same rank, so that it wants the slot at once. Expected outcome: the slot is reused only after a status issued after the abort shows it free. Tenant 1's bags complete correctly, and the rank logs no protocol error.

**C4 and C5.** Merge unit test. Allocate a slot and send its first chunk one cycle later, then two cycles later. Send two chunks of one word from two sources in consecutive cycles and two cycles apart. Send an abort followed one and two cycles later by a chunk of the same bag. Send a completing chunk followed by an abort of the same bag, then a free and an allocation followed by a late chunk with the old generation. Expected outcome: every chunk of the live bag is accepted and added exactly once, the chunks behind the abort and the one with the old generation are dropped and counted, the abort behind the completion is dropped, and the completed vector equals the sum of its partials.
