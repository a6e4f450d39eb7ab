Host channel port
=================

``cnmp_host_chan_port`` joins the splitter and the merge to one channel of the
host DDR5 controller and its two rank engines. The host holds 12 instances.
Each takes its channel number on the input ``top_cp_channel``, tied to a
constant by the top, so that the 12 instances share one module in synthesis.
Every port keeps one ordered request stream per rank, so packets and reads to
one rank reach it in the order the port chose.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Instances
     - Content
   * - ``cnmp_host_chan_port``
     - 1
     - timeout ticks, abort capture, rank register routing, tenant idle report
   * - ``cnmp_host_cp_queue``
     - 1
     - channel queue, drop of entries for a link that went down, drop reports,
       entries per tenant
   * - ``cnmp_host_cp_issue``
     - 1
     - stream order of each rank, rank arbitration, request register
   * - ``cnmp_host_cp_report``
     - 1
     - arbitration and registers of credit returns, slot frees, timeouts and
       drop reports
   * - ``cnmp_host_cp_pack``
     - 1 per rank
     - open packet and a two-packet queue
   * - ``cnmp_host_cp_slots``
     - 1 per rank
     - rank slot table with tags, timers, fences and the chunk read sequencer
   * - ``cnmp_host_cp_poll``
     - 1 per rank
     - link start, poll timer, credit counters, rank register access, teardown
   * - ``cnmp_host_cp_read``
     - 1
     - response stage, reads in flight, chunk places and the chunk buffer

The package ``cnmp_host_cp_pkg`` holds the sizes and the records passed
between these modules.

Ports
-----

The ports are the per-channel slices of the ``cp`` signals of the host unit
interfaces and the channel port of the interface specification, plus
``top_cp_channel`` (4 bits, the channel number). A port takes a rank register
access or a term grant when ``dest / 2`` equals ``top_cp_channel``, and a
chunk it forwards has the source ``2*top_cp_channel + rank``. Its channel
request is held stable while not ready.

Normal operation
----------------

Entries from the splitter enter a four-entry channel queue. The head goes to
the packer of its rank as soon as that packer's packet queue has room, so an
open packet of one rank never holds back the other. A packer opens a packet on
``pkt_first`` with the header fields of the entry, places weighted entries at
``[64k+63:64k]`` and plain ones at ``[32k+31:32k]``, and closes it on
``pkt_last`` or ``ENTRY_CLOSE``. ``ENTRY_END`` becomes a packet of its own with
count 0 and ``last`` set, and leaves an open packet of another bag open.
``bag_first`` of the opening entry gives ``first``, and ``bag_last`` and
``abort_bag`` of the closing entry give ``last`` and ``abort_bag``. The
splitter has already reserved the credit of every packet.

Each rank's requests are chosen in this order: a control packet (reset rank,
register access, abort tenant), an abort slot packet, a status read, and then
chunk reads and instruction packets in turn. A round-robin arbiter picks one
rank per cycle into the request register.

The slot table records a bag's tenant, merge slot, generation, table and mode
when its first entry is packed, and marks the slot ended when its last packet
is sent. A status that shows an ended default-mode slot complete hands it to
the read sequencer, which reads chunks 0 to ``dim/16 - 1`` in order, with
``dim`` from ``regs_tables``. The slot is reported free to the splitter once
the response to its last chunk has arrived unflagged. A flagged response does
not show whether the rank freed the slot (a rank never frees on a read a slot
whose table is not valid), so the port fences the slot, sends abort slot and
reports it free once a later status shows it free. The flagged chunk still
goes to the merge, which aborts the bag. The port acts on its own here,
because the merge counts a source as read once its last chunk is in, so a
one-chunk bag gets no abort at this port.

A deterministic slot is reported free once a status issued after its last
packet shows it free. That status can follow a one-packet bag by a single
cycle, which the packet port's ordering rule covers.

We keep at most 8 reads in flight per rank and one status read per rank. A
chunk read is issued only while a place in the 16-entry chunk buffer is free,
and the place is held until the merge takes the chunk or the response is
dropped, so responses are never backpressured.

While a rank has work (a slot in use, credits outstanding, a register read or
a teardown), the port issues a status read ``POLL_INTERVAL`` cycles after the
previous one. A credit counter that differs from the one last reported is
passed to the splitter as the difference, one tenant per cycle.

Deterministic terms
-------------------

The slot table keeps three counts per deterministic slot: the terms that may
still be granted (shown on ``cp_mg_terms``), the terms granted but not yet
popped (owed), and the pops issued after the status read in flight (recent).
A status sets the first count to its ``term_avail`` less the owed and recent
terms. A grant takes one off the count in the next cycle, so the merge never
sees a term twice.

The read sequencer reads chunks 0 to ``dim/16 - 1`` of the head term of an
owed slot, and the last read pops it. The chunks carry ``term`` and
``term_seq``. A slot waits one cycle after a term before its next one, so its
owed count is current. The timer of a deterministic slot runs only while the
slot has no term available or owed, because the merge takes a bag's terms in
index order over every rank and a slot can wait long with terms ready.

Link start
----------

The port runs link start as the interface specification describes it, with
tags counting from 1 and skipping 0. After its own reset it discards
responses until none has arrived for 64 cycles, and then starts every
populated rank (``CHANNEL_MASK`` and, for rank 1, the second rank mask).
Instructions, aborts and chunk reads are sent only while the link is up. A
status with another tag drops link up and restarts link start:

* every slot in use is fenced, and each one whose bag the merge has not
  aborted is reported on ``cp_mg_timeout`` with ``CAUSE_LINK``;
* every entry for that rank in the channel queue, or arriving while its link
  is down, is dropped, and each dropped entry that opens a bag is reported
  the same way;
* the packer's open and queued packets for that rank are dropped;
* pending slot free reports are cancelled, and no credit is returned while
  the link is down.

Link up waits until every link report has gone and the packet queue is
empty. The fenced slots are freed by reset rank without a report, and the
splitter refills its pool when link up rises. When the oldest read of a rank
has waited 256 cycles, the port gives up its reads, releases their chunk
places and starts link start again from the drain step.

Timeouts, aborts and teardown
-----------------------------

* A slot's timer starts when its last packet is sent (``TIMEOUT`` 0 disables
  it). Expiry queues one timeout report, which is dropped if the slot is read
  or fenced first.
* The timers count shared ticks, so a slot needs a 5-bit counter. A tick
  comes every ``2^k`` cycles, where ``k`` is the position of the highest set
  bit of ``TIMEOUT`` less 3, and at least 0. The limit is ``TIMEOUT`` in
  ticks, rounded up, and at most 16. A timer expires at the first tick at
  which it has counted the limit. A new ``TIMEOUT`` applies to running timers
  as well.
* An abort from the merge is held until every entry that was in the channel
  queue when it arrived has reached the slot table, then fences each matching
  slot of the named ranks and is acknowledged. A fenced slot drops every
  later response. A slot already shown complete is read out instead: one read
  of its last chunk frees it, and the response (or an empty one) frees the
  slot here, or a flagged one sends abort slot. Any other fenced slot sends
  abort slot, after its last packet if that has not been sent, and is
  reported free when a later status shows it free.
* On a teardown the port waits until ``sp_cp_tenant_done`` is set, the tenant
  has no entry in the channel queue and no bag is open at the port, then
  sends abort tenant to each rank, fences the tenant's slots, and reports the
  tenant idle once a later status shows it idle at both populated ranks.
* An indirect register write finishes when its packet is sent. A read
  finishes when a later status shows a new ``reg_rd_seq``, with
  ``reg_rd_data`` as the result. An access to a rank that is not populated
  finishes at once with data 0.

Verification
------------

The unit testbench joins one port to two ``cnmp_rank_top`` through a
controller model with random request backpressure. The DRAM model returns
``(n mod 7) + 1`` for every element of local row ``n``, with valid Hsiao
check bits, so the scoreboard predicts every chunk. The splitter model packs
random bags with every form of packet end and tracks credits and slots. The
merge model checks the tags, source, slot and value of every chunk and drives
aborts. Every test runs on seeds 1 and 2 from random initial state.

.. list-table::
   :header-rows: 1

   * - Test
     - Coverage
   * - ``host_chan_basic``
     - 150 random bags on both ranks, weighted and plain, empty parts
   * - ``host_chan_backpressure``
     - the same with request ready 40%, chunk ready 25% and a poll interval of 5
   * - ``host_chan_one_rank``
     - second rank not populated, no request reaches it
   * - ``host_chan_timeout``
     - rank 1 window held closed, every part there times out and is aborted
   * - ``host_chan_abort``
     - random merge aborts under traffic
   * - ``host_chan_host_reset``
     - port reset between traffic, link start against ranks that kept state
   * - ``host_chan_rank_reset``
     - rank 1 reset, epoch change found by polling, link start again
   * - ``host_chan_teardown``
     - tenant torn down with bags held at rank 1 and entries still queued in
       the splitter model, other tenants unaffected
   * - ``host_chan_det``
     - 120 bags, 60% deterministic, terms granted at random, checked term by
       term against the rows
   * - ``host_chan_det_backpressure``
     - deterministic bags only, grants 15%, request ready 50%, chunk ready 30%
   * - ``host_chan_det_end_wait``
     - six deterministic bags whose end-only packet waits at the rank behind a
       later bag of the tenant held on term places, after every term of the
       first bag has been read. The slot must stay in use until the rank
       frees it
   * - ``host_chan_rank_reset_traffic``
     - rank 1 reset under traffic, every lost bag reported, new bags complete
   * - ``host_chan_host_reset_traffic``
     - port reset under traffic against ranks that kept state, then new bags
   * - ``host_chan_rank_reset_read``
     - rank 1 reset after a status shows a one-chunk slot complete there and
       before its read, requests held through the reset and polls 100 cycles
       apart, so the read is answered empty and the bag still gets its link
       report

The port checker asserts at most 8 reads in flight per rank, no response
without a read in flight, no chunk response without a reserved place, packet
counts of 0 to 16 (0 to 8 weighted) with count 0 only on a last packet, no
instruction before link up, packet marks consistent with the open packet, and
stable requests, chunks and timeout reports while they wait for ready. It
rebuilds from the channel which rank slots the ranks hold and asserts that no
slot is reported free while its rank holds it (``a_free_not_held``). At every
free report the testbench also checks the rank's own slot table, which
catches a rank that shows a slot free too early, where ``a_free_not_held``
trusts the status.
