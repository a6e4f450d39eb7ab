Rank engine control units
=========================

Mailbox, decoder, scheduler and slots
-------------------------------------

The front of the rank engine is three modules. ``cnmp_rank_mailbox`` takes
packets from the packet port, keeps the per-tenant instruction FIFOs in one
shared RAM and contains the decoder (``cnmp_rank_decoder``), which turns the
head packet of a picked tenant into rows. ``cnmp_rank_sched`` picks the tenant
of every row by deficit round robin. ``cnmp_rank_slots`` holds the state of
the 32 bag slots. ``cnmp_rank_top`` wires the three together with the
signals listed at the end of this section. Their other ports are exactly
those of the rank unit interfaces, plus ``clk``, ``rst_n``,
``regs_tenant_cfg``, ``regs_tables`` and ``ctl_rank_pkt_wr_*``.

.. code-block:: text

   ctl_rank_pkt_wr -> input reg -> checks -> packet RAM 128 x 640
                                    |   ^            | one read per row
                          open, abort   quota, state v
                                    v   |          decoder -> row FIFO -> mbx_ag_row
                                    slots            ^ pick   | ready, cost
                                                     sched <--+
                                                       ^ rq and rb credit returns

Write side
~~~~~~~~~~

A packet is registered on arrival and handled in the next cycle, so every
check sees the effects of the packet before it. An instruction packet is
accepted when all of these hold, and is otherwise dropped:

* ``count`` is at most 16 (8 when weighted), and a packet with ``count`` 0
  has ``last``.
* A ``first`` packet finds its slot free and its tenant under
  ``slot_quota``. A packet without ``first`` finds the slot open for its
  tenant and not yet closed by a ``last`` packet.
* The tenant's FIFO has room.

A dropped packet counts one protocol error for its tenant
(``mbx_regs_proto_err_*``, registered) and one credit. A packet for a slot
that is open but aborted is also dropped and credited, but it is not an
error, and its ``last`` closes the bag. An accepted ``first`` packet opens
the slot with the tags of its header.

An accepted deterministic packet with ``first``, ``last`` and ``count`` 0 is
an empty bag. It has no term to deliver, so it is credited at once and is
neither queued nor allowed to open its slot. The host may send the slot's next
bag right after it, and that bag must find the slot free.

The FIFOs share one ``cnmp_ram_1r1w`` of 128 entries of header and payload.
Tenant ``t`` owns entries ``mbx_base`` to ``mbx_base + mbx_depth - 1``, with
head, tail and count in flops. An empty FIFO restarts at its base, so a
region moved while the tenant is idle takes effect at the next packet. Beside
each RAM entry a 21-bit flop entry holds what the read side must know
without reading the RAM: slot, count, ``last``, the row cost
(``row_bursts`` of the table, 1 if the table has 0) and the term size
(``dim/16`` of the table, 1 if the table has 0). Each tenant also keeps
copies of its first three entries (head, next and third) in registers. The
copies are loaded by one rule:

* Without a pop, the copy whose place equals the count takes the packet in
  the input register.
* On a pop, head takes next, or the input register when one packet was
  queued. Next takes third, or the input register when two were queued.
  Third takes the flop entry three places after the head, or the input
  register when three were queued.

A copy is loaded from the input register whether or not the packet is
accepted, so that no copy waits for the arrival checks. A refused packet
leaves the count unchanged, and a copy beyond the count is never used. Only
the third copy is loaded from the 128 flop entries, through a pointer three
places after the head that each tenant keeps in a flop beside its head
pointer. It steps with every pop and restarts three places after the base
whenever the head does.

Credits count modulo 256 every packet that leaves a FIFO (popped, discarded
or flushed) and every packet dropped on arrival. A flush adds the whole count
at once. A pop in the cycle of a flush is already in that count, so it adds
nothing, and the flush also clears the per-slot counts of queued packets of
the tenant's slots.

Control packets act in the cycle they are handled.

.. list-table::
   :header-rows: 1

   * - Packet
     - Action
   * - Register write, register read
     - ``mbx_regs_wr_valid`` or ``mbx_regs_rd_valid`` with
       ``mbx_regs_addr`` and ``mbx_regs_wdata`` from the header
   * - Abort slot
     - the slot table marks the slot aborted if it is open for the
       packet's tenant, otherwise nothing happens
   * - Abort tenant
     - the tenant's FIFO is flushed, every open slot of the tenant is
       marked aborted and closed
   * - Reset rank
     - ``mbx_res_epoch`` takes the packet's epoch (0 out of reset), every
       FIFO is flushed, every open slot is marked aborted and closed

Decoder
~~~~~~~

The decoder reads the RAM once per row. The scheduler's pick is registered,
and a pick of tenant ``t`` made in one cycle is carried out by the decoder
in the next (see Pick register below). In that cycle the decoder reads the
entry at ``t``'s head, and in the cycle after it the row is built from the
header and entry ``row_idx[t]`` of the payload and written to a 4-entry row
FIFO that drives ``mbx_ag_row_*``. Because the head copy and the row index
are in flops, the pick of the last row of a packet pops it in the cycle it
is carried out, and the next pick of the same tenant reads the following
packet. There is therefore no bubble at packet boundaries and no prefetch
buffer is needed. A pick is allowed only while the row FIFO has room for the
row in the read stage, the pick being carried out and the new one
(``mbx_sched_room``), so the FIFO never refuses a row.

Row fields follow the packet. ``copy`` is a per-slot row count modulo 4,
cleared when the slot opens. ``end_mark`` is set on the last entry of a
``last`` packet. An end-only packet gives one row with ``marker`` and
``end_mark`` set, at a cost of 0 read queue entries and 1 return buffer
entry.

Pick register
~~~~~~~~~~~~~

The scheduler registers its pick (``sched_mbx_pick_valid`` and
``sched_mbx_pick_tenant`` come from flops), and the decoder and the FIFOs act
on it in the next cycle. Nothing that the decoder or the FIFOs update from a
pick feeds the pick of the cycle in which they update it. With the pick
decided late and acted on in the same cycle, the path ran from the FIFO
counts through the decoder, the scheduler and back into the decoder's copy,
marker and slot registers, which is about 42 logic levels and does not meet
the 1,876 ps clock.

The pick being carried out is called the pick in flight. In the cycle after
a pick, the flags that the scheduler sees for the picked tenant still
describe its head before that pick. The scheduler therefore accounts for the
pick in flight itself:

* Everything the scheduler owns is charged at the pick, as before. The deficit
  takes the row's ``rb_cost``, both read queue counts take ``rq_cost`` and the
  return buffer count takes ``rb_cost`` in the pick cycle.
* For the tenant of the pick in flight, the scheduler uses
  ``mbx_sched_ready_after`` and ``mbx_sched_cost_after`` in place of
  ``mbx_sched_ready`` and ``mbx_sched_cost``. These say whether the tenant
  still has a row after one more row is taken from its head, and what that
  row costs. Every other tenant uses the ordinary flags.
* If the pick in flight is dropped (see below), the mailbox asserts
  ``mbx_sched_cancel`` in the cycle it is carried out, and the scheduler gives
  the pick's ``rq_cost`` and ``rb_cost`` back in that cycle. The deficit
  charge of the pick is given back too, but only while the tenant has no row
  to offer (as after a flush), so the deficit ends between its old value and
  zero. A tenant that lost a row on credit this way is therefore new again
  when it next becomes backlogged.

The "after one more row" flags are a few gates from flops. The decoder keeps
five registered flags per tenant, all computed one cycle ahead in the same
way as the head flags (see Head flags):

* ``head_aborted``, the slot of the head is aborted;
* ``head_fits``, the head's term fits in its ring once;
* ``head_fits2``, the head's term fits twice (``used + 2 * dim/16 <= 64``);
* ``next_aborted``, the slot of the entry after the head is aborted;
* ``next_fits``, the entry after the head fits in its ring once the head's
  term has been placed, when both are in one deterministic slot.

For a FIFO row, ``mbx_sched_ready_after`` is then as follows. Both cases need
a nonzero FIFO count, so a tenant whose FIFO was flushed in the last cycle is
never ready after. If the head row is not the last row of its packet, the
head stays, and the tenant is ready after when the head is not aborted and
``head_fits2`` holds. If it is the last
row, the head pops, and the tenant is ready after when at least two packets
are queued, ``next_aborted`` is clear and ``next_fits`` holds. The cost after
is the head's cost in the first case and the cost of the entry after the head
in the second. A packet that has not yet been queued never counts, so a tenant
with a single one-row packet queued is not ready after.

To keep ``next_aborted`` and ``next_fits`` free of the 128-entry lookup, the
flags of the next entry are computed from the value that the next copy takes
(the third copy, or the packet in the input register), as described under
Write side. The lookup feeds only the third copy.

Term places are taken at the pick. The ring count of the slot takes the
term in the cycle the pick is carried out, but a second pick of the same
tenant in that cycle is offered only through ``head_fits2`` or ``next_fits``,
which count the term of the pick in flight. Two tenants never share a slot,
so a pick of one tenant never changes the ring of another tenant's head. The
ring of a slot therefore never passes 64 halves. End-only packets and abort
markers take no place, as before.

The other cases follow the same rule:

* An end-only packet is a FIFO row whose only row is its last. Its pick pops
  it, and the tenant is ready after only through the entry after it.
* An abort marker is offered ahead of the FIFO. The marker register loads a
  due marker only while no marker is on offer, and it holds the marker until
  its pick has been carried out, so that the decoder sees in the next cycle
  the same marker that the scheduler picked. A marker is flagged as new in
  the cycle after it is loaded. The decoder treats the pick in
  flight as a marker pick exactly when the marker of its own tenant is on
  offer and not new, which is when that marker was already on offer in the
  cycle the pick was made. For the tenant of a pick in flight that holds a
  marker, ready after is the marker itself if the marker is new, and
  otherwise the FIFO head with its ordinary flags.
* A discarded head is not a pick. Discards are decided from flops and carried
  out in the same cycle, one per cycle, and never for the tenant of the pick
  in flight, so a pick and a discard never pop one FIFO in the same cycle.
  A head that the scheduler picked before its abort was seen still gives its
  row, as before.
* A pick in flight whose tenant's FIFO was flushed in the pick cycle (abort
  tenant, reset rank) finds no packet. It is dropped: no RAM read, no pop,
  no row, no term place and no copy count. Its credits come back through
  ``mbx_sched_cancel``. The packet was counted into the tenant's credits by
  the flush. A marker pick is never dropped, because a flush leaves an
  aborted slot active until its marker is through.

The latency from a pick to its row on ``mbx_ag_row`` grows from 2 to 3
cycles. A packet therefore reaches the read queue one cycle later than
before, and the first-burst bound below takes one cycle more. The rate of
picks is unchanged: one row per cycle from a backlogged set, and back to back
for one tenant while it has two rows queued (two rows of one packet, or the
last row of one packet and a next packet).

Head flags
~~~~~~~~~~

The scheduler picks from flags in flops. For every tenant the decoder keeps
the five flags listed above and the one-hot tenant of the abort marker on
offer. ``mbx_sched_ready``, ``mbx_sched_cost`` and their "after" forms are a
few gates from these flags, the FIFO counts, the row index and the head
copies.

Each flag is computed one cycle ahead. Every tenant looks up the slot state,
the aborts of the cycle and the ring count (less the term given back in the
cycle) for its head, next and third copies and for the packet in the input
register, all from flops. The flags are then worked out for both outcomes of
the cycle:

* the head is kept, and the next head and next entry are the head and next
  copies (the input register for a copy beyond the count);
* the head is popped by a pick carried out or by a discard, and the next
  head and next entry are the next and third copies (the same rule).

A row pick of the tenant carried out in the cycle adds its term to the ring
of its head's slot in both outcomes. The tenant's pop selects the outcome at
the end of the cycle. The pick reaches the flags only through its own
tenant's pop and term place, and never through the mailbox's copy registers
or a lookup by a slot that the pick chose. With the flags taken from the
mailbox's next copies instead, the mailbox alone missed the clock by
589.5 ps on the path from the pick through the pop and the next copies into
a second slot and ring lookup. With the split it meets the clock by 109.2 ps
(``make synth-rank_mailbox SYNTH_RANK_UNITS=cnmp_rank_mailbox``).

A slot named by a queued packet can change in the cycle only by an abort. It
cannot open, and it is freed only once none of its packets is queued. This
rule is asserted in the mailbox checker. A first packet finds its slot
opening, with ``det`` from its own header, not aborted and with an empty ring.
The flags therefore need neither the arrival checks nor the open and free
terms of the slot table, and no flag depends on a lookup of the 128 flop
entries. The flags are exactly what a lookup of the slot table and the rings
would give in the cycle they are used.

A pick of one tenant never changes the slot or ring of another tenant's
head, because a slot is open for one tenant only and is freed only once its
bag is closed and none of its packets is queued. The marker flag is loaded
only if the slot of the due marker is still active and aborted in the next
cycle, which covers a slot freed in the cycle the marker becomes due. A read
or term free that was decided before the abort frees the slot by the cycle
after the marker first becomes due, where this check sees it, and no free is
decided for an aborted slot until its marker has been reduced. Once on
offer, the slot of a marker therefore stays active until the marker has been
reduced.

Aborts
~~~~~~

The head of a tenant whose slot is aborted is not offered to the scheduler.
It is discarded instead, one packet per cycle over all tenants, without a
pick and without credit being reserved. Rows picked before the abort still
leave in order.

An aborted bag must still end in the reduction so that the slot completes
only after its reads have drained. Every aborted bag therefore gets exactly
one abort marker from the decoder (``marker``, ``end_mark``, ``abort_bag``
and ``abort_end`` set), whether or not the bag's own end mark has already
left. A per-slot flag records that the marker was picked, separate from the
end mark, and is cleared when the slot opens. The marker waits until the bag
is closed and none of its packets is still queued. A bag is closed by its
``last`` packet (accepted or dropped on arrival), or at once by abort tenant
and reset rank. A per-slot count of queued packets keeps the marker behind
every packet of the bag, so no old packet can reach a later bag of the same
slot. The marker is offered to the scheduler as a head row of the slot's
tenant, ahead of its FIFO, and costs 1 return buffer entry.

A waiting marker is offered only while its slot is still active and aborted.
A last chunk read that is decided in the cycle the abort arrives frees the
slot two cycles later, and the marker of that slot is then dropped rather
than sent into a freed slot.

The address generator reports the marker's allocation on
``ag_res_abort_end_*``. The result unit frees the slot once the reduction
then reports it complete, since the host reads no chunk of an aborted slot.
A bag whose last packet carries ``abort_bag`` is not aborted by that packet.
Its end mark carries ``CAUSE_ABORT`` and the slot completes flagged, but only
``abort_end`` frees a slot without a read.

Term places
~~~~~~~~~~~

A deterministic slot keeps its terms in a ring of 64 halves of 16 FP32 in the
accumulators. The decoder counts, per slot, the halves taken by terms that
have been picked and not yet popped. A deterministic head row that is not
end-only is offered to the scheduler only if its term still fits
(``used + dim/16 <= 64``), and its pick adds ``dim/16``. Each
``rd_sched_term_free`` pulse from the reduction gives back the term size of
its slot, and the count clears when the slot opens. Refused rows take a
place, because the reduction still writes their flagged term. End-only
packets and abort markers take none. The reduction therefore never waits for
a place.

A tenant whose head row waits only for a place in its own slot is not
backlogged as far as the scheduler is concerned. It loses its saved deficit,
holds back no other tenant, and comes back as a newly backlogged tenant once
the host has read a term.

Scheduler
~~~~~~~~~

The scheduler runs deficit round robin over the tenants with a head row
(``mbx_sched_ready``). The cost of a row is its ``rb_cost`` in bursts (1 for
a marker) and a tenant's quantum is ``2 * weight`` (a weight of 0 counts as
1). A turn starts by adding the quantum to the tenant's deficit, and the
tenant is picked while its deficit covers its head row. A tenant that has no
head row loses what it has saved but keeps a debt (see below). The deficit
runs from -16 to 15 plus 30, so it is a 7-bit signed number.

Only two tenants are candidates in a cycle: the turn holder and the next
turn holder, which is found one cycle ahead from flops by two 16-bit
priority encoders over a rotated request vector. A pick is one of these two,
and a turn can end and the next one pick in the same cycle. After a turn
change the next turn holder is recomputed, so two turn changes are at least
two cycles apart.

A tenant whose head row becomes ready with at most one row of debt (a deficit
of -16 or more) is marked new. New tenants are served ahead of the round
order, oldest first, from a 16 x 16 age matrix of flops. Each takes exactly
one row on credit and adds no quantum, either in an early turn, which does not
move the round position, or out of turn (see below). The debt is repaid from
later quanta, in the tenant's own turns, or while it is idle by one quantum
(up to zero) each time an ordinary turn change passes over it. A tenant deeper
in debt waits for its place in the round. A tenant that empties and refills
often is therefore never more than two rows ahead of its share, and it cannot
hold back a tenant that stays backlogged. A weight-1 tenant with 8-burst rows
is picked as soon as it is new, not after four rounds.

While the next turn holder is a new tenant and the current turn is an
ordinary one, the holder's row must also leave room for the new tenant's row
in both read queues and the return buffer. In a cycle in which the holder's
row does not fit and the new tenant's row does, the new tenant's row is picked
instead, as candidate 1 and without a turn change. When the queues are the
bottleneck the newcomer therefore waits for its own row of entries to drain,
not for the rest of the holder's turn, which at one burst per row cycle
(every row on one bank) would be 45 x 27 = 1,215 cycles. An early turn is
never overtaken this way, because new tenants arriving one after another could
otherwise hold back a large row for good.

A tenant whose head is an end-only or abort marker is new as well, unless it
holds the turn, and its marker is not charged. A marker goes out of turn at
once, even ahead of a holder whose row fits and ahead of an early turn. A
deterministic slot is free only once its end-only marker is through, and the
host may reuse the slot as soon as it has read the last term, so the marker
must not wait for a turn.

A pick also needs credit. The scheduler counts free entries of both read
queues (48 each) and the return buffer (128). A row fits when each read queue
count is at least its cost plus one entry for every other backlogged tenant
that holds no entry in that queue, and the return buffer count is at least
its cost plus one entry for every other backlogged tenant. A pick takes
``rq_cost`` from both read queue counts and ``rb_cost`` from the return
buffer count. ``ds_sched_rq_free``, ``rr_sched_rb_free`` and
``ag_sched_ret`` give entries back.

To know who holds what, the scheduler keeps the tenant of every return entry
from its allocation (``ag_rr_alloc_*`` with ``rr_ag_free_idx``) and counts,
per tenant and read queue, the bursts allocated to that queue less those that
left it (``ds_rr_rd_*`` or ``ds_rr_discard_*``). The reserve counts are
registered, so they lag the holdings by a cycle.

The turn holder keeps its turn while its row does not fit, so that shares
follow the weights when the queues are the bottleneck. Only the out-of-turn
row of a new tenant can be picked meanwhile.

First-burst bound
~~~~~~~~~~~~~~~~~

A tenant that becomes new while the others stay backlogged (none of them new)
is bounded as follows, in cycles at the default timing set. Its first burst is
also marked in its read queue (see the DRAM scheduler notes), so it does not
wait behind the older misses of its bank.

.. list-table::
   :header-rows: 1

   * - Step
     - Worst case
     - Cycles
   * - packet to next candidate
     - input register, FIFO push, new mark, next turn holder from flops
     - 4
   * - room for the row
     - ``rq_cost + 14`` entries of one read queue drain, one per row cycle
       when every queued burst misses on one bank ((16 + 14) x 27)
     - 810
   * - pick to read queue
     - pick register, decoder, four address generator stages, splitter
     - 9
   * - marked burst to RD
     - hits to the open row that arrived before it (47 x 3), PRE, tRP,
       ACT within tFAW, tRCD, select and issue (141 + 9 + 10 + 9 + 2)
     - 171
   * - total
     -
     - 994

The return buffer drains at least one entry every four cycles (INT4). It
keeps one entry for every other backlogged tenant, the turn holder included,
so its ``rb_cost + 15`` entries take at most 124 cycles and never set the
bound.
Every tenant that became new before it adds one row ahead of it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Picks per cycle
     - at most 1
   * - Pick to row on ``mbx_ag_row``
     - 3 cycles
   * - Longest turn
     - 45 bursts (quantum 30, carried deficit 15)
   * - Deficit range
     - -32 (one row of debt and one row on credit) to 45
   * - Bursts of others before a new tenant's first pick
     - at most one turn plus the row picked while its arrival is seen, plus
       one row of every tenant that became new before it

Slot table
~~~~~~~~~~

``cnmp_rank_slots`` holds ``slot_state_t`` for each slot and the open count
of each tenant. A slot opens on ``mbx_slots_open_valid`` and frees on
``res_slots_free_valid``, which also clears ``aborted``. The open count
drives ``slots_mbx_quota_ok`` and, with ``mbx_slots_fifo_empty``,
``slots_res_tenant_idle``. ``slots_rd_open_*`` is a registered copy of the
open, one cycle after the slot state changes. A slot is free in
``slots_res_free`` when it is not active and is not being opened in this
cycle. The open is handled one cycle after the packet's write, so a status
read in that cycle must already see the slot taken, and the FIFO empty flags
count a push of that cycle for the same reason.

Checkers
~~~~~~~~

The bound checkers assert the following.

* Mailbox: no FIFO overflows or underflows, the count steps by pushes and
  pops, a head pointer stays in its region, the three copies equal the flop
  entries they stand for, and the fetch pointer stays three places after the
  head. The slot of every queued packet, and of every
  head and next copy within the count, is active in this cycle and the next
  and is not being opened. Every pick carried out finds its FIFO holding a
  packet or is dropped, a drop follows only a flush in the pick cycle, and
  each pick in flight has exactly one outcome (row, marker or drop).
* Decoder: the five registered flags of every tenant, the marker on offer
  and ``mbx_sched_ready`` equal a lookup of the slot table and the rings in
  each cycle. Every pick carried out was offered in its pick cycle (through
  the "after" flags for the tenant of the pick before it), and the row or
  marker it finds costs what was offered. A deterministic row finds a place
  for its term, and no ring passes 64 halves. An offered marker is held
  until its pick, and its slot stays active and aborted.
* Scheduler: every pick is of a tenant that is offered (with the "after"
  flags for the tenant of the pick in flight) while there is room, and it
  fits its credit. At most one of the three picks (holder, next holder, out
  of turn) is made, the credit counts never pass capacity, a drop is
  reported only for a pick in flight, and deficits stay bounded.
* Slot table: the open count of each tenant equals its active slots and
  never passes its quota, and an active slot or one being opened never shows
  free to a status read.
* The row stream holds while valid and not ready.

Verification
~~~~~~~~~~~~

The scheduler testbench (``dv/unit/rank_sched``) drives the scheduler from
a model of backlogged tenants and of the address generator, read queues and
reduction, and computes its expected figures from the rules above.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``rank_sched_fair``
     - weights 1:2:4:8 on 4-burst rows, queues slower than the stream, every
       tenant's burst share within 0.03 of its weight share in every
       65,536-cycle window (sampled every 1,024 cycles)
   * - ``rank_sched_fair_mixed``
     - the same on rows of 1, 3, 8 and 16 bursts
   * - ``rank_sched_first_pick``
     - 15 tenants at weight 15 backlogged and a sixteenth arriving 40
       times, first pick within 1,500 cycles and after at most 30 plus twice
       the row cost bursts of the others
   * - ``rank_sched_first_pick_int4``
     - the same with the return buffer freed once every four cycles
   * - ``rank_sched_first_pick_slow``
     - 15 tenants of one-burst rows and a newcomer of 4-burst rows, every
       burst in one read queue that drains one burst every 27 cycles
   * - ``rank_sched_first_pick_refill``
     - the same with the other tenants emptying for 2 to 40 cycles now and
       then, so that they come back new
   * - ``rank_sched_first_pick_drop``
     - a weight-1 newcomer of 16-burst rows next to 15 tenants at weight 15,
       whose first pick is dropped (``mbx_sched_cancel``) and which is
       backlogged again 1 to 50 cycles later, first pick within 1,500 cycles
       and the same burst bound
   * - ``rank_sched_rate``
     - one tenant of one-burst rows is picked in at least 95% of cycles
   * - ``rank_sched_rate_turns``
     - the same for 16 tenants at weight 1, with a turn change every two
       picks

Every test also checks that no pick is made without a row or room and that
the model's own count of reserved entries never passes a capacity.

Signals between the three modules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``mbx_sched_ready``
     - 16
     - mbx, sched
     - tenant has a row or marker at its head
   * - ``mbx_sched_cost``
     - 16 x ``row_cost_t``
     - mbx, sched
     - cost of that head row
   * - ``mbx_sched_ready_after``
     - 16
     - mbx, sched
     - tenant still has a row or marker after one more row from its head
   * - ``mbx_sched_cost_after``
     - 16 x ``row_cost_t``
     - mbx, sched
     - cost of that row
   * - ``mbx_sched_room``
     - 1
     - mbx, sched
     - the decoder can take a pick this cycle
   * - ``mbx_sched_cancel``
     - 1
     - mbx, sched
     - the pick in flight was dropped, give its credits back
   * - ``sched_mbx_pick_valid``, ``sched_mbx_pick_tenant``
     - 1, 4
     - sched, mbx
     - registered pick of the last cycle, one row of this tenant, costs
       already reserved
   * - ``slots_state``
     - 32 x ``slot_state_t``
     - slots, mbx
     - the same net as toward res and rd
   * - ``slots_next_state``
     - 32 x ``slot_state_t``
     - slots, mbx
     - the value ``slots_state`` takes in the next cycle, for the abort marker
   * - ``slots_mbx_quota_ok``
     - 16
     - slots, mbx
     - tenant holds fewer open slots than its ``slot_quota``
   * - ``mbx_slots_open_valid``, ``mbx_slots_open_slot``,
       ``mbx_slots_open_state``
     - 1, 5, ``slot_state_t``
     - mbx, slots
     - a first packet was accepted, open the slot with these tags
   * - ``mbx_slots_abort_slot_valid``
     - 1
     - mbx, slots
     - abort slot ``mbx_slots_abort_slot`` if open for
       ``mbx_slots_abort_tenant``
   * - ``mbx_slots_abort_tenant_valid``
     - 1
     - mbx, slots
     - abort every open slot of ``mbx_slots_abort_tenant``
   * - ``mbx_slots_abort_all_valid``
     - 1
     - mbx, slots
     - reset rank, abort every open slot
   * - ``mbx_slots_abort_slot``, ``mbx_slots_abort_tenant``
     - 5, 4
     - mbx, slots
     - arguments of the abort
   * - ``mbx_slots_fifo_empty``
     - 16
     - mbx, slots
     - same value as ``mbx_res_fifo_empty``
   * - ``rd_mbx_term_free_valid``, ``rd_mbx_term_free_slot``
     - 1, 5
     - rd, mbx
     - the ``rd_sched_term_free_*`` nets, one term place given back
   * - ``ag_rr_alloc_valid``, ``ag_rr_alloc_meta``, ``rr_ag_free_idx``
     - 1, ``rb_meta_t``, 7
     - ag and rr, sched
     - tenant and subchannel of each allocation, for the holdings
   * - ``ds_rr_rd_*``, ``ds_rr_discard_*``
     - 2, 2 x 7 each
     - ds, sched
     - entry that left a read queue, for the holdings
