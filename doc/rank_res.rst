Rank result packer and registers
================================

The result packer (``cnmp_rank_result``) answers the read requests of the
packet port, and the register block (``cnmp_rank_regs``) holds the rank
configuration and the per-tenant error counters. Both sit in
``cnmp_rank_top``, which contains only the unit instances and the nets
between them.

Result pipeline
---------------

Every read request, status or chunk, takes the same pipeline, so responses
leave in request order with a fixed latency of 13 cycles, one per cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - s0
     - request on the port, snapshot pushed for a status read
   * - s1
     - slot lookup, readiness, range and last-chunk test, staging hit test
   * - s2
     - accumulator read, term pop and slot free seen by the reduction and slot
       table
   * - s5
     - accumulator data back, operand select, staging load
   * - s6 to s11
     - two levels of three-stage FP32 adders
   * - s12
     - response register loaded, visible in the next cycle

The status payload is captured in the request cycle and held in an 8-entry
snapshot queue until its response leaves, so a packet written in the same
cycle is not seen. A packet written in the cycle before is still in the
mailbox input register, so the slot table and the mailbox add the slot it
opens and the FIFO entry it takes to the snapshot's free and empty flags.
``slot_complete`` shows a default-mode slot from completion until its last
chunk is read, and a deterministic slot while it has terms.

The decision in s1 is the single point where per-slot state is read and
written, so back-to-back reads of one slot need no bypass. A slot whose last
chunk has been read is marked done until the slot table lowers ``active``, so
a repeated read gets an empty response.

Chunk reads
-----------

A chunk read of a default-mode slot returns a chunk only if the slot is
active, not aborted, complete and not yet freed, and the chunk is below
``dim/16``. Any other chunk read gets ``RSP_EMPTY`` with ``rank_id`` and
``rank_slot``. Reading chunk ``dim/16 - 1`` sends ``res_slots_free`` one cycle
after the decision.

The unit records the table of each slot from the row stream (``mbx_ag_row``
as the address generator accepts it) and takes ``dim`` from that table
descriptor. Every row of a bag, the end-only marker included, carries the
bag's table.

A table that is not valid when the chunk is read, or whose ``dim`` is 0,
gives the slot no length. Every chunk read of such a slot is taken as in
range and none as its last, and the response is flagged with the bag's first
cause, or ``CAUSE_OWNER`` when no row was refused, so the slot stays complete
until abort slot frees it.

Tags come from ``slots_state`` (tenant, merge slot, generation, mode),
``regs_cfg.rank_id``, the request (slot, chunk) and ``rd_res_error`` and
``rd_res_cause`` of the slot. A status read or an empty response carries only
the fields that the response header table lists for it.

Deterministic terms
-------------------

The reduction gives the ring position of the head term in
``rd_res_term_head``, read as copy (bits 5:4), word (bits 3:1) and half
(bit 0). Chunk ``c`` of the head term is at position ``head + c`` modulo 64,
so a term may wrap from copy 3 back to copy 0. The fold passes that half
through with the other copies at -0.0.

A chunk read returns a term only while the slot is active, not aborted and
has a term ready. Reading chunk ``dim/16 - 1`` pops the head term through
``res_rd_term_pop_*``, and if the slot is complete and this was its last
term, it also frees the slot. ``term_seq`` counts the pops of the slot since
it was opened.

A deterministic slot can also become complete after its last term has been
popped, when its last packet is end-only. Such a slot is freed without a read
once it is complete, no term is left and no pop of it is on its way to the
reduction. An empty deterministic bag never opens its slot.

Aborted slots
-------------

An aborted slot is freed without a read once its abort end marker has been
reduced. The address generator reports the marker's allocation on
``ag_res_abort_end_*``. A slot that completed before the abort still reads as
complete until that allocation reaches the reduction's count, so the unit
waits 3 cycles after the allocation before it trusts ``rd_res_complete``.
Frees without a read share the free port with chunk and term frees, which go
first, and are picked by a priority encoder over the slots.

The reduction applies a pop in the cycle it sees ``res_rd_term_pop_valid``,
so its head and count lag the decision by two cycles. The decision stage adds
the pop of the previous cycle back in, so a read of the next term can follow
at once, and the status snapshot subtracts the pops of the two latest
decisions from ``term_avail``. The bound checker asserts the lag.

Fold
----

Chunk ``c`` is half ``c mod 2`` of accumulator word ``c/2``. The fold
(``cnmp_rank_res_fold``) adds the 16 lanes of that half as ``(c0 + c1) +
(c2 + c3)`` with 48 instances of ``cnmp_fp32_add``. A copy that the bag did not
touch enters as -0.0, which gives exactly the result of skipping it, because
every NaN held in an accumulator is already canonical. A slot completed with
no copy touched uses +0.0 for every operand and reads as +0.0.

Staging
-------

Every accumulator read loads all four copies of the word into a staging
register, tagged with the slot and word. A chunk read that matches the tag
takes its data from staging in s5, so chunks ``2w`` and ``2w+1`` cost one
accumulator read. The tag is dropped when its slot stops being readable or
its last chunk is read. A term read leaves the tag invalid, because the
reduction may still be writing the other half of the word.

Registers
---------

``cnmp_rank_regs`` decodes the register map of the interface specification
from ``mbx_regs_*``. A write updates the addressed flops in the next cycle,
and a write to a read-only or unmapped address is dropped. A read finishes in
the cycle after ``mbx_regs_rd_valid``, when ``regs_res_rd_seq`` increments and
``regs_res_rd_addr`` and ``regs_res_rd_data`` take the register. Addresses
that are not a multiple of 4 are unmapped. The error counters are 32 bits and
wrap, and each kind has one adder shared by the 16 tenants, so a counter
changes two cycles after its event.

.. list-table::
   :header-rows: 1

   * - Counter
     - Event
     - Step
   * - ``ERR_ECC_CORR[t]``
     - ``rr_regs_ecc_corr_valid``
     - ``rr_regs_ecc_corr_count``
   * - ``ERR_ECC_UNCORR[t]``
     - ``rr_regs_ecc_uncorr_valid``
     - 1
   * - ``ERR_BOUNDS[t]``
     - ``ag_regs_bounds_err_valid``
     - 1
   * - ``ERR_PROTOCOL[t]``
     - ``mbx_regs_proto_err_valid``
     - 1

Checks
------

The bound checkers assert the following.

* Responses come in request order, each within 32 cycles of its request.
* No more than 8 reads are outstanding, and the status snapshot queue never
  overflows.
* A chunk response is given only for a slot that had a partial or a term to
  read when the request arrived.
* Accumulator data returns exactly 3 cycles after each read.
* A pop finds a term, and the reduction moves the head by ``dim/16`` halves
  in the cycle after it sees the pop.
* A slot free follows a chunk read of the same slot two cycles earlier, or
  is of an aborted or deterministic slot that was complete.
* A register read finishes in the next cycle, an unmapped read returns 0, and
  configuration changes only on a mapped write.
* Error counters change only after an event, and a corrected-ECC event adds
  its beat count.

No assertion here covers a table that is not valid. ``rank_invalid_table``
checks that rule against the reference model.
