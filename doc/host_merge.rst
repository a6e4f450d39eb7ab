Host merge reducer
==================

The merge (``cnmp_host_merge``) adds the partial chunks that the channel ports
read from the ranks into 256 slots of 1 KiB, writes each finished vector to
host memory and posts the completion entries. Its ports are those of the
"Splitter to merge" and "Channel ports to merge" tables in the host unit
interfaces, plus the AXI4 write channels of ``m_axi``.

======================= =======================================================================
Module                  Work
======================= =======================================================================
``cnmp_host_mg_in``     two-chunk buffer per port, pick of up to four chunks of different banks
``cnmp_host_mg_slots``  slot state, free list, tag check, hand-off to the writer and aborts
``cnmp_host_mg_add``    16 slot banks with their write buffer, four lanes of 16 FP32 adders
``cnmp_host_mg_writer`` result vectors and completion entries on AW, W and B, MEAN division
``cnmp_host_mg_abort``  abort of one bag at a time towards the channel ports
``cnmp_host_mg_cpl``    descriptor tracking and completion entries per tenant
``cnmp_host_mg_trace``  order trace RAM and its write and read positions
``cnmp_host_mg_det``    deterministic bag contexts and term grants
======================= =======================================================================

Slot memory
-----------

The slots live in 16 single-port banks of 256 x 512 bits. Chunk ``c`` of slot
``s`` is word ``s`` of bank ``(s + c) mod 16``, so the chunks of one vector
sit in different banks. Reads (a lane or the writer in s1) have the bank
first, and the input pick gives every bank at most one read per cycle.

Each bank has a one-entry write buffer. The s6 sum is written at once when the
bank has no read and no held entry. Otherwise the bank writes the held entry
if it has no read, and the sum waits in the entry. A newer sum of the held
word replaces the entry. The pick holds back a read of bank ``b`` when the
entry will be full in the next cycle and an update of another word of ``b``
is in s5, because one of the two writes would otherwise be lost. A read of a
word whose newest value is in the entry takes the entry in s2.

Per slot we keep in flops the phase, tenant, generation, descriptor slot, op,
bag length, low bag number, ``dim/16 - 1``, output address, the expected and
completed source sets, the next chunk index of every source, one written bit
per chunk and the abort cause. The written bit is cleared at bag start and
set when the first update of that chunk is accepted. It selects -0.0 as the
operand of a first update.

Slot phases
-----------

.. list-table::
   :header-rows: 1

   * - Phase
     - Entered on
     - Left on
   * - idle
     - reset, or free with the generation incremented
     - ``sp_mg_bag_start``
   * - open
     - bag start
     - ``sp_mg_bag_end``, to collecting, or to abort with ``abort_bag``
   * - collecting
     - bag end
     - writer pick once every expected source is complete (every term added
       in deterministic mode), or abort
   * - writing
     - writer pick
     - last chunk read out, then idle
   * - abort
     - ``abort_bag``, a flagged chunk, a matching timeout report, teardown
     - abort pick, once the order unit has let go of a deterministic bag
   * - fence
     - abort pick
     - every named channel port acknowledged, then idle

The free list is a bitmap of idle slots with a round-robin pick. One slot and
its generation are always held on ``mg_sp_slot``, so the splitter can start
one bag per cycle. A freed slot returns to the bitmap in the next cycle, and
``mg_sp_release`` names its tenant one cycle later. An empty default-mode bag
goes straight to the writer and writes +0.0. An empty deterministic bag waits
in collecting until its context pops.

Chunk acceptance
----------------

Every port writes a two-entry buffer, and ``mg_cp_chunk_ready`` is high while
it is not full, so ready comes from flops. The bank of a chunk is computed as
it enters, so a chunk spends at least one cycle in the buffer. The buffers and
lane registers hold only the header fields that the merge reads (source,
``term_seq``, cause, error, term, chunk, generation, merge slot, tenant and
response type), and the others read as zero on the lanes.

Port ``p`` is served by lane ``p mod 4``. A port is a candidate when its
oldest entry is valid, its address is not held by a lane in s1 or s2, and its
bank is neither held back for the write buffer nor claimed by the writer.
The lanes pick in turn, starting each cycle with the next lane:

* the first lane takes its next candidate by round robin;
* every later lane takes its next candidate whose bank no earlier lane took,
  and leaves alone a bank that is the only one of a lane still to pick.

Only the first lane's pick moves its round-robin pointer, because a later
pick that moved it while skipping taken banks could pass a port over without
bound (design review W1). A port that stays a candidate is taken within three
turns of its lane.

A chunk is accepted in s1 only if the slot is collecting, tenant and
generation match, the response is not a term, the source is expected and not
complete, and the chunk index equals the next index recorded for that
source. A term is accepted instead when the slot is open or collecting,
tenant and generation match, it is the next chunk of the term granted for
that bag from the granted source, and the low four bits of its ``term_seq``
equal the number of terms already taken from that source. That count is kept
in the source's chunk counter, which a deterministic bag does not otherwise
use, and moves on when a term's last chunk is taken. Any other chunk is
dropped and counted on ``mg_regs_stale_drop``, so a late repeat of a term's
last chunk after the next grant to the same source is dropped. Only four bits
are compared, so a repeat from a multiple of 16 terms back would pass, which
no port sends. Accepting chunk ``dim/16 - 1`` completes the source.
The channel port forwards the chunks of one rank slot in ascending order, so
one 4-bit counter per slot and source rejects repeated and stale chunks
alike.

Add pipeline
------------

======== =================================
Stage    Work
======== =================================
s0       input pick from the port buffers
s1       bank read, tag check, slot update
s2       read data, operand select
s3 to s5 ``cnmp_fp32_add``, 16 per lane
s6       bank write of the sum
======== =================================

A first update is added to -0.0 rather than written directly, so a NaN
becomes 0x7FC00000 on the same path. Updates of one chunk address form one
FP32 chain in acceptance order, and the previous sum is forwarded. For a
chunk accepted ``d`` cycles after an older chunk of the same address:

========= =========================================================
``d``     Operand of the younger chunk
========= =========================================================
1, 2      none, the younger chunk waits at its port
3         s6 sum of the older lane, into the adder input in s3
4         s6 sum of the older lane, into the operand register in s2
5         the write buffer entry
6 or more the entry or the bank, whichever holds the older sum
========= =========================================================

The forward selects are registered one-hot in s1 and s2 from compares with the
four s5 addresses. The pipeline never stalls, so these distances hold in
every cycle. Note that:

* a first update selects -0.0 over every forward, so a sum left by the slot's
  previous bag is never added in;
* a flagged or dropped chunk never enters s2 and is never a forward source;
* the writer takes no forward, and waits while its address is in s1 to s5;
* two chunks of one address in one cycle meet on one bank, and one lane goes,
  so their order is free as default mode allows.

Writer
------

The writer takes one job at a time, a finished slot or a completion entry. A
vector of ``dim/16`` beats goes out as one INCR burst with full strobes, or as
two if it crosses a 4 KiB boundary. Beats are read at one per cycle through 16
``cnmp_fp32_div_len`` dividers into a 16-beat W buffer. MEAN divides by the
bag length, SUM and WSUM by one, and an empty bag by zero, which gives +0.0.
The slot is freed in the cycle after its last beat is read. Every write uses
ID 0. A bag counts as written when every B of its bursts is OKAY, otherwise
it is aborted with ``CAUSE_AXI_WR``.

Aborts
------

The abort unit takes one slot at a time. It sends ``mg_cp_abort`` with the
unread sources, waits for ``cp_mg_abort_ack`` from every channel that holds
one, then frees the slot, logs the cause and counts the bag as aborted. With
no unread source the slot is freed at once. In a collecting slot the writer
pick wins over an abort of the same cycle, so a timeout report that meets the
last chunk is dropped as stale and the bag is counted once.

An abort is decided against chunks in the order they reach s1, which can
differ from the port handshake order. A source whose last chunk was handed
over shortly before a timeout report or a flagged chunk of the same bag can
therefore count as read or unread. A teardown aborts every collecting slot of
the tenant with ``CAUSE_TEARDOWN``, and open slots wait for the splitter's
abort-marked bag end.

Completions
-----------

Each tenant has two descriptor trackers, chosen by ``desc_slot``, holding the
``sp_mg_desc`` record and counts of finished, written and aborted bags.
Descriptors of a tenant complete in record order. The head descriptor posts
once its record is in, its finished count equals ``bags`` and
``CQ_TAIL - CQ_HEAD`` is below ``2^CQ_LOG2``. A round-robin pick over tenants
hands the entry to the writer, which writes it at
``CQ_BASE + 64 * (CQ_TAIL mod 2^CQ_LOG2)`` with ``phase`` the inverse of
``CQ_TAIL`` bit ``CQ_LOG2``. ``CQ_TAIL`` advances when its B arrives, with at
most one entry per tenant in flight.

``bags_aborted`` is the record's ``total`` less the bags written. The status
and first cause are the record's for a refusal or an AXI read error.
Otherwise the status is "some bags aborted" when any bag was not written, and
the first cause is that of the first bag aborted, else the record's
(``CAUSE_TEARDOWN`` for a descriptor ended early by a teardown). Bags never
dispatched are reported on ``mg_regs_unsent_*``. A B error on an entry is
logged with ``CAUSE_AXI_WR`` and the entry still counts as posted.

The merge relies on its neighbours for these rules:

* in default mode ``sp_mg_bag_end`` arrives before any chunk of the bag, and a
  chunk that arrives first is dropped;
* a tenant has at most two descriptors between ``sp_mg_desc`` and completion;
* every trace entry of a deterministic bag arrives after its bag start and
  before its bag end, and no row is sent in a bag-end cycle.

``mg_regs_tenant_idle`` covers slots in use, write traffic and descriptor
records, so a teardown is done only once every completion has posted.

Deterministic mode
------------------

A deterministic bag is added in one FP32 chain in index order. The splitter
writes the destination and rank slot of every index into the tenant's order
trace, and the order unit follows it with up to eight bags of a tenant side
by side.

The trace is one ``cnmp_ram_1r1w`` of 2,048 words of 80 bits, eight 10-bit
entries per word and 1,024 entries per tenant. Entries collect in a
per-tenant stage word and only full words are written. One entry is read per
cycle, from the stage word while the write position is in its word.
Positions are 11 bits, so a full trace is told from an empty one.

Each tenant has eight bag contexts in a ring, filled in start order. A bag
that starts while the ring is full waits in a per-tenant linked list. Every
context steps through its bag as follows:

#. With no entry, no read pending and ``pos`` short of ``limit`` it asks for a
   trace read. One read per cycle is picked over the 128 contexts by round
   robin.
#. Each tenant offers one context that holds an entry, has no term granted
   and is not parked. Where none can be offered, it offers a context whose
   granted term is down to its last chunk, whose index (``dim/16 - 1``) comes
   with the bag start and is copied into the context at admission. In the
   next cycle the entry's count is looked up in the registered nonzero flags
   of ``cp_mg_terms`` and the context is checked again with no term
   outstanding, and one tenant with a ready term is granted, at most one grant
   per cycle. A context whose count is zero is parked until a nonzero flag of
   its destination rises. The early offer wins back the cycle that the port
   buffers add, so a ready term is granted within 4 cycles of the handshake
   of its previous term's last chunk.
#. The next entry is read while the granted term's chunks come in, and the
   last chunk ends the term.
#. A context that has ended and read up to ``limit`` with nothing outstanding
   hands its slot to the writer (``det_slots_pop``), one pop per cycle.
#. The ring head retires once popped, and the retired position moves to its
   ``limit``.

A bag has at most one term granted and not received, so its terms reach the
adders in index order. A second term is never granted, because two bags of
one tenant on two ports could otherwise wait on each other. Bags finish in
any order, but a context stays in the ring until every older one has retired,
so trace space is given back in order.

``mg_sp_trace_full`` is raised while the write position is 960 or more
entries ahead of the tenant's oldest position. The 64 spare entries cover the
indices between splitter selection and the trace write. The oldest bag's rows
are ahead of every younger bag's in each rank's FIFO, so it always finishes.

A flagged term or a timeout report aborts only its bag. While the bag is open
the slot sends ``mg_sp_stop``, and the splitter ends the bag at once with
abort-marked ends. A context sees a cancel within eight cycles, drops its
entry and granted term, and pops with ``done`` clear once the bag has ended.
The slot is fenced only after the pop, so no grant goes to a fenced rank
slot. A cancelled ring head counts its ``limit`` as the oldest position, so
it does not hold the splitter.

Checks
------

======================== ===========================================================================
Checker                  Asserts
======================== ===========================================================================
``cnmp_host_merge_chk``  no slot started while owned or freed while not owned, offered slot and
                          generation are those started, no chunk accepted twice, at most one read per
                          bank and cycle, AW and W stable while stalled, bursts within a 4 KiB page,
                          merge quota kept, no chunk waiting 1,024 cycles at a port
                          (``a_port_wait_bound``), the adder operand of every lane equal to -0.0 or
                          the previous sum of its address (``a_no_lost_update``), and the writer
                          reading final sums (``a_writer_reads_final``)
``cnmp_host_mg_add_chk`` every s6 sum written once and in order unless replaced
                          (``a_wb_write_owed``), at most one sum owed per bank (``a_wb_no_overflow``,
                          ``a_wb_entry_owed``), every read returning the newest sum
                          (``a_wb_read_newest``)
``cnmp_host_mg_in_chk``  no hand-over to a full buffer, buffer contents equal to the checker's queue
                          with the right bank, a picked chunk reaching its lane unchanged, one port
                          per lane and cycle, ready back in the cycle after a pick
``cnmp_host_mg_det_chk`` grants in trace order within the bag with no term open (``a_grant_in_bag``,
                          ``a_grant_trace_order``), term chunks in order from the granted source with
                          the term number of its grant (``a_term_chunk_in_order``), pops complete or
                          cancelled
                          (``a_pop_done_complete``, ``a_pop_skip_cancelled``), trace freed in order
                          and never past an unread entry (``a_trace_free_in_order``,
                          ``a_trace_free_kept``), write position at most 1,024 ahead, registered
                          picks still valid where used (``a_admit_pick_holds``,
                          ``a_read_issue_pending``, ``a_pop_pick_held``, ``a_offer_entry_current``),
                          parked contexts not ready (``a_parked_not_ready``), and a chunk within
                          8,192 cycles of a grant
======================== ===========================================================================

Testbench
---------

``tb_host_merge`` runs ``cnmp_host_merge`` alone with its checkers bound in.
It was written from the interface specification, the host unit interfaces and
the merge note, without the merge's RTL bodies. Models stand in for the
splitter, the 12 ports (chunks in ascending order per source, terms on
``cp_mg_terms``, abort acknowledgments after a random delay), an AXI write
slave with backpressure and SLVERR, and software.

A default vector is held to the bound and compared bit for bit where every
element has one or two partials. A deterministic vector is compared with
``chain_terms``. Every abort, record, stop, grant, release, counter, stale
drop and AW burst is checked as it happens, and at the end every bag must be
written or aborted once and every slot returned.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``host_merge_basic``, ``host_merge_sources``
     - both modes, every op, dims 16 to 256, empty bags, special values, up to
       24 sources in any order
   * - ``host_merge_stale``, ``host_merge_repeat``
     - one slot reused for 42 bags (two generation wraps) with stale chunks
       and reports, and repeated chunks and partials. Each is dropped and
       counted
   * - ``host_merge_det_repeat``
     - deterministic bags at dim 16, 64 and 256 over two or three sources,
       each term after the first at a source preceded by a repeat of the last
       chunk of the term before with the older ``term_seq``. Each repeat is
       dropped and counted
   * - ``host_merge_flagged``, ``host_merge_stop``
     - flagged chunks (causes 1, 2, 3 and 13), reports, flagged terms and
       abort-marked bag ends. The error is logged after every acknowledgment,
       and a flagged term of an open bag brings exactly one ``mg_sp_stop``
   * - ``host_merge_axi_err``
     - SLVERR on single-burst and 4 KiB-crossing vectors, a deterministic
       vector and a completion entry
   * - ``host_merge_teardown``, ``host_merge_cq``
     - teardown with collecting bags and a full ring, and rings of 1, 2 and 16
       entries with slow consumers
   * - ``host_merge_random_a``, ``_b``, ``_c``
     - six tenants, every fault above at a few percent, seeds 21, 22 and 23
   * - ``host_merge_rate``, ``host_merge_det_rate``
     - 16 tenants over 24 sources with every port offering each cycle, and one
       tenant's deterministic call of 300 bags at dim 128
   * - ``host_merge_det_window``
     - 500 deterministic bags of zero to three terms at dim 16 with late
       terms, so that the eight bag windows fill and bags finish out of order
       (M5)
   * - ``host_merge_det_park``
     - seven of eight bags on a destination silent for 3,000 cycles. Each
       later term of the eighth must be granted within 4 cycles of being ready
       (M7)

The testbench leaves open what the specification leaves open, the order of
default-mode partials and the source named in an abort for a flagged last
chunk. For a source handed over within 64 cycles of an aborting event either
outcome is accepted. In ``host_merge_teardown`` the last three chunks of the
torn-down tenant handed over at each port in the 1,024 cycles before the
request may also be dropped, because such a chunk can still wait in its port
buffer when the merge sees the teardown.

Limits
------

* A single deterministic bag runs at one term per grant, read and add round
  trip.
* A lane loses a cycle when each of its three ports holds a chunk whose bank
  is taken, held back or claimed by the writer, or whose address is in s1 or
  s2. A second write buffer entry per bank would remove most hold-backs at
  8 Kbit of flops more.
* The port buffers add a cycle between a port's handshake and s1. A
  deterministic bag wins it back on every term after its first through the
  early offer, as long as no other context of its tenant can be offered.
