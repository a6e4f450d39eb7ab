Host merge reducer
==================

The merge (``cnmp_host_merge``) adds the partial chunks read from the ranks
into 256 slots of 1 KiB, writes each finished vector to host memory and posts
the completion entries. Its ports are given in the host unit interfaces, with
the AXI4 write channels of ``m_axi``.

======================= =======================================================================
Module                  Work
======================= =======================================================================
``cnmp_host_mg_in``     two-chunk buffer per port, pick of up to four chunks of different banks
``cnmp_host_mg_slots``  slot table: free list, event decode, hand-offs to the writer and aborts
``cnmp_host_mg_slot``   state, tag check and phase of one slot, in groups of 16
``cnmp_host_mg_add``    16 slot banks with their write buffer, four lanes of 16 FP32 adders
``cnmp_host_mg_writer`` result vectors and completion entries on AW, W and B, MEAN division
``cnmp_host_mg_abort``  abort of one bag at a time towards the channel ports
``cnmp_host_mg_cpl``    descriptor tracking and completion entries per tenant
``cnmp_host_mg_trace``  order trace RAM and its write and read positions
``cnmp_host_mg_det``    deterministic bag contexts and term grants
======================= =======================================================================

Slot memory
-----------

The slots live in 16 single-port banks of 256 x 512 bits, with chunk ``c`` of
slot ``s`` in word ``s`` of bank ``(s + c) mod 16``. Every bank has at most
one read per cycle, from a lane or the writer in s1. A one-entry write buffer
per bank holds an s6 sum that meets a read, and a read of that word takes the
entry. The pick holds back a read of a bank whose entry will be full while
another of its words is in s5, so that no write is lost.

Slot table
----------

``cnmp_host_mg_slots`` holds 16 groups (``cnmp_host_mg_slot_group``) of 16
slots (``cnmp_host_mg_slot``), all with equal parameters, so synthesis maps
one group and one slot. A slot keeps its phase, generation, bag record,
expected and completed sources, next chunk per source, a written bit per
chunk and the abort cause in flops, and checks the lanes and timeout reports
against its own tag. The table decodes slot indices into one-hot selects and
reads a lookup as the OR of the selected slot outputs, first within each
group. It also holds the free list, the arbiters and the tenant counters.

========== =============================================== =========================================
Phase      Entered on                                      Left on
========== =============================================== =========================================
idle       reset, or free with the generation incremented  ``sp_mg_bag_start``
open       bag start                                       ``sp_mg_bag_end``, to collecting, or to
                                                           abort with ``abort_bag``
collecting bag end                                         writer pick once every expected source is
                                                           complete (every term added if
                                                           deterministic), or abort
writing    writer pick                                     last chunk read out, then idle
abort      ``abort_bag``, flagged chunk, matching report,  abort pick, once the order unit has let
           teardown                                        go of a deterministic bag
fence      abort pick                                      every named channel port acknowledged,
                                                           then idle
========== =============================================== =========================================

The free list is a bitmap of idle slots with a round-robin pick, and one slot
with its generation is always offered on ``mg_sp_slot``, so the splitter can
start a bag every cycle. A freed slot returns to the bitmap in the next cycle,
and ``mg_sp_release`` names its tenant a cycle later. An empty default-mode
bag goes straight to the writer and writes +0.0, and an empty deterministic
bag waits in collecting until its context pops.

Chunk acceptance
----------------

Every port writes a two-entry buffer, and ``mg_cp_chunk_ready`` is high while
it is not full. Port ``p`` is served by lane ``p mod 4``, and a port is a
candidate when its oldest entry has spent a cycle in the buffer, its address
is not in s1 or s2, and its bank is free. The first lane of the cycle picks by
round robin, and later lanes take banks no earlier lane took, leaving alone
the only bank of a lane still to pick. Only the first lane moves its pointer
(design review W1), so a candidate is taken within three turns of its lane.

A chunk is accepted in s1 if the slot is collecting, tenant and generation
match, it is not a term, its source is expected and not complete, and its
index is the next one recorded for the source. Chunk ``dim/16 - 1`` completes
the source. A rank slot's chunks arrive in ascending order, so the counter
rejects repeated and stale chunks alike. The first update of a chunk (written
bit clear) is added to -0.0.

A term is accepted if the slot is open or collecting, tenant and generation
match, it is the next chunk of the term granted to the bag from that source,
and the low four bits of its ``term_seq`` equal the number of terms already
taken from the source, which the chunk counter holds. A late repeat of a
term's last chunk is therefore dropped, though one from a multiple of 16 terms
back would pass. Every other chunk is dropped and counted on
``mg_regs_stale_drop``.

Add pipeline
------------

======== ======================================
Stage    Work
======== ======================================
s0       input pick from the port buffers
s1       bank read, tag check, slot update
s2       read data, operand select
s3 to s5 ``cnmp_fp32_add``, 16 per lane
s6       bank write of the sum
======== ======================================

The pipeline never stalls. Updates of one chunk address form one FP32 chain in
acceptance order, and a NaN of a first update becomes 0x7FC00000. A chunk
accepted ``d`` cycles after an older one of its address takes the operand:

========= =========================================================
``d``     Operand of the younger chunk
========= =========================================================
1, 2      none, the younger chunk waits at its port
3         s6 sum of the older lane, into the adder input in s3
4         s6 sum of the older lane, into the operand register in s2
5         the write buffer entry
6 or more the entry or the bank, whichever holds the older sum
========= =========================================================

A first update selects -0.0 over every forward, a flagged or dropped chunk is
never forwarded, and the writer waits while its address is in s1 to s5. Two
chunks of one address in one cycle meet on one bank, and their order is free.

Writer and aborts
-----------------

The writer takes one job at a time, a finished slot or a completion entry. A
vector goes out as one INCR burst of ``dim/16`` beats with full strobes and ID
0, or as two if it crosses a 4 KiB boundary. MEAN divides by the bag length,
SUM and WSUM by one, and an empty bag by zero, giving +0.0. The slot is freed in the
cycle after its last beat is read. A bag is written when every B of its
bursts is OKAY, and is otherwise aborted with ``CAUSE_AXI_WR``.

The abort unit takes one slot at a time. It sends ``mg_cp_abort`` with the
unread sources, waits for ``cp_mg_abort_ack`` from every channel that holds
one, then frees the slot, logs the cause and counts the bag as aborted. In a
collecting slot the writer pick goes first, then a flagged chunk, a timeout
report and a teardown, so a report that meets the last chunk is stale.
Aborts follow s1 order, not handshake order, so a source whose last chunk was
handed over just before an aborting event can count as read or unread. A
teardown aborts every collecting slot of the tenant with ``CAUSE_TEARDOWN``,
and open slots wait for the splitter's abort-marked bag end.

Completions
-----------

Each tenant has two descriptor trackers, chosen by ``desc_slot``, with the
``sp_mg_desc`` record and counts of finished, written and aborted bags.
Descriptors complete in record order. The head posts once its record is
in, its finished count equals ``bags`` and ``CQ_TAIL - CQ_HEAD`` is below
``2^CQ_LOG2``. A round-robin pick over tenants hands the entry to the writer,
which writes it at ``CQ_BASE + 64 * (CQ_TAIL mod 2^CQ_LOG2)`` with ``phase``
the inverse of ``CQ_TAIL`` bit ``CQ_LOG2``. ``CQ_TAIL`` advances on its B,
with at most one entry per tenant in flight.

``bags_aborted`` is the record's ``total`` less the bags written. A refusal or
an AXI read error keeps the record's status and first cause. Otherwise the
status is "some bags aborted" when any bag was not written, and the first
cause is that of the first bag aborted, else the record's (``CAUSE_TEARDOWN``
for a descriptor ended early by a teardown). Bags never dispatched are
reported on ``mg_regs_unsent_*``. A B error on an entry is logged with
``CAUSE_AXI_WR``, and the entry still counts as posted.
``mg_regs_tenant_idle`` covers slots, write traffic and descriptor records.

The merge relies on its neighbours for these rules:

* in default mode ``sp_mg_bag_end`` arrives before any chunk of the bag, and a
  chunk that arrives first is dropped;
* a tenant has at most two descriptors between ``sp_mg_desc`` and completion;
* every trace entry of a deterministic bag arrives after its bag start and
  before its bag end, and no row is sent in a bag-end cycle.

Deterministic mode
------------------

A deterministic bag is added in one FP32 chain in index order. The splitter
writes the destination and rank slot of every index into the tenant's order
trace of 1,024 entries, and the order unit follows it with a ring of eight
bag contexts per tenant, filled in start order. A bag that starts while the
ring is full waits in a linked list. A context works as follows:

#. With no entry, no read pending and ``pos`` short of ``limit`` it asks for a
   trace read. One read per cycle is picked over the 128 contexts.
#. Each tenant offers a context that holds an entry and has no term granted,
   or else one whose granted term is at its last chunk. In the next cycle its
   count is looked up in the registered nonzero flags of ``cp_mg_terms``, and
   one tenant with a ready term is granted. A context whose count is zero is
   parked until a nonzero flag of its destination rises. A ready term is
   granted within 4 cycles of the handshake of its previous term's last chunk.
#. A context that has ended and read up to ``limit`` with nothing outstanding
   hands its slot to the writer (``det_slots_pop``), one pop per cycle, and
   retires from the ring head in order.

A bag has at most one term granted and not received, so its terms reach the
adders in index order. ``mg_sp_trace_full`` is raised while the write
position is 960 or more entries ahead of the tenant's oldest position, and
the 64 spare entries cover the indices between splitter selection and the
trace write.

A flagged term or a timeout report aborts only its bag. While the bag is open
the slot sends ``mg_sp_stop`` once and the splitter ends the bag with
abort-marked ends, and in the cycle of the bag end the bag is aborted at that
end instead. A context sees a cancel within eight cycles, drops its entry and
granted term, and pops with ``done`` clear once the bag has ended. The slot
is fenced only after the pop, and a cancelled ring head counts its ``limit``
as the oldest position.

Checks and testbench
--------------------

The merge, add, input and order checkers are bound in every simulation. They
bound a chunk's wait at a port to 1,024 cycles and the trace write position
to 1,024 entries ahead, and no granted term may go 8,192 cycles without a
chunk.

``tb_host_merge`` runs the merge alone against models of the splitter, the 12
ports, an AXI write slave with backpressure and SLVERR, and software, and was
written from the interface specifications and this note. A default vector is
held to the bound, and compared bit for bit where every element has one or
two partials. A deterministic vector is compared with ``chain_terms``. Every
abort, record, stop, grant, release, counter, stale drop and AW burst is
checked as it happens, and at the end every bag must be written or aborted
once and every slot returned.

=========================== ===================================================
Test                        Stimulus
=========================== ===================================================
``host_merge_basic``        both modes, every op, dims 16 to 256, empty bags
``host_merge_sources``      up to 24 sources in any order, special values
``host_merge_stale``        one slot reused for 42 bags, stale chunks, reports
``host_merge_repeat``       repeated chunks and partials
``host_merge_det_repeat``   a repeat of each previous term's last chunk
``host_merge_flagged``      causes 1, 2, 3 and 13, reports
``host_merge_stop``         flagged terms of open bags, abort-marked ends
``host_merge_axi_err``      SLVERR on vectors and a completion entry
``host_merge_teardown``     collecting bags and a full ring
``host_merge_cq``           rings of 1, 2 and 16 entries, slow consumers
``host_merge_random_a/b/c`` six tenants, every fault, seeds 21 to 23
``host_merge_rate``         16 tenants, 24 sources, every port offering
``host_merge_det_rate``     300 deterministic bags at dim 128
``host_merge_det_window``   500 bags of zero to three late terms (M5)
``host_merge_det_park``     a destination silent for 3,000 cycles (M7)
=========================== ===================================================

The testbench leaves open the order of default-mode partials and whether a
source handed over within 64 cycles of an aborting event counts as read. In
``host_merge_teardown`` the last three chunks of the torn-down tenant handed
over at each port in the 1,024 cycles before the request may also be dropped,
because they can still wait in a port buffer.

Limits
------

* A single deterministic bag runs at one term per grant, read and add round
  trip.
* A lane loses a cycle when each of its three ports holds a chunk whose bank
  is taken, held back or claimed, or whose address is in s1 or s2.
* The bag record fields other than tenant, ``det`` and ``dim/16 - 1`` (95 bits
  a slot, 24,320 in all) are read only by the writer and abort hand-offs, one
  index each per cycle, so they could sit on a RAM macro instead of flops.
