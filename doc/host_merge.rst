Host merge reducer
==================

The merge (``cnmp_host_merge``) adds the partial chunks that the channel ports
read from the ranks into 256 slots of 1 KiB, writes each finished vector to
host memory and posts the completion entries. Its ports are those of the
"Splitter to merge" and "Channel ports to merge" tables in the host unit
interfaces, plus the AXI4 write channels of ``m_axi``. It is built from these
units.

.. list-table::
   :header-rows: 1

   * - Module
     - Work
   * - ``cnmp_host_mg_in``
     - buffers two chunks per port and picks up to four chunks of different
       banks per cycle from the 12 ports
   * - ``cnmp_host_mg_slots``
     - slot state, free list, tag check, hand-off to the writer and the abort
       sequencer
   * - ``cnmp_host_mg_add``
     - 16 slot banks with their write buffer, and four lanes of 16 FP32 adders
   * - ``cnmp_host_mg_writer``
     - result vectors and completion entries on AW, W and B, with the MEAN
       division
   * - ``cnmp_host_mg_abort``
     - abort of one bag at a time towards the channel ports
   * - ``cnmp_host_mg_cpl``
     - descriptor tracking and completion entries per tenant
   * - ``cnmp_host_mg_trace``
     - order trace RAM, stage words, write positions and the entry read port
   * - ``cnmp_host_mg_det``
     - deterministic bag lists and windows, trace positions and term grants

Slot memory
-----------

The slots live in 16 single-port banks of 256 x 512 bits (``cnmp_ram_1rw``).
Chunk ``c`` of slot ``s`` is word ``s`` of bank ``(s + c) mod 16``, so the
chunks of one vector sit in different banks and short vectors of
neighbouring slots spread over every bank. Because the bank is fixed by the
word, the slot alone names the word within a bank.

A bank serves one access per cycle. Reads (a lane or the writer in s1) have
the bank first, and the input selection gives every bank at most one read
per cycle. Each bank has a write buffer of one entry (slot and 512 bits).
The sum that leaves the adders in s6 is written to its bank at once when the
bank has no read and no held entry. Otherwise it waits in the entry, and the
entry is written in the next cycle without a read. Per bank:

.. list-table::
   :header-rows: 1

   * - Read in s1
     - Held entry
     - s6 sum
     - Bank does
     - Entry afterwards
   * - no
     - no
     - yes
     - writes the sum
     - empty
   * - no
     - yes
     - no
     - writes the entry
     - empty
   * - no
     - yes
     - yes
     - writes the entry
     - the sum
   * - yes
     - no, or of the same word
     - yes
     - reads
     - the sum
   * - yes
     - yes
     - no
     - reads
     - unchanged

The bank thus takes the writes of every word in s6 order. A read that meets
both a held entry and a sum to another word would lose one of them, so the
selection holds back a read of bank ``b`` when the entry will be full in the
next cycle and an update of another word of ``b`` is in s5. A sum of the
word already held replaces the entry, since it was computed from it. A
read of a word whose newest value is in the entry takes the entry instead of
the bank output in s2. The select is worked out in s1 from the entry and the
s6 sum, so only a 2:1 multiplexer per bank sits behind the RAM output.

Everything that decides what a chunk does is held in flops per slot: the
phase, tenant, generation, descriptor slot, op, bag length, low bag number,
``dim/16 - 1``, output address, expected source set, completed source set, the
next chunk index of every source, one "written" bit per chunk and the abort
cause. The written bit of a chunk is cleared at bag start and set in s1 when
the first update of that chunk in the bag is accepted (a flagged chunk sets
it too, and aborts its bag). A write in s6 never sets it. The choice of
-0.0 for a first update is made from it in s1, so a bank word can be read
before it holds the bag's data, but such a read is never used.

Slot phases
-----------

.. list-table::
   :header-rows: 1

   * - Phase
     - Entered on
     - Left on
   * - idle
     - reset, or the slot freed with its generation incremented
     - ``sp_mg_bag_start`` for the slot
   * - open
     - bag start
     - ``sp_mg_bag_end``, to collecting or (``abort_bag``) abort
   * - collecting
     - bag end
     - the writer takes it once every expected source is complete (every term
       added for a deterministic bag), or abort
   * - writing
     - writer pick
     - last chunk read out of the banks, then idle
   * - abort
     - ``abort_bag``, a flagged chunk, a matching timeout report or teardown
     - the abort sequencer takes it, once the order unit has let go of a
       deterministic bag
   * - fence
     - abort sequencer pick
     - every named channel port acknowledged, then idle

The free list is a bitmap of idle slots with a round-robin pick. One slot and
its generation are always held on ``mg_sp_slot`` ahead of the take, so the
splitter can start one bag per cycle. A slot goes back to the bitmap in the
cycle after it is freed, and ``mg_sp_release`` names its tenant one cycle
later. An empty default-mode bag (``empty`` or no source) goes straight to
the writer and writes a +0.0 vector. An empty deterministic bag takes a
context like any other and waits in collecting until its context pops, which
is its only way to the writer.

Chunk acceptance
----------------

Every port writes a two-entry buffer in the merge, and the lanes pick from
the oldest entry of each buffer. ``mg_cp_chunk_ready`` is the port's valid
while its buffer is not full, so ready comes from flops and no path runs from
the offered chunks through the picks back to the ports. The second entry
holds the chunk let in while the oldest one waits, so a port still hands over
one chunk per cycle. The bank of a chunk is worked out as it enters the
buffer. A chunk therefore spends at least one cycle in the buffer before it
can be picked, and the buffers keep the order of each port.

Port ``p`` is served by lane ``p mod 4``, which takes one of its three ports.
A port is a candidate only if its oldest entry is valid, its address is not
held by a lane in s1 or s2
(see forwarding below), its bank is not held back for the write buffer, and
its bank is not claimed by the writer. The lanes then pick one after
another, starting each cycle with the next lane in turn:

* The first lane takes its next candidate by round robin.
* Every later lane takes the next of its candidates whose bank no earlier
  lane has taken this cycle. Where it has a choice, it leaves alone a bank
  that is the only one among the candidates of a lane still to pick.

A lane therefore takes nothing only when every candidate it has meets a bank
that is already taken. The chain of picks is built once for every first lane
from bank compares between ports, which need no pick, and the lane whose
turn it is selects one chain at the end. The round-robin pointer of a lane moves only when the
lane picks first. A later pick skips taken banks, and if it moved the pointer
as well, a port whose bank an earlier lane kept taking could be passed over
without bound. With the pointer moved only by plain round robin, a port that
stays a candidate is taken within three turns of its lane, which comes
first every fourth cycle.

In s1 the lane reads its bank and checks the tags against the slot. A chunk is
accepted only if the slot is collecting, tenant and generation match, the
response is a chunk rather than a term, the source is expected and not yet
complete, and the chunk index equals the next index recorded for that source.
A term of a deterministic bag is accepted instead when the slot is open or
collecting, tenant and generation match, and it is the next chunk of the term
granted for that bag, from the granted source. Any other chunk is dropped and
counted on ``mg_regs_stale_drop``. Accepting
chunk ``dim/16 - 1`` completes the source.

We require that the channel port forwards the chunks of one rank slot in
ascending chunk order, which it does because reading chunk ``dim/16 - 1``
frees the rank slot. This lets one 4-bit counter per slot and source reject
a repeated chunk as well as a stale one.

Read-modify-write pipeline
--------------------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s0
     - input selection from the port buffers
   * - s1
     - bank read, tag check and slot update
   * - s2
     - read data, operand select
   * - s3 to s5
     - ``cnmp_fp32_add``, 16 per lane
   * - s6
     - bank write of the sum

The first partial of a chunk is added to -0.0 instead of being written
directly. This returns the partial unchanged for every value, except that a
NaN becomes 0x7FC00000 as the numerics require, and it keeps one path and one
write stage for both cases.

Same-address forwarding
-----------------------

Updates of one chunk address form one FP32 chain in acceptance order, so an
update can enter the adder only when the sum of the previous update of that
address leaves it. We forward that sum instead of waiting for its bank write.
For a younger chunk accepted ``d`` cycles after an older chunk of the same
address, the operand comes from:

.. list-table::
   :header-rows: 1

   * - ``d``
     - Operand of the younger chunk
   * - 1, 2
     - none yet, the younger chunk waits at its port
   * - 3
     - s6 sum of the older lane, muxed into the adder input in s3
   * - 4
     - s6 sum of the older lane, taken into the operand register in s2
   * - 5
     - the write buffer entry, because the older sum meets the younger read
       in s6 and is held
   * - 6 or more
     - the write buffer entry or the bank, whichever holds the older sum

A port is therefore a candidate unless its address is held by a lane in s1
or s2. The address check of the selection covers eight entries instead of
twenty. The adder latency of three stages is the floor for one address, since
the chain cannot start an add before the previous sum exists.

The forward selects are registered so that no wide compare sits in front of
the adder. In s1 every lane compares its address with the four s5 addresses
and registers a one-hot select for its s2 operand mux (the older chunk is in
s6 one cycle later). In s2 it compares with the s5 addresses again and
registers the select for its s3 adder input mux. Only the selects and a
five-input mux of 512 bits per lane reach the data path. The pipeline never
stalls, so these distances hold in every cycle.

Hazards and how they are handled:

* Two older chunks of one address in the window. Updates of one address are
  at least three cycles apart, so at most one of them is in s6 when a younger
  chunk looks, and it is the immediate predecessor.
* The first partial of a chunk. Its ``written`` bit is clear, which selects
  -0.0 and overrides every forward select. A sum still in the adder from the
  bag that held the slot before (an abort lets the slot go quickly) is
  therefore never added into the new bag. The address check is on slot and
  chunk, not on the bag, so such an old update still lands in the bank before
  the new one.
* A flagged or dropped chunk never enters s2, so it is never a forward
  source.
* The writer reads the bank and the write buffer entry like a lane, but
  takes no forward from the adders. It waits while its address is held
  anywhere in s1 to s5, and a sum in s6 reaches it through the entry.
* A write buffer entry left by the bag that held the slot before is written
  before any sum of the new bag, because the bank takes one word's writes in
  order. The first update of the new bag ignores it as it ignores a forward.
* Two chunks of one address offered in one cycle meet on one bank, and the
  bank check lets one lane go.

Writer
------

The writer takes one job at a time, either a finished slot or a completion
entry, and starts the next job in the cycle the current one ends. A vector of
``dim/16`` beats goes out as one INCR burst of 64-byte beats with full
strobes, or as two bursts if it crosses a 4 KiB boundary. AW and the B
tracking entry are pushed when the job starts. The beats are read from the
banks at one per cycle, pass through 16 ``cnmp_fp32_div_len`` dividers and
land in a 16-beat W buffer. MEAN divides by the bag length, SUM and WSUM
divide by one, which is exact, and an empty bag divides by zero, which gives
+0.0. A beat is issued only when the W buffer has room for it, so the divider
pipeline never stalls and W is never starved by it. The slot is freed in the
cycle after its last beat is read.

Every write uses ID 0, so responses return in issue order. A bag counts as
written when the B of its last burst is OKAY and no earlier burst of it was
not, otherwise it is aborted with ``CAUSE_AXI_WR`` and logged.

Aborts
------

The abort sequencer takes one slot in the abort phase at a time. It sends
``mg_cp_abort`` with the unread sources (expected and not complete), waits
for ``cp_mg_abort_ack`` from every channel that holds one of them, then frees
the slot, logs the cause on ``mg_regs_err`` and counts the bag as aborted. If
no source is unread the slot is freed at once. In a collecting slot the
writer pick wins over an abort of the same cycle, so a timeout report that
meets the last chunk is dropped as stale, and a bag is counted exactly once.

An abort is decided against the chunks in the order in which they reach s1.
Chunks wait in the port buffers for different times, so this order can
differ from the order of the handshakes at the ports. A source whose last
chunk was handed over shortly before a timeout report, or shortly before or
after a flagged chunk of the same bag, can therefore count as read or as
unread.
A teardown request aborts every collecting slot of the tenant with
``CAUSE_TEARDOWN``. Slots that are still open wait for the splitter's
abort-marked bag end.

Completions
-----------

Each tenant has two descriptor trackers, chosen by ``desc_slot``, holding the
``sp_mg_desc`` record and counts of finished, written and aborted bags. The
descriptors of a tenant complete in the order their records arrive. The head
descriptor is posted once its record is in, its finished count equals
``bags`` and the ring is not full (``CQ_TAIL - CQ_HEAD`` below
``2^CQ_LOG2``). A round-robin pick over tenants builds the entry and hands it
to the writer. The entry goes to ``CQ_BASE + 64 * (CQ_TAIL mod 2^CQ_LOG2)``
with ``phase`` set to the inverse of ``CQ_TAIL`` bit ``CQ_LOG2``. ``CQ_TAIL``
and ``mg_regs_cpl_valid`` advance when its B arrives, and a tenant has at most
one entry in flight. A full ring holds back only its own tenant.

``bags_aborted`` is the record's ``total`` less the bags written, so a bag
that was never dispatched (``total`` less ``bags``) counts as aborted. The
status is that of the record when it is refused or an AXI read error,
otherwise "some bags aborted" when any bag was not written. The first cause
is the record's for a refusal or a read error, else that of the first bag
aborted, else the record's (``CAUSE_TEARDOWN`` for a descriptor that a
teardown ended early). When the entry is built, the bags never dispatched
are reported on ``mg_regs_unsent_*`` with the record's cause, and the
registers add them to ``BAGS_ABORTED`` and the error count. A B error on an
entry is logged with ``CAUSE_AXI_WR`` and the entry still counts as posted.

Requirements on neighbours
--------------------------

* In default mode ``sp_mg_bag_end`` of a bag arrives before any of its
  chunks. The rank
  cannot complete a slot before the bag's last packet, which the splitter
  queues when it sends the bag end, so this holds. A chunk that arrives first
  is dropped.
* A tenant has at most two descriptors between ``sp_mg_desc`` and their
  completion, and a bag start never names a descriptor slot whose tracker is
  still waiting to post. The merge reports every posted entry on
  ``mg_df_cpl_valid`` and ``mg_df_cpl_tenant`` (in the cycle its B arrives),
  and the descriptor fetch and the splitter hold a tenant's third descriptor
  until then.
* ``mg_regs_tenant_idle`` covers slots in use, write traffic and descriptor
  records of the tenant, so a teardown is done only once every completion
  of the tenant has posted, also when it waits on a full ring.
* Every trace entry of a deterministic bag reaches ``sp_mg_trace`` before
  the bag's ``sp_mg_bag_end``, no entry of a bag follows its end, and no
  entry of a bag precedes its ``sp_mg_bag_start``. The splitter writes the
  trace at its commit stage, in the same cycle as the rows go to the channel
  queues, and a stopped bag's later items are dropped there, so this holds.
  It sends no row in a bag-end cycle.

Deterministic mode
------------------

A deterministic bag is added in one FP32 chain in index order. The splitter
writes the destination and rank slot of every index of such a bag to the
tenant's order trace, and the order unit follows it. The deterministic bags
of one tenant are worked on side by side, each at its own trace position, so
one bag's round trip from grant to last chunk does not hold the next bag.

Order trace
~~~~~~~~~~~

``cnmp_host_mg_trace`` holds the trace and its write positions.

* One ``cnmp_ram_1r1w`` of 2,048 words of 80 bits, eight 10-bit entries per
  word, 1,024 entries per tenant. Entries collect in a per-tenant stage word
  and only a full word is written, so the RAM needs no write mask.
* One entry is read per cycle for any tenant. The entry comes back in the
  next cycle. It is taken from the stage while the tenant's write position
  is in its word, which includes the cycle in which the word is written to
  the RAM, so the RAM is read only for words written in an earlier cycle.
* Positions are 11 bits, twice the depth, so a full trace is told from an
  empty one.

A tenant's bags are split one after the other, so its trace holds the entries
of one bag after those of the one before. Only the youngest bag of a tenant
can be open, and every entry written since it started is its own.

Bag windows
~~~~~~~~~~~

Each tenant has eight bag contexts in a ring, filled in start order. A bag
that starts while its tenant's ring is full waits in the tenant's list, a
linked list over slot numbers, and enters the ring in start order.

.. list-table::
   :header-rows: 1

   * - Context field
     - Use
   * - ``slot``
     - merge slot of the bag
   * - ``pos``
     - next trace position to read
   * - ``limit``
     - end position once the bag has ended, else the tenant's write position
   * - ``ended``, ``cancel``
     - bag end seen, stop or abort seen
   * - ``ent``, ``ent_valid``, ``rd_pend``
     - next entry read from the trace and not yet granted, trace read issued
   * - ``out_valid``, ``out_dest``, ``out_chunk``
     - term granted, its source and next chunk
   * - ``parked``
     - entry found with its term count at zero, left out of the offers
   * - ``popped``
     - bag handed back to the slots, waiting to retire

A context enters the ring with ``pos`` equal to the ``limit`` of the newest
context (which has ended, because a younger bag has started) or, with the
ring empty, to the tenant's retired position. Its ``limit`` is the end
position kept per slot if the bag has already ended, else the write
position. The ``limit`` of a bag that has not ended follows the tenant's
write position in every cycle. A bag end that arrives in the cycle a bag
enters the ring is taken by the entering context directly, because the end
search covers only contexts already in the ring.

Every context steps through its bag as follows.

#. A context with no entry, no read pending, no cancel and ``pos`` short of
   ``limit`` asks for a trace read. One read per cycle is picked over the
   128 contexts by round robin. The pick is registered and the read is
   issued from it in the next cycle, when ``pos`` moves on, and the entry
   returns one cycle after the issue. ``read_pend`` is set from the pick to
   the return.
#. Each tenant offers one of its contexts that holds an entry, has no term
   granted and is not parked, by round robin over its eight. The offer
   registers the context's entry and slot. In the next cycle the entry's
   term count is looked up in the registered nonzero flags of
   ``cp_mg_terms`` and the context is checked again, and one tenant with a
   ready term is granted by round robin. There is at most one grant per
   cycle over the merge, and the port interface is unchanged. An offered
   context whose term count is zero is parked.
#. The next entry of the bag is read while the granted term's chunks come
   in. A term chunk in s1 belongs to the context of its tenant whose slot,
   ``out_dest`` and ``out_chunk`` match it. Its last chunk ends the term.
#. A context that has ended, has read up to ``limit`` and has no entry,
   read or term outstanding hands its slot to the writer
   (``det_slots_pop``). One pop is picked per cycle over all contexts. The
   context is marked popped at the pick, and the pop leaves from the
   registered pick one cycle later.
#. The ring head retires once popped, and the tenant's retired position
   moves to its ``limit``.

A parked context is woken when any nonzero flag of its entry's destination
rises. The rise is registered, so a flag that rises in the cycle of the
check shows as a rise in the next cycle, and a wake wins over a park, so
no rise is missed. Parking keeps contexts that wait on a closed window out
of the offers, and a ready term of another context of the tenant is offered
at once instead of waiting for its turn.

The admission takes the tenant picked by round robin in the cycle before,
with its list head registered at the pick. A tenant is not picked in the
cycle after its own pick, and only an admission lowers a list count or
fills a ring place, so the pick still holds when it is used. The head cannot
move in between either, because a push changes it only in an empty list. The picks of reads, pops and admissions are
registered to keep each 128-way or 16-way round robin apart from the
multiplexers it drives.

A bag has at most one term granted and not yet received, so its
terms reach the adders one at a time in index order and the chain is
bit-exact. A second term of one bag is not granted. Terms of a bag on two
ranks come through two ports, which forward chunks in the order they read
them. Two bags A and B of one tenant with A's term k on port X behind B's
term j+1, and B's term j on port Y behind A's term k+1, would wait on each
other if the merge held a chunk to keep index order, and the ports have no
room to let one pass.

Bags finish in any order. A younger bag that finishes first pops and its
slot is written and freed, but its context stays in the ring until every
older bag has retired, so trace space is given back in order. Its slot can
already be reused by a new bag. Matching, ends and pops therefore look only
at contexts that have not popped, and at most one such context holds a slot.

Trace space
~~~~~~~~~~~

The tenant's oldest position is the ``pos`` of its ring head, or that head's
``limit`` once it has popped or been cancelled, or the retired position with
an empty ring. ``mg_sp_trace_full`` is raised while the write position is
960 or more entries ahead of it. The 64 spare entries cover every index
between splitter selection and the trace write. A head bag longer than the
trace frees its entries as it reads them.

A full trace cannot hold the oldest bag. Its rows are ahead of every younger
bag's rows in each rank's tenant FIFO, and its terms are granted as they
arrive, so it always finishes and retires.

Stops and aborts
~~~~~~~~~~~~~~~~

A flagged term or a timeout report aborts only its bag. While the bag is
still open the slot stays open, records the cause and sends ``mg_sp_stop``
(tenant and merge slot) to the splitter, which ends the bag at once with
abort-marked ends. A flagged term or a report in the cycle of the bag end
aborts the bag at that end, with its own cause, since no stop can be sent
for it any more. The bag end brings the final source set, the slot moves to
abort, and the fence names every source of the bag, because the merge does
not track which rank slots still hold terms. The channel port fences only
rank slots whose tag still matches.

Each tenant samples the cancel flag of one of its contexts per cycle, turning
over all eight, so a context sees a stop or abort of its bag within eight
cycles. A cancelled context drops its entry and its granted term, reads and
grants nothing more, and pops with ``done`` clear once the bag has ended.
The grant stage also checks the cancel flag of the offered bag's slot, so no
term of a stopped or aborted bag is granted in those eight cycles. A bag
that has taken its last chunk before its cancel is sampled pops as done, but
its slot is then in abort, where the done flag is not used. The slot is
fenced only after the pop, so no grant goes to a fenced rank slot.

A cancelled bag does not hold the splitter. As the ring head its ``limit``
counts as the oldest position, which follows the write position while the
bag is open, so its entries are skipped as they arrive. A cancelled bag
that is not the head keeps its entries until the older bags retire, like
any younger bag. A bag cancelled in the list is taken into the ring in its
turn and pops once its cancel has been sampled and its end has arrived.

The first term of a chunk is added to -0.0 like any first partial, later
terms are added to the sum. MEAN divides by the bag length in the writer.

Checks
------

``cnmp_host_merge_chk`` is bound into every merge instance and asserts that a
slot is never started while owned or freed while not owned, that the
offered slot and generation are the ones started, that no chunk is accepted
twice, that no bank has two reads in one cycle, that AXI AW and W are
stable while valid and not ready, that bursts stay inside a 4 KiB page, and
that no tenant holds more slots than its merge quota or releases one it does
not hold.

No lost update (``a_no_lost_update``) is checked on the data at the adder
input, so it holds for forwarded and read operands alike. The checker keeps
its own copy of the last sum of every address, taken from s6, and its own
first-update flags, cleared at bag start. When a lane enters the adder in
s3, its operand must be -0.0 for the first update of its address in the bag,
else the sum of the previous update of that address, which is the s6 sum of
the same cycle if that update is in s6 and the checker's copy otherwise. No
older update of the same address may be in s4 or s5 at that moment. Cover
points count adds whose operand was forwarded at distance 3 and 4, so a run
shows that the forwarded cases were reached. The writer's read is still
checked against every update between s1 and s5 (``a_writer_reads_final``).

``cnmp_host_mg_add_chk`` is bound into the add unit and checks the write
buffer against its own account of the sums owed to each bank:

* Every s6 sum is written to its bank exactly once and in s6 order, unless a
  newer sum of the same word replaces it first (``a_wb_write_owed``).
* At most one sum per bank is owed after a cycle (``a_wb_no_overflow``), and
  the entry is valid exactly when one is (``a_wb_entry_owed``).
* Every bank read returns in s2 the last s6 sum of its word, from the bank or
  from the entry (``a_wb_read_newest``). Words not written since reset are
  not checked.

Cover points count sums held behind a read, sums replaced in the entry and
reads served by the entry. The merge checker also asserts that no port
offers a chunk for 1,024 cycles without it being taken
(``a_port_wait_bound``), and reports the longest wait of a run.

``cnmp_host_mg_in_chk`` keeps its own queue of the chunks each port handed
over and the lanes have not yet taken. It asserts that a port never hands
over a chunk to a full buffer, that the buffer holds as many entries as the
queue, that the oldest entry equals the head of the queue with the bank of
its address, that a picked chunk reaches its lane in s1 unchanged, that a
lane takes at most one port per cycle, and that ready returns in the cycle
after a pick.

``cnmp_host_mg_det_chk`` is bound into every merge instance as well and
keeps its own copy of each tenant's trace, written from ``sp_mg_trace``, with
its own write count. Per slot it follows the deterministic bag from its
start position to its end position, the count at ``sp_mg_bag_start`` and at
``sp_mg_bag_end``. It asserts:

* every grant names the entry at its bag's next position in the copy, within
  the bag, with no term of the bag still open (``a_grant_in_bag``,
  ``a_grant_trace_order``), so the terms of a bag are granted in index order;
* every term chunk taken in s1 is the next chunk of the term granted last for
  its slot, from that term's source (``a_term_chunk_in_order``), so they are
  added in index order;
* a bag popped as done is uncancelled and has had every entry granted and
  every chunk taken, and a bag popped as skipped was cancelled
  (``a_pop_done_complete``, ``a_pop_skip_cancelled``);
* the oldest position of a tenant moves forward only and never past its
  write position (``a_trace_free_in_order``), and never past an entry that an
  uncancelled bag has not yet read, allowing the one entry a context holds
  (``a_trace_free_kept``). A bag that has ended with every entry granted
  holds no entry, since its pop can leave after its context retired. Trace
  space is therefore given back in order;
* the write position is never more than 1,024 entries ahead of the oldest
  position, a trace write names a tenant with an open deterministic bag, and
  a tenant's bag starts only after its previous one ended;
* at most one grant per cycle, no grant for a context whose term is still
  outstanding, and no two contexts that have not popped hold one slot;
* every registered pick is still good where it is used: an admission finds
  its tenant's list nonempty, its ring not full and its registered slot at
  the list head (``a_admit_pick_holds``),
  a read issue names an active context with its read pending
  (``a_read_issue_pending``), a pop pick names a popped context
  (``a_pop_pick_held``), and an offer that is still offerable carries the
  context's own entry and slot (``a_offer_entry_current``);
* a parked context holds an entry whose term flag is clear or has a rise of
  its destination due (``a_parked_not_ready``), so no ready term stays
  parked;
* a granted term brings a chunk within 8,192 cycles of its grant or of its
  previous chunk, for each context. The merge grants only terms that a
  status has shown ready at the rank, so no DRAM access lies in that path.

At the end of a run the checker prints how many bags popped ahead of an older
bag of their tenant, how many bags entered the ring in the cycle of their own
end, the most terms of one tenant in flight at once, and the longest time an
entry with its term flag set waited for its grant.

Limits
------

* A deterministic bag has one term in flight, so a single bag still runs at
  one term per grant, read and add round trip. Only a tenant with several
  deterministic bags open gains from the windows, up to eight at a time.
* Parked contexts on one destination are all woken by a rise of any flag of
  that destination, so contexts waiting on a busy rank are still offered in
  turn with a ready term of the same tenant. A ready term then waits up to
  seven cycles for its offer, as it did for every rank before parking.
* Updates of one chunk address are at least three cycles apart, the
  adder's latency. Chunks of one address one or two cycles behind another
  still wait in their port buffer.
* The lane priority rotates, so two chunks of one address that arrive in one
  cycle are added in either order. This is allowed in default mode.
* The rate test takes 3.93 chunks per cycle against the design point of 4
  (``make test-host_merge_rate``, 3.40 before the write buffer and the bank
  pick). A lane still loses a cycle when each of its three ports holds a
  chunk whose bank an earlier lane took, whose bank is held back for the
  write buffer or claimed by the writer, or whose address is in s1 or s2.
  The pick is greedy, so an earlier lane can take the one bank a later lane
  needed when that lane had more than one bank at the start. A second entry
  per bank would remove most hold-backs at 8 Kbit of flops more.
* The port buffers take 24 entries of ``host_chunk_t``, about 15.5 Kbit of
  flops. They add a cycle between a port's handshake and s1, which every
  term of a deterministic bag pays once in its round trip.
