Rank result packer and registers
================================

The result packer (``cnmp_rank_result``) answers the read requests of the
packet port, and the register block (``cnmp_rank_regs``) holds the rank
configuration and the per-tenant error counters.

Result pipeline
---------------

Every read request, status or chunk, takes the same pipeline, so responses
leave in request order with a fixed latency of 13 cycles.

========= ===================================================================
Stage     Work
========= ===================================================================
s0        request taken, status snapshot pushed
s1        slot lookup, readiness, range and last-chunk test, staging hit test
s2        accumulator read, term pop and slot free
s5        accumulator data back, operand select, staging load
s6 to s11 two levels of three-stage FP32 adders
s12       response register
========= ===================================================================

The status payload is captured in the request cycle and held in an 8-entry
snapshot queue, so a packet written in the same cycle is not seen. A packet
written in the cycle before is still in the mailbox input register, so the
slot table and the mailbox add the slot it opens and the FIFO entry it takes
to the snapshot. The s1 decision is the single point where per-slot state is
read and written. A slot whose last chunk has been read is marked done until
the slot table lowers ``active``, so a repeated read gets an empty response.

Chunk reads
-----------

A chunk read of a default-mode slot returns a chunk only if the slot is
active, not aborted, complete and not yet freed, and the chunk is below
``dim/16``. Any other chunk read gets ``RSP_EMPTY``. Reading chunk ``dim/16 -
1`` sends ``res_slots_free`` one cycle after the decision. The unit records
each slot's table from the row stream (``mbx_ag_row``) and takes ``dim`` from
that descriptor at read time. A table that is not valid, or of ``dim`` 0,
gives the slot no length, so every read of it is in range, none is its last,
and each is flagged with the bag's first cause or ``CAUSE_OWNER``.

Chunk ``c`` is half ``c mod 2`` of accumulator word ``c/2``. The fold
(``cnmp_rank_res_fold``) adds the 16 lanes of that half as ``(c0 + c1) + (c2 +
c3)`` with 48 instances of ``cnmp_fp32_add``. Word ``w`` of slot ``s``
arrives in bank order, and the s5 operand select takes copy ``c`` from
bank ``(c + w + s) mod 4``, with the rotation computed at s1. A copy that the
bag did not touch enters as -0.0, which gives exactly the result of skipping
it, because every NaN in an accumulator is already canonical. A slot completed with no
copy touched reads as +0.0. Every accumulator read loads all four copies of
the word into a staging register tagged with slot and word, so chunks ``2w``
and ``2w+1`` cost one accumulator read. The tag is dropped when its slot stops
being readable, when its last chunk is read, and on a term read.

Deterministic terms
-------------------

Chunk ``c`` of the head term is at ring position ``rd_res_term_head + c``
modulo 64, so a term may wrap from copy 3 back to copy 0, and the fold passes
that half through with the other copies at -0.0. The copy and word of the ring
position (bits 5 to 4 and 3 to 1) place it, so it is rotated like a sum. A
chunk read returns a term only while the slot is active, not aborted and has a
term ready. Reading chunk ``dim/16 - 1`` pops the head term and, if the slot
is complete and this was its last term, frees the slot. ``term_seq`` counts the
pops since the slot opened.

A deterministic slot whose last packet is end-only can complete after its last
term was popped. It is freed without a read once it is complete with no term
left and no pop on its way. The reduction's head and count lag the decision by
two cycles, so the decision adds the previous cycle's pop back in and the
status snapshot subtracts the pops of the two latest decisions from
``term_avail``.

An aborted slot is freed without a read once its abort end marker has been
reduced. The address generator reports the marker's allocation on
``ag_res_abort_end_*``, and the unit waits 3 cycles after it before it trusts
``rd_res_complete``, because a slot that completed before the abort reads as
complete until then. Frees without a read share the free port with chunk and
term frees, which go first.

Registers
---------

``cnmp_rank_regs`` decodes the register map of the interface specification from
``mbx_regs_*``. A write updates the addressed flops in the next cycle. A read
finishes in the cycle after ``mbx_regs_rd_valid``, when ``regs_res_rd_seq``
increments and ``regs_res_rd_addr`` and ``regs_res_rd_data`` take the
register. Addresses that are not a multiple of 4 are unmapped. The error
counters are 32 bits and wrap, and each kind has one adder shared by the 16
tenants, so a counter changes two cycles after its event.

===================== ============================ ==========================
Counter               Event                        Step
===================== ============================ ==========================
``ERR_ECC_CORR[t]``   ``rr_regs_ecc_corr_valid``   ``rr_regs_ecc_corr_count``
``ERR_ECC_UNCORR[t]`` ``rr_regs_ecc_uncorr_valid`` 1
``ERR_BOUNDS[t]``     ``ag_regs_bounds_err_valid`` 1
``ERR_PROTOCOL[t]``   ``mbx_regs_proto_err_valid`` 1
===================== ============================ ==========================

Checks
------

The bound checkers assert:

* responses in request order, each within 32 cycles;
* at most 8 reads outstanding, and no snapshot queue overflow;
* a chunk response only for a slot that had a partial or a term to read when
  the request arrived;
* accumulator data exactly 3 cycles after each read;
* a pop only with a term, and the head moved by ``dim/16`` halves in the next
  cycle;
* a slot free only two cycles after a chunk read of that slot, or for an
  aborted or deterministic slot that was complete;
* register reads done in the next cycle, 0 from unmapped addresses, and
  configuration changed only by a mapped write;
* error counters changed only after an event, by its count.

No assertion covers a table that is not valid. ``rank_invalid_table`` checks
that rule against the reference model.
