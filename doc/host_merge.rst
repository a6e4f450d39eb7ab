Host merge reducer
==================

The merge (``cnmp_host_merge``) adds the partial chunks that the channel ports
read from the ranks into 256 slots of 1 KiB, writes each finished vector to
host memory and posts the completion entries. Its ports are those of the
"Splitter to merge" and "Channel ports to merge" tables in the host unit
interfaces, plus the AXI4 write channels of ``m_axi``.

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
chunks of one vector sit in different banks. A bank serves one access per
cycle, and reads (a lane or the writer in s1) have it first. The input
selection gives every bank at most one read per cycle.

Each bank has a write buffer of one entry. The s6 sum is written at once when
the bank has no read and no held entry, and otherwise waits in the entry:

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

The selection holds back a read of bank ``b`` when the entry will be full in
the next cycle and an update of another word of ``b`` is in s5, because the
read would otherwise lose one of the two writes. A sum of the word already
held replaces the entry. A read of a word whose newest value is in the entry
takes the entry in s2, selected in s1.

The state that decides what a chunk does is held in flops per slot: phase,
tenant, generation, descriptor slot, op, bag length, low bag number,
``dim/16 - 1``, output address, expected and completed source sets, the next
chunk index of every source, one "written" bit per chunk and the abort cause.
The written bit is cleared at bag start and set in s1 when the first update
of that chunk is accepted (a flagged chunk sets it too). It selects -0.0 as
the operand of a first update.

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
its generation are always held on ``mg_sp_slot``, so the splitter can start
one bag per cycle. A freed slot returns to the bitmap in the next cycle, and
``mg_sp_release`` names its tenant one cycle later. An empty default-mode bag
(``empty`` or no source) goes straight to the writer and writes +0.0. An
empty deterministic bag takes a context and waits in collecting until the
context pops.

Chunk acceptance
----------------

Every port writes a two-entry buffer, and ``mg_cp_chunk_ready`` is the port's
valid while the buffer is not full, so ready comes from flops. The bank of a
chunk is worked out as it enters, so a chunk spends at least one cycle in the
buffer, and each port's order is kept.

Port ``p`` is served by lane ``p mod 4``. A port is a candidate when its
oldest entry is valid, its address is not held by a lane in s1 or s2, its
bank is not held back for the write buffer and not claimed by the writer.
The lanes pick in turn, starting each cycle with the next lane:

* The first lane takes its next candidate by round robin.
* Every later lane takes its next candidate whose bank no earlier lane has
  taken. With a choice, it leaves alone a bank that is the only one of a lane
  still to pick.

Only the first lane's pick moves its round-robin pointer. A later pick that
moved the pointer while skipping taken banks could pass a port over without
bound (design review W1). With this rule a port that stays a candidate is
taken within three turns of its lane.

A chunk is accepted in s1 only if the slot is collecting, tenant and
generation match, the response is a chunk rather than a term, the source is
expected and not yet complete, and the chunk index equals the next index
recorded for that source. A deterministic term is accepted instead when the
slot is open or collecting, tenant and generation match, and it is the next
chunk of the term granted for that bag, from the granted source. Any other
chunk is dropped and counted on ``mg_regs_stale_drop``. Accepting chunk
``dim/16 - 1`` completes the source.

The channel port must forward the chunks of one rank slot in ascending
order, which holds because reading chunk ``dim/16 - 1`` frees the rank slot.
One 4-bit counter per slot and source then rejects a repeated chunk as well
as a stale one.

Add pipeline
------------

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

The first partial of a chunk is added to -0.0 rather than written directly,
so a NaN becomes 0x7FC00000 and both cases share one path.

Updates of one chunk address form one FP32 chain in acceptance order. The sum
of the previous update is forwarded rather than waiting for its bank write.
For a chunk accepted ``d`` cycles after an older chunk of the same address:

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

The forward selects are registered one-hot in s1 and s2 from compares with
the four s5 addresses, so only a five-input mux per lane reaches the data
path. The pipeline never stalls, so these distances hold in every cycle.

* Updates of one address are at least three cycles apart, so at most one
  older update is in s6 when a younger chunk looks.
* A first update selects -0.0 over every forward, so a sum left in the adder
  by the slot's previous bag is never added into the new bag. The address
  check is on slot and chunk, so such an old update still lands first.
* A flagged or dropped chunk never enters s2 and is never a forward source.
* The writer takes no forward. It waits while its address is held in s1 to
  s5, and a sum in s6 reaches it through the entry.
* Two chunks of one address offered in one cycle meet on one bank, and the
  bank check lets one lane go.

Writer
------

The writer takes one job at a time, a finished slot or a completion entry. A
vector of ``dim/16`` beats goes out as one INCR burst with full strobes, or
as two bursts if it crosses a 4 KiB boundary. Beats are read from the banks
at one per cycle through 16 ``cnmp_fp32_div_len`` dividers into a 16-beat W
buffer, and a beat is read only when the buffer has room. MEAN divides by the
bag length, SUM and WSUM by one, and an empty bag by zero, which gives +0.0.
The slot is freed in the cycle after its last beat is read.

Every write uses ID 0, so responses return in issue order. A bag counts as
written when every B of its bursts is OKAY, otherwise it is aborted with
``CAUSE_AXI_WR`` and logged.

Aborts
------

The abort sequencer takes one slot at a time. It sends ``mg_cp_abort`` with
the unread sources (expected and not complete), waits for ``cp_mg_abort_ack``
from every channel that holds one, then frees the slot, logs the cause on
``mg_regs_err`` and counts the bag as aborted. With no unread source the slot
is freed at once. In a collecting slot the writer pick wins over an abort of
the same cycle, so a timeout report that meets the last chunk is dropped as
stale and the bag is counted once.

An abort is decided against chunks in the order they reach s1, which can
differ from the order of the port handshakes because chunks wait in the
buffers for different times. A source whose last chunk was handed over
shortly before a timeout report, or near a flagged chunk of the same bag, can
therefore count as read or unread. A teardown aborts every collecting slot of
the tenant with ``CAUSE_TEARDOWN``, and open slots wait for the splitter's
abort-marked bag end.

Completions
-----------

Each tenant has two descriptor trackers, chosen by ``desc_slot``, holding the
``sp_mg_desc`` record and counts of finished, written and aborted bags. A
tenant's descriptors complete in record order. The head descriptor is posted
once its record is in, its finished count equals ``bags`` and the ring is not
full (``CQ_TAIL - CQ_HEAD`` below ``2^CQ_LOG2``). A round-robin pick over
tenants hands the entry to the writer. It goes to
``CQ_BASE + 64 * (CQ_TAIL mod 2^CQ_LOG2)`` with ``phase`` the inverse of
``CQ_TAIL`` bit ``CQ_LOG2``. ``CQ_TAIL`` and ``mg_regs_cpl_valid`` advance
when its B arrives, with at most one entry per tenant in flight. A full ring
holds back only its own tenant.

``bags_aborted`` is the record's ``total`` less the bags written, so a bag
never dispatched counts as aborted. The status is that of the record for a
refusal or an AXI read error, otherwise "some bags aborted" when any bag was
not written. The first cause is the record's for a refusal or a read error,
else that of the first bag aborted, else the record's (``CAUSE_TEARDOWN`` for
a descriptor that a teardown ended early). The bags never dispatched are
reported on ``mg_regs_unsent_*`` with the record's cause, and the registers
add them to ``BAGS_ABORTED`` and the error count. A B error on an entry is
logged with ``CAUSE_AXI_WR`` and the entry still counts as posted.

Requirements on neighbours
--------------------------

* In default mode ``sp_mg_bag_end`` arrives before any chunk of the bag,
  because the rank cannot complete a slot before the bag's last packet,
  which the splitter queues with the bag end. A chunk that arrives first is
  dropped.
* A tenant has at most two descriptors between ``sp_mg_desc`` and their
  completion, as the host unit interfaces require.
* ``mg_regs_tenant_idle`` covers slots in use, write traffic and descriptor
  records, so a teardown is done only once every completion has posted.
* Every trace entry of a deterministic bag reaches ``sp_mg_trace`` after its
  ``sp_mg_bag_start`` and before its ``sp_mg_bag_end``. The splitter writes
  the trace in the cycle the rows go to the channel queues and sends no row
  in a bag-end cycle.

Deterministic mode
------------------

A deterministic bag is added in one FP32 chain in index order. The splitter
writes the destination and rank slot of every index to the tenant's order
trace, and the order unit follows it, with up to eight bags of a tenant
worked on side by side.

The trace (``cnmp_host_mg_trace``) is one ``cnmp_ram_1r1w`` of 2,048 words
of 80 bits, eight 10-bit entries per word and 1,024 entries per tenant.
Entries collect in a per-tenant stage word and only a full word is written,
so the RAM needs no write mask. One entry is read per cycle and returns in
the next cycle, from the stage word while the write position is in its word.
Positions are 11 bits, so a full trace is told from an empty one. A tenant's
bags are split one after the other, so only its youngest bag can be open.

Each tenant has eight bag contexts in a ring, filled in start order. A bag
that starts while the ring is full waits in the tenant's list (a linked list
over slot numbers) and enters in start order.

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

A context enters with ``pos`` at the ``limit`` of the newest context or, with
the ring empty, at the tenant's retired position. A bag end that arrives in
the cycle a bag enters is taken by the entering context directly. Every
context steps through its bag as follows:

#. With no entry, no read pending, no cancel and ``pos`` short of ``limit``
   it asks for a trace read. One read per cycle is picked over the 128
   contexts by round robin, registered and issued in the next cycle.
#. Each tenant offers one context that holds an entry, has no term granted
   and is not parked, by round robin over its eight. In the next cycle the
   entry's term count is looked up in the registered nonzero flags of
   ``cp_mg_terms``, and one tenant with a ready term is granted by round
   robin, at most one grant per cycle. An offered context whose count is zero
   is parked.
#. The next entry is read while the granted term's chunks come in. A term
   chunk belongs to the context of its tenant whose slot, ``out_dest`` and
   ``out_chunk`` match, and its last chunk ends the term.
#. A context that has ended, read up to ``limit`` and has nothing
   outstanding hands its slot to the writer (``det_slots_pop``), one pop per
   cycle over all contexts.
#. The ring head retires once popped, and the retired position moves to its
   ``limit``.

A parked context is woken when any nonzero flag of its entry's destination
rises. The rise is registered and a wake wins over a park, so no rise is
missed. The admission uses the tenant picked in the cycle before, which
cannot change in between because a tenant is not picked twice in a row and
only an admission lowers a list count.

A bag has at most one term granted and not yet received, so its terms reach
the adders in index order. A second term of one bag is never granted,
because two bags of one tenant on two ports could otherwise wait on each
other with no room at the ports to let one pass. Bags finish in any order. A
younger bag that finishes first pops and its slot is written and freed, but
its context stays in the ring until every older bag has retired, so trace
space is given back in order. Matching, ends and pops look only at contexts
that have not popped, and at most one such context holds a slot.

The oldest position of a tenant is the ``pos`` of its ring head, or that
head's ``limit`` once it has popped or been cancelled, or the retired
position with an empty ring. ``mg_sp_trace_full`` is raised while the write
position is 960 or more entries ahead of it. The 64 spare entries cover every
index between splitter selection and the trace write. A full trace cannot
hold the oldest bag, whose rows are ahead of every younger bag's in each
rank's FIFO, so it always finishes.

A flagged term or a timeout report aborts only its bag. While the bag is open
the slot records the cause and sends ``mg_sp_stop`` to the splitter, which
ends the bag at once with abort-marked ends. One in the cycle of the bag end
aborts the bag at that end with its own cause. The fence names every source
of the bag, and the channel port fences only rank slots whose tag still
matches. Each tenant samples the cancel flag of one context per cycle, so a
context sees a cancel within eight cycles, and the grant stage also checks
the cancel flag of the offered slot. A cancelled context drops its entry and
its granted term and pops with ``done`` clear once the bag has ended. The
slot is fenced only after the pop, so no grant goes to a fenced rank slot. As
the ring head, a cancelled bag's ``limit`` counts as the oldest position, so
its entries are skipped as they arrive and it does not hold the splitter.

Checks
------

``cnmp_host_merge_chk`` asserts that a slot is never started while owned or
freed while not owned, that the offered slot and generation are the ones
started, that no chunk is accepted twice, that no bank has two reads in one
cycle, that AW and W are stable while valid and not ready, that bursts stay
inside a 4 KiB page, and that no tenant holds more slots than its merge quota
or releases one it does not hold. It also asserts that no port offers a chunk
for 1,024 cycles without it being taken (``a_port_wait_bound``).

``a_no_lost_update`` checks the data at the adder input. The checker keeps
its own last sum of every address and its own first-update flags. When a lane
enters s3, its operand must be -0.0 for the first update of its address in
the bag, else the sum of the previous update (the s6 sum of the same cycle or
the checker's copy), and no older update of the address may be in s4 or s5.
Cover points count forwards at distance 3 and 4. The writer's read is checked
against every update between s1 and s5 (``a_writer_reads_final``).

``cnmp_host_mg_add_chk`` checks the write buffer against its own account of
the sums owed to each bank:

* every s6 sum is written to its bank once and in s6 order, unless a newer
  sum of the same word replaces it first (``a_wb_write_owed``);
* at most one sum per bank is owed after a cycle (``a_wb_no_overflow``), and
  the entry is valid exactly when one is (``a_wb_entry_owed``);
* every bank read returns in s2 the last s6 sum of its word, from the bank or
  the entry (``a_wb_read_newest``), for words written since reset.

``cnmp_host_mg_in_chk`` keeps its own queue of the chunks each port handed
over. It asserts that a port never hands a chunk to a full buffer, that the
buffer holds as many entries as the queue, that the oldest entry equals the
queue head with the bank of its address, that a picked chunk reaches its lane
in s1 unchanged, that a lane takes at most one port per cycle, and that ready
returns in the cycle after a pick.

``cnmp_host_mg_det_chk`` keeps its own copy of each tenant's trace and
follows every deterministic bag from its start position to its end position.
It asserts:

* every grant names the entry at its bag's next position, within the bag,
  with no term of the bag still open (``a_grant_in_bag``,
  ``a_grant_trace_order``);
* every term chunk taken in s1 is the next chunk of the term granted last for
  its slot, from that term's source (``a_term_chunk_in_order``);
* a bag popped as done is uncancelled with every entry granted and every
  chunk taken, and a bag popped as skipped was cancelled
  (``a_pop_done_complete``, ``a_pop_skip_cancelled``);
* the oldest position moves forward only and never past the write position
  (``a_trace_free_in_order``) or past an entry that an uncancelled bag has
  not read, allowing the one entry a context holds (``a_trace_free_kept``);
* the write position is never more than 1,024 entries ahead of the oldest
  position, a trace write names a tenant with an open deterministic bag, and
  a tenant's bag starts only after its previous one ended;
* at most one grant per cycle, no grant for a context whose term is still
  outstanding, and no two unpopped contexts hold one slot;
* every registered pick still holds where it is used
  (``a_admit_pick_holds``, ``a_read_issue_pending``, ``a_pop_pick_held``,
  ``a_offer_entry_current``);
* a parked context holds an entry whose term flag is clear or has a rise of
  its destination due (``a_parked_not_ready``);
* a granted term brings a chunk within 8,192 cycles of its grant or of its
  previous chunk.

Limits
------

* Updates of one chunk address are at least three cycles apart, the adder's
  latency.
* The lane priority rotates, so two chunks of one address that arrive in one
  cycle are added in either order, as default mode allows.
* A deterministic bag has one term in flight, so a single bag runs at one
  term per grant, read and add round trip.
* A lane loses a cycle when each of its three ports holds a chunk whose bank
  an earlier lane took, whose bank is held back or claimed by the writer, or
  whose address is in s1 or s2. A second entry per bank would remove most
  hold-backs at 8 Kbit of flops more.
* The port buffers (24 entries of ``host_chunk_t``, about 15.5 Kbit of
  flops) add a cycle between a port's handshake and s1, which every term of a
  deterministic bag pays once.
