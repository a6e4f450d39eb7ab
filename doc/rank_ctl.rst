Rank engine control units
=========================

Mailbox, decoder, scheduler and slots
-------------------------------------

``cnmp_rank_mailbox`` keeps the per-tenant instruction FIFOs in one shared
RAM and contains the decoder (``cnmp_rank_decoder``), which turns the head
packet of a picked tenant into rows. ``cnmp_rank_sched`` picks the tenant of
every row by deficit round robin, and ``cnmp_rank_slots`` holds the state of
the 32 bag slots. Besides the rank unit interfaces, the configuration and
``ctl_rank_pkt_wr_*``, they share the signals listed at the end.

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

A packet is registered and handled in the next cycle. An instruction packet
is accepted when all of these hold:

* ``count`` is at most 16 (8 when weighted), and ``count`` 0 has ``last``.
* A ``first`` packet finds its slot free and its tenant under
  ``slot_quota``. Any other packet finds the slot open for its tenant and not
  closed by a ``last`` packet.
* The tenant's FIFO has room.

A dropped packet counts one protocol error (``mbx_regs_proto_err_*``,
registered) and one credit. A packet for an open but aborted slot is dropped
and credited without an error, and its ``last`` closes the bag. An accepted
``first`` packet opens the slot. A deterministic packet with ``first``,
``last`` and ``count`` 0 is an empty bag, credited at once and neither queued
nor opening its slot, because the host may send the slot's next bag at once.

The FIFOs share one ``cnmp_ram_1r1w`` of 128 entries, and tenant ``t`` owns
entries ``mbx_base`` to ``mbx_base + mbx_depth - 1``. An empty FIFO restarts
at its base, so a region moved while idle takes effect.
Beside each RAM entry a 21-bit flop entry holds slot, count, ``last``, row
cost (``row_bursts``, 1 for 0 and for 17 to 31) and term size (``dim/16``, 1
for 0).

Each tenant keeps copies of its first three entries (head, next, third),
loaded by one rule:

* Without a pop, the copy whose place equals the count takes the packet in
  the input register.
* On a pop, head takes next, or the input register when one packet was
  queued. Next takes third, or the input register when two were queued.
  Third takes the flop entry three places after the head, or the input
  register when three were queued.

A copy is loaded whether or not the packet is accepted, and one beyond the
count is never used. Only the third copy reads the flop entries, through a
fetch pointer kept three places after the head.

The count compares (0, 1, 2, 3, nonzero, two or more) are flops loaded from
the next count. The first four select the copies and the head flag
candidates. The last two feed only the scheduler flags, so those flags do not
wait for the buffering of the wide selects.

Credits count modulo 256 every packet that leaves a FIFO (popped, discarded
or flushed) or is dropped. A flush adds the whole count, a pop in its cycle
adds nothing, and it clears the queued counts of the tenant's slots.

.. list-table::
   :header-rows: 1

   * - Control packet
     - Action in the cycle it is handled
   * - Register write, read
     - ``mbx_regs_wr_valid`` or ``mbx_regs_rd_valid`` with
       ``mbx_regs_addr`` and ``mbx_regs_wdata``
   * - Abort slot
     - the slot is marked aborted if open for the packet's tenant
   * - Abort tenant
     - the tenant's FIFO is flushed, its open slots marked aborted and closed
   * - Reset rank
     - ``mbx_res_epoch`` takes the epoch (0 out of reset), every FIFO is
       flushed, every open slot marked aborted and closed

Decoder
~~~~~~~

A pick of tenant ``t`` made in cycle ``c`` is carried out in ``c + 1``, when
the decoder reads the RAM entry at ``t``'s head. In ``c + 2`` the row is built
from the header and entry ``row_idx[t]`` into a 4-entry row FIFO that drives
``mbx_ag_row_*``. The pick of a packet's last row pops it at once, so there is
no bubble between packets. A pick needs room in the row FIFO for the read
stage, the pick carried out and itself (``mbx_sched_room``).

``copy`` is a per-slot row count modulo 4, cleared when the slot opens.
``end_mark`` is set on the last entry of a ``last`` packet. An end-only packet
gives one row with ``marker`` and ``end_mark``, costing 0 read queue entries
and 1 return buffer entry.

Pick in flight
~~~~~~~~~~~~~~

The pick being carried out is the pick in flight. Its tenant's flags still
describe the head before it, so for that tenant the scheduler uses
``mbx_sched_ready_after`` and ``mbx_sched_cost_after`` (a row is left after
one more, and its cost). For a dropped pick in flight the mailbox asserts
``mbx_sched_cancel``, and the pick is not charged to the credit counts. Its deficit charge is given back only
while the tenant offers no row, so the tenant is new when it next becomes
backlogged.

The decoder keeps five flags per tenant:

* ``head_aborted``, the head's slot is aborted;
* ``head_fits``, the head's term fits in its ring;
* ``head_fits2``, it fits twice (``used + 2 * dim/16 <= 64``);
* ``next_aborted``, the next entry's slot is aborted;
* ``next_fits``, the next entry fits once the head's term is placed.

Ready after needs a nonzero count, so a tenant flushed in the last cycle is
never ready after. If the head row is not its packet's last, ready after is
``!head_aborted && head_fits2`` at the head's cost. If it is the last, ready
after needs two or more packets queued, ``!next_aborted`` and ``next_fits``,
at the next entry's cost.

A term takes its place in the cycle its pick is carried out, and a second
pick of the tenant in that cycle is offered only through ``head_fits2`` or
``next_fits``, so no ring passes 64 halves. Other cases:

* An end-only packet's pick pops it, and its tenant is ready after only
  through the next entry.
* An abort marker is offered ahead of the FIFO. The marker register loads a
  due marker only while none is on offer and holds it until its pick is
  carried out. A loaded marker is new for exactly one cycle. The pick in
  flight is a marker pick exactly when its tenant's marker is on offer and
  not new. Ready after for such a tenant is the marker if new, else the FIFO
  head with its ordinary flags.
* Discards are decided from flops, one per cycle, never for the tenant of the
  pick in flight.
* A pick in flight whose FIFO was flushed in the pick cycle is dropped (no
  RAM read, pop, row, term place or copy count). A marker pick is never
  dropped, because a flush leaves an aborted slot active until its marker is
  through.

A backlogged set gives one row per cycle, and one tenant is picked back to
back while it has two rows queued (in one packet or across two).

Head flags
~~~~~~~~~~

Each flag is computed one cycle ahead. Every tenant looks up the slot state,
the aborts of the cycle and the ring count (less the term given back) for its
three copies and the input register, for both outcomes (head kept, or popped
by a pick or a discard). A row pick adds its term to its head's ring in both,
and the pop selects one at the end of the cycle.

A slot named by a queued packet changes only by an abort, since it cannot
open and is freed only with none of its packets queued. A first packet finds
its slot opening, with ``det`` from its header and an empty ring. The flags
therefore equal a lookup of the slot table and rings in the cycle they are
used. The marker flag is loaded only if the slot is still active and aborted
in the next cycle.

Aborts
~~~~~~

The head of an aborted slot is not offered but discarded, one packet per
cycle over all tenants. A head picked before its abort was seen still gives
its row.

Every aborted bag gets exactly one abort marker (``marker``, ``end_mark``,
``abort_bag`` and ``abort_end``), so that its slot completes only after its
reads drain. A per-slot flag records the marker's pick and clears when the
slot opens. The marker waits until the bag is closed, by its ``last`` packet
or at once by abort tenant and reset rank, and none of its packets is
queued. It costs 1 return buffer entry and is offered only while its slot is
active and aborted. A last chunk read decided in the cycle of the abort frees
the slot two cycles later, and the marker is then dropped.

The address generator reports the marker on ``ag_res_abort_end_*``, and the
result unit frees the slot once the reduction completes it. A bag whose last
packet carries ``abort_bag`` completes flagged with ``CAUSE_ABORT``, but only
``abort_end`` frees a slot without a read.

Term places
~~~~~~~~~~~

A deterministic slot keeps its terms in a ring of 64 halves of 16 FP32. A
deterministic head row that is not end-only is offered only if
``used + dim/16 <= 64``, and its pick adds ``dim/16``. Each
``rd_sched_term_free`` pulse gives back its slot's term size, and the count
clears at open. Refused rows take a place, end-only packets and markers none.
A tenant waiting only for a place is not backlogged. It loses its saved
deficit and comes back new once the host has read a term.

Scheduler
~~~~~~~~~

A row costs its ``rb_cost`` (1 for a marker), and a tenant's quantum is
``2 * weight`` (weight 0 counts as 1). A turn adds the quantum, and the tenant
is picked while its deficit covers its head row. A tenant without a head row
loses its saving but keeps its debt.

The candidates are the turn holder and the next holder, found a cycle ahead
by two 16-bit priority encoders. A turn can end and the next pick in one
cycle, and turn changes are at least two cycles apart.

A tenant whose head becomes ready with a deficit of -16 or more is new. New
tenants go ahead of the round, oldest first by a 16 x 16 age matrix, and each
takes one row on credit with no quantum, in an early turn (the round position
stays) or out of turn. The debt is repaid from later quanta, or while idle by
one quantum (up to zero) each time an ordinary turn change passes it. A
tenant deeper in debt waits for its place, so one that refills often is never
more than two rows ahead of its share. The age matrix is written from the new
marks before the pick of the cycle. Its bits for a tenant that is not new are
never read and are rewritten when it becomes new.

While the next holder is new and the turn ordinary, the holder's row must
leave room for the new tenant's row. When the holder's row does not fit and
the new row does, the new row is picked without a turn change, so the
newcomer waits for one row to drain, not for the holder's turn (45 x 27 =
1,215 cycles on one bank). An early turn is never overtaken, or a run of new
tenants could hold back a large row for good.

A tenant whose head is an end-only or abort marker is new unless it holds the
turn. Its marker is not charged and goes out of turn at once, ahead of a
fitting holder and an early turn, because the host may reuse a deterministic
slot once its last term is read.

A row fits when each read queue count (48) covers its ``rq_cost`` plus one
entry for every other backlogged tenant holding none there, and the return
buffer count (128) its ``rb_cost`` plus one for every other backlogged
tenant. The holder keeps its turn while its row does not fit, so shares follow
the weights when the queues are the bottleneck. Entries come back on
``ds_sched_rq_free``, ``rr_sched_rb_free`` and ``ag_sched_ret``. Holdings are
counted per tenant and read queue from the allocations (``ag_rr_alloc_*``
with ``rr_ag_free_idx``) and departures (``ds_rr_rd_*``, ``ds_rr_discard_*``),
and the reserves are registered, a cycle behind.

Charge in flight
~~~~~~~~~~~~~~~~

A pick of cycle ``c`` is charged to the stored counts (``rq_free_q``,
``rb_free_q``) and ``deficit_q`` at the end of ``c + 1`` from the pick
register, unless it is dropped. Every decision of ``c + 1`` uses the charged
values, built from flops:

* ``rq_free = rq_free_q`` less the ``rq_cost`` in flight, for each queue;
* ``rb_free = rb_free_q`` less the ``rb_cost`` in flight;
* ``deficit[t] = deficit_q[t] - pick_charge_q`` for the tenant in flight.

They equal what charging each pick in its own cycle would store, so the
decisions are those of that scheme in every cycle, while no flag reaches a
count or deficit through a pick and a subtract. No latency or bound changes.

The effective values have no cancel term, also in the cycle of a drop. The
next stored count is the effective count plus the returns of the cycle plus
the cost of a pick in flight that is dropped, which equals the stored count
plus the returns. The deficit of a tenant that offers no row follows the same
rule before the idle clamp and repay: the charge of a dropped pick is added
back to the effective deficit. A tenant that offers a row in the cycle of the
drop keeps its effective deficit, with the dropped charge still taken.

First-burst bound
~~~~~~~~~~~~~~~~~

A tenant that becomes new while 15 others stay backlogged (none of them new)
is bounded as follows at the default timing set. Its first burst is marked in its read
queue, so it does not wait behind older misses of its bank.

.. list-table::
   :header-rows: 1

   * - Step
     - Worst case
     - Cycles
   * - packet to next candidate
     - input register, FIFO push, new mark, next holder from flops
     - 4
   * - room for the row
     - ``rq_cost + 14`` entries of one read queue drain, each burst a miss on
       one bank ((16 + 14) x 27)
     - 810
   * - pick to read queue
     - pick register, decoder, four address generator stages, splitter
     - 9
   * - marked burst to RD
     - earlier hits (47 x 3), PRE, tRP, ACT within tFAW, tRCD, select and
       issue (141 + 9 + 10 + 9 + 2)
     - 171
   * - total
     -
     - 994

The return buffer drains at least one entry every four cycles (INT4) and
keeps one entry for every other backlogged tenant, the turn holder included,
so its ``rb_cost + 15`` entries take at most 124 cycles and never set the
bound. Each tenant that became new earlier adds one row ahead.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Picks per cycle
     - at most 1
   * - Pick to row on ``mbx_ag_row``
     - 3 cycles
   * - Longest turn
     - 45 bursts (quantum 30, carry 15)
   * - Charged deficit range
     - -32 to 45 (7-bit signed)
   * - Bursts of others before a new tenant's first pick
     - one turn, the row picked as its arrival is seen, and one row of each
       tenant new before it

Slot table
~~~~~~~~~~

``cnmp_rank_slots`` holds ``slot_state_t`` per slot and the open count per
tenant. A slot opens on ``mbx_slots_open_valid`` and frees on
``res_slots_free_valid``, which clears ``aborted``. The open count drives
``slots_mbx_quota_ok`` and, with ``mbx_slots_fifo_empty``,
``slots_res_tenant_idle``. ``slots_rd_open_*`` follows the open by a cycle. A
slot shows free in ``slots_res_free`` only when inactive and not opening, and
the FIFO empty flags count a push of the cycle, so a status read in the open
cycle sees the slot taken.

Checkers
~~~~~~~~

* Mailbox: no FIFO overflow or underflow, counts step by pushes and pops and
  equal their compares, head pointers stay in region, copies equal their flop
  entries and the fetch pointer stays three places ahead. Slots of queued
  packets and used copies are active now and next cycle and not opening. Each
  pick in flight has one outcome (row, marker, or a drop after a flush in the
  pick cycle).
* Decoder: the five flags, the marker on offer and ``mbx_sched_ready`` equal
  a lookup. A pick carried out was offered at its cost, a deterministic row
  finds its place, no ring passes 64 halves, and an offered marker is held
  with its slot active and aborted.
* Scheduler: each pick is offered, has room and fits the charged counts, at
  most one of the three picks is made, counts stay within capacity, a drop
  has a pick in flight, and charged deficits stay in their range. Stored
  values exceed the charged ones by exactly the charge in flight (0 to 16).
  A shadow deficit per tenant applies the deficit rules of this section with
  the charge taken in the pick cycle, from the turn decisions, picks and
  drops of the scheduler, and every effective deficit must equal its shadow
  in every cycle.
* Slot table: each open count equals the tenant's active slots within its
  quota, and an active or opening slot never shows free.
* The row stream holds while valid and not ready.

Verification
~~~~~~~~~~~~

The scheduler testbench (``dv/unit/rank_sched``) models the tenants, address
generator, read queues and reduction. Every test also checks that no pick
lacks a row or room and that no reserve passes a capacity.

.. list-table::
   :header-rows: 1

   * - Test
     - Check
   * - ``rank_sched_fair``
     - weights 1:2:4:8 on 4-burst rows, queues slower than the stream, every
       share within 0.03 of its weight share in every 65,536-cycle window
       (sampled every 1,024 cycles)
   * - ``rank_sched_fair_mixed``
     - the same on rows of 1, 3, 8 and 16 bursts
   * - ``rank_sched_first_pick``
     - 15 tenants at weight 15 backlogged and a sixteenth arriving 40 times,
       first pick within 1,500 cycles and after at most 30 plus twice the row
       cost bursts of others
   * - ``rank_sched_first_pick_int4``
     - the same with the return buffer freed every four cycles
   * - ``rank_sched_first_pick_slow``
     - 15 tenants of 1-burst rows, a newcomer of 4-burst rows, one read queue
       draining a burst every 27 cycles
   * - ``rank_sched_first_pick_refill``
     - the same, the others emptying for 2 to 40 cycles now and then
   * - ``rank_sched_first_pick_drop``
     - a weight-1 newcomer of 16-burst rows beside 15 at weight 15, first
       pick dropped and backlogged again 1 to 50 cycles later, the same bounds
   * - ``rank_sched_first_pick_drop_marker``
     - the same newcomer back new with one row of debt, its second row on
       credit dropped while two abort markers are loaded, and its next row
       picked within 1,500 cycles of being backlogged again
   * - ``rank_sched_rate``
     - one tenant of 1-burst rows picked in at least 95% of cycles
   * - ``rank_sched_rate_turns``
     - the same for 16 tenants at weight 1, a turn change every two picks

Signals between the three modules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``mbx_sched_ready``, ``mbx_sched_cost``
     - 16, 16 x ``row_cost_t``
     - mbx, sched
     - tenant has a row or marker at its head, and its cost
   * - ``mbx_sched_ready_after``, ``mbx_sched_cost_after``
     - 16, 16 x ``row_cost_t``
     - mbx, sched
     - the same after one more row
   * - ``mbx_sched_room``
     - 1
     - mbx, sched
     - the decoder can take a pick this cycle
   * - ``mbx_sched_cancel``
     - 1
     - mbx, sched
     - the pick in flight was dropped and is not charged
   * - ``sched_mbx_pick_valid``, ``sched_mbx_pick_tenant``
     - 1, 4
     - sched, mbx
     - registered pick of the last cycle, one row of this tenant
   * - ``slots_state``, ``slots_next_state``
     - 32 x ``slot_state_t`` each
     - slots, mbx
     - slot state, and its value in the next cycle (for the abort marker)
   * - ``slots_mbx_quota_ok``
     - 16
     - slots, mbx
     - tenant holds fewer open slots than its ``slot_quota``
   * - ``mbx_slots_open_valid``, ``_slot``, ``_state``
     - 1, 5, ``slot_state_t``
     - mbx, slots
     - a first packet was accepted, open the slot with these tags
   * - ``mbx_slots_abort_slot_valid``, ``_tenant_valid``, ``_all_valid``
     - 1 each
     - mbx, slots
     - abort the slot if open for the tenant, every slot of the tenant, or
       every open slot (reset rank)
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
     - tenant and subchannel of each allocation
   * - ``ds_rr_rd_*``, ``ds_rr_discard_*``
     - 2, 2 x 7 each
     - ds, sched
     - entry that left a read queue
