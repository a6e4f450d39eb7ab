Protocol model
==============

We check the host to rank protocol (credits, rank slot reuse, generations,
abort and its fence, teardown, link start and deterministic term order) in
Murphi with Rumur. The message model has the host, the channel and one rank as
state machines that exchange packets, and the merge pipeline model steps the
merge slot read-modify-write cycle by cycle. In both, a message that a state
does not expect is an assertion failure. ``make model`` runs them through
``dv/protocol/Makefile`` outside CI, each with a limit of 300 s.

Message model
-------------

``dv/protocol/cnmp_link.m`` folds the splitter, channel port and merge into one
host. A bag start takes a merge slot within the merge quota. The first index
for a rank takes a rank slot within the rank quota and opens a packet under a
credit, keeping one credit back. Bag end closes the open packet or sends an
end-only packet on the held-back credit, and a failing bag ends the same way
with abort-marked packets. A timeout can fire at any time after the bag end.
On abort, every port with an unread source sends abort slot, fences the rank
slot and acknowledges, and the merge frees the slot and moves its generation
on after the last acknowledgment.

The rank has a mailbox FIFO per tenant at the reserved depth, a decoder that
pops any non-empty FIFO in order, rows reduced in any order, and cumulative
credit counters in status. Each rank's request channel is one ordered stream,
and responses return in order after any delay. A ghost bit in every copy of a
bag's tag is cleared when the bag frees its merge slot. The model asserts:

- a merge slot accepts a chunk only while the bag that made it still holds the
  slot, which covers stale chunks and generation wrap;
- an accepted partial holds exactly the rows sent to that rank;
- a first instruction finds its rank slot free, and every other instruction
  finds it held by its own bag;
- no instruction reaches a full mailbox, and the host's outstanding credits
  never exceed the depth;
- deterministic terms reach the merge in index order;
- from every reachable state, a state with every merge slot free, every link
  up and every teardown finished can be reached (Rumur liveness).

=============================================== ==============================================
Message model size in the Makefile runs         Value
=============================================== ==============================================
Tenants, ranks                                  1, 1
Rank slots, merge slots                         1, 1
Merge quota, rank slot quota per tenant         1, 1
Generation, reset epoch                         1 bit (2 values), 3 values in the reset run
Mailbox depth (credits), credit counter modulus 2, 3
Indices per bag, chunks per partial             1, 1
Request channel, response channel               2 entries, 1 entry
=============================================== ==============================================

The Makefile sets the file's two tenants and two merge slots to one each
(``TENANTS``, ``MERGE_SLOTS``), because no larger run finished inside 300 s. A
mailbox depth of 2 is the smallest that works, because a packet opens only
while one credit can be held back. ``cnmp_link_teardown`` has teardown and no
resets, and ``cnmp_link_reset`` has rank and host resets at any time, with
link start, and no teardown. The message model leaves out:

- a second rank, tenant, rank slot and merge slot, so no two bags are live at
  the rank at once and the order trace across ranks is left to the pipeline
  model and the tests;
- bags of more than one index, and empty bags;
- deterministic bags and poisoned rows in the Makefile runs (both are in the
  file behind constants);
- the abort slot that a port sends on its own for a flagged chunk;
- register packets, quota refusal at the rank, windows and the scheduler;
- more than one outstanding read per rank;
- teardown and resets in the same run;
- generation values 2 and 3 (a wrap is still reached, because a stale chunk
  after two frees carries the current generation and the ghost bit catches
  it).

The ``credit counter out of range`` assertion cannot fire with modulus 3 and
depth 2. A credit returned twice shows instead as a bag that cannot send,
which the liveness check reports in the teardown run but not in the reset run,
where a host reset can always restart the link.

Merge pipeline model
--------------------

``dv/protocol/cnmp_merge_pipe.m`` steps one lane of the merge one cycle at a
time. Stage 1 reads the slot state (valid, aborting, tenant, generation, mode,
expected source set, chunks received per source) and the data word, stage 2
checks the tag and adds, and stage 3 writes both back. The RAM returns the old
value when read and written in one cycle. Stage 2 takes the slot state and
data from stage 3 when stage 3 holds the same slot, or the same slot and
chunk, and stage 1 takes the value that stage 3 writes in the same cycle. No
other bypass or stall is modeled.

Every cycle a chunk, an abort, a free, an allocation or a bubble enters stage
1. Chunks of a source arrive in chunk order and deterministic terms in index
order. Completion is found at stage 2 on the last expected chunk, and the slot
is freed at stage 3 with its generation moved on. No chunk of a freed bag
follows its free, because the ports fence before they acknowledge. Every
chunk verdict is compared with a sequential reference, and the slot state
whenever the pipeline is empty. At completion every word must hold each
expected partial once, and a deterministic bag its terms in index order. A
freed slot's words are set to a value that fails that check, so a missing
first write cannot pass.

The model has 2 tenants, 1 merge slot, 2 sources (ranks or terms), 2 chunks
per partial, a 2-bit generation and 1 lane. It leaves out a second slot,
because a run with two did not finish inside 300 s, so a bypass that compares
only the chunk index and not the slot is not caught. It also leaves out more
lanes, bank conflicts, the MEAN division, the vector write and FP32 values (a
sum counts each source's adds).

Results
-------

One run of ``make model`` with Rumur 2025.02.02 on the present model files:

====================== ====== =========== ========= ======================
Model                  States Rules fired Time      Result
====================== ====== =========== ========= ======================
``cnmp_link_teardown`` 41,844 139,143     1 s       pass, liveness checked
``cnmp_link_reset``    41,366 192,205     2 s       pass, liveness checked
``cnmp_merge_pipe``    6,222  22,198      under 1 s pass
====================== ====== =========== ========= ======================

Most of the run time goes into compiling the generated C (about 10 MB per
message model) at ``-O2``. With either bypass of the pipeline model removed,
the chunk verdict check fails within 45 states.

Counterexamples
---------------

.. list-table::
   :header-rows: 1

   * - Case
     - Counterexample
     - Rule now in force
     - Test
   * - C1
     - A bag's single instruction is in the mailbox when its timeout fires,
       and abort slot finds the slot free. The abort is lost or, if
       remembered, discards the next bag's instructions.
     - The rank takes a slot when its first instruction is written to the
       mailbox, and abort slot of a slot not taken is ignored.
     - ``rank_abort`` sends abort slot in the cycle after a bag's first
       packet while other tenants keep the mailbox busy
   * - C2
     - A status read issued before a host reset returns after it, showing the
       reused epoch 1 with every slot free, and the host takes its stale
       credit counters as baseline.
     - After its own reset a port discards every response until every earlier
       read has returned (longer than the 32-cycle read bound), and only then
       sends reset rank.
     - port monitor of ``sys_rst_host``, ``sys_rst_rank``, ``sys_rst_both``,
       ``sys_teardown``, ``sys_rank_quota``
   * - C3
     - A status queued ahead of a bag's abort shows the rank slot free, the
       fence drops, and another tenant's first instruction reaches a slot
       still held.
     - A fence is released only by a status whose read was issued after the
       fence was set.
     - the same port monitor
   * - C4, C5
     - Without the stage 3 to stage 1 bypass a chunk two cycles behind its
       slot's allocation reads the old state and is dropped, and without the
       stage 3 to stage 2 bypass a chunk one cycle behind does.
     - The merge forwards from stage 3 to stage 2 and from the stage 3 write
       to the stage 1 read.
     - ``a_no_lost_update`` in every merge test (cover points at distances 3
       and 4), ``host_merge_stale`` (one slot reused for 42 bags)
   * - C6
     - Bag end needed an index, and none could be sent once the bag was
       failing, so the bag and the teardown never ended.
     - A bag aborted before its first index ends at once, sends no packet and
       frees its merge slot.
     - no dedicated test

The port monitor fails on an instruction before a clean status after reset
rank, on more credits returned than packets sent, and on a slot given to a bag
while a fenced one still holds it.

Further rules decided while writing the models:

- Every packet that leaves a mailbox, decoded or discarded, returns a credit.
- A fenced rank slot counts against the rank quota until a status issued
  after the fence shows it free.
- A merge slot's generation moves on once per bag, when the slot is freed, and
  an abort is matched on tenant and generation like a chunk.
- A port's abort acknowledgment reaches the merge behind every chunk it has
  forwarded.
- A teardown sends one abort tenant after the tenant's last queued packet, and
  a link start during a teardown stands in for it.
- On link start the host sends the rank no abort slot and keeps its slots
  fenced until the clean status.
