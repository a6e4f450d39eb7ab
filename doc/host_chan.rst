Host channel port
=================

``cnmp_host_chan_port`` joins the splitter and the merge to one channel of the
host DDR5 controller and its two rank engines, and keeps one ordered request
stream per rank. The host holds 12 instances. Each takes its channel number on
``top_cp_channel`` (4 bits), tied to a constant by the top so that the 12 share
one module in synthesis.

======================= ========== =================================================================
Module                  Instances  Content
======================= ========== =================================================================
``cnmp_host_chan_port`` 1          timeout ticks, abort capture, rank register routing, tenant idle
                                    report
``cnmp_host_cp_queue``  1          channel queue, drops for a link that went down, entries per
                                    tenant
``cnmp_host_cp_issue``  1          stream order of each rank, rank arbitration, request register
``cnmp_host_cp_report`` 1          credit returns, slot frees, timeouts and drop reports
``cnmp_host_cp_pack``   1 per rank open packet and a two-packet queue
``cnmp_host_cp_slots``  1 per rank rank slot table with tags, timers, fences and the chunk read
                                    sequencer
``cnmp_host_cp_poll``   1 per rank link start, poll timer, credit counters, register access,
                                    teardown
``cnmp_host_cp_read``   1          response stage, reads in flight and the chunk buffer
======================= ========== =================================================================

The ports are the per-channel slices of the ``cp`` signals of the host unit
interfaces. A port takes a rank register access or a term grant when ``dest /
2`` equals ``top_cp_channel``, and its chunks carry the source
``2*top_cp_channel + rank``.

Packets and reads
-----------------

Entries from the splitter enter a four-entry channel queue. The head goes to
its rank's packer as soon as that packer's packet queue has room, so an open
packet of one rank never holds back the other. A packer opens a packet on
``pkt_first``, places weighted entries at ``[64k+63:64k]`` and plain ones at
``[32k+31:32k]``, and closes it on ``pkt_last`` or ``ENTRY_CLOSE``.
``ENTRY_END`` becomes a packet of its own with count 0 and ``last`` set.

Each rank's requests go in this priority: a control packet (reset rank,
register access, abort tenant), abort slot, a status read, then chunk reads
and instruction packets in turn. A round-robin arbiter picks one rank per
cycle into the request register, which holds while not ready.

At most 8 reads are in flight per rank, one of them a status read. A chunk
read is issued only while a place in the 16-entry chunk buffer is free, and
the place is held until the merge takes the chunk or the response is dropped,
so responses are never backpressured.

While a rank has work (a slot in use, credits outstanding, a register read or
a teardown), a status read is issued ``POLL_INTERVAL`` cycles after the
previous one. The compare is registered one cycle ahead, so a new
``POLL_INTERVAL`` takes effect one cycle later and a counter held at its
maximum still polls. A slot counts as work from the cycle after it leaves free
until the cycle after it is free again, because the slot table's busy flag is
registered to keep the slot states off the request select. A changed credit counter is passed to the splitter as the
difference, one tenant per cycle.

Slots
-----

The slot table records a bag's tenant, merge slot, generation, table and mode
when its first entry is packed, and marks the slot ended when its last packet
is sent. A status that shows an ended default-mode slot complete hands it to
the read sequencer, which reads chunks 0 to ``dim/16 - 1`` in order. The slot
is reported free once the response to its last chunk has arrived unflagged.

On a flagged response the port fences the slot, sends abort slot and reports
the slot free once a later status shows it free, and the flagged chunk still
goes to the merge. The port does this on its own, because the merge sends no
abort for a source whose last chunk is in.

A deterministic slot is reported free once a status issued after its last
packet shows it free. The slot table keeps three counts per deterministic
slot:

* available, the terms that may still be granted (``cp_mg_terms``);
* owed, the terms granted and not yet popped;
* recent, the pops issued after the status read in flight.

A status sets the available count to its ``term_avail`` less the owed and
recent terms, and a grant takes one off in the next cycle. The read sequencer
reads chunks 0 to ``dim/16 - 1`` of the head term of an owed slot with
``term`` and ``term_seq``, and waits one cycle after a term. A deterministic slot's timer runs only while the slot
has no term available or owed, because the merge takes a bag's terms in index
order over every rank.

Link start
----------

The port runs link start as the interface specification gives it, with tags
counting from 1 and skipping 0. After its own reset it discards responses
until none has arrived for 64 cycles, and then starts every populated rank.
Instructions, aborts and chunk reads are loaded into the request register only
while the link is up, and not in the cycle a restart is decided. A status
with another tag drops link up and restarts link start:

* every slot in use is fenced, and each one whose bag the merge has not
  aborted is reported on ``cp_mg_timeout`` with ``CAUSE_LINK``;
* every entry for that rank in the channel queue or arriving while its link is
  down is dropped, and one that opens a bag is reported the same way;
* the packer's open and queued packets for that rank are dropped;
* pending slot free reports are cancelled, and no credit is returned.

Link up waits until every link report has gone and the packet queue is empty.
Reset rank frees the fenced slots, and the splitter refills its pool when link
up rises. When the oldest read of a rank has waited 256 cycles, the port gives
up its reads, releases their chunk places and restarts link start from the
drain step, issuing no read or poll to that rank in that cycle.

Timeouts, aborts and teardown
-----------------------------

A slot's timer starts when its last packet is sent, and ``TIMEOUT`` 0
disables it. Expiry queues one timeout report, which is dropped if the slot is
read or fenced first. The timers count shared ticks with a 5-bit counter per
slot. A tick comes every ``2^k`` cycles, where ``k`` is the position of the
highest set bit of ``TIMEOUT`` less 3, and at least 0. The limit is
``TIMEOUT`` in ticks, rounded up, at most 16, and a new ``TIMEOUT`` applies to
running timers.

An abort from the merge waits until every entry that was in the channel queue
when it arrived has reached the slot table. It then fences each matching slot
of the named ranks and is acknowledged. A fenced slot drops every later
response. A fenced slot already shown complete that has returned no flagged
chunk is read out instead, with one read of its last chunk. Any other fenced
slot sends abort slot, after its last packet if that has not gone yet, and is
reported free when a later status shows it free. A slot being read out that
returns a flagged chunk, before its read-out response or before a status that
shows it free, sends abort slot in the same way. So does a deterministic slot
that has returned a flagged term when a status shows it free.

On a teardown the port waits until ``sp_cp_tenant_done`` is set and the tenant
has no queued entry and no open bag at the port. It then sends abort tenant to
each rank, fences the tenant's slots, and reports the tenant idle once a later
status shows it idle at both populated ranks.

Checks and tests
----------------

The port checker asserts at most 8 reads in flight per rank, no response
without a read in flight, no chunk response without a reserved place, packet
counts of 0 to 16 (0 to 8 weighted) with count 0 only on a last packet, no
instruction, abort or chunk read loaded while the link is down or restarting,
consistent packet marks, and stable requests, chunks and reports while they wait for ready. It
rebuilds from the channel which rank slots the ranks hold and asserts that no
slot is reported free while its rank holds it (``a_free_not_held``), that
every chunk in the buffer or its write stage holds a place
(``a_place_held``), and that no read goes to a rank in the cycle its reads
are given up (``a_no_read_at_loss``). At every free report the testbench also
checks the rank's own slot table.

A bag that has returned a flagged chunk holds its slot in the checker until a
status issued after an abort of the slot shows it free, and that abort must
follow the read of every flagged chunk (``a_flagged_abort_sent``). Abort slot
with the bag's tenant, abort tenant of that tenant and reset rank count as
such an abort. An abort of a bag that returned no flagged chunk does not
change what the checker holds, because a rank ignores abort slot of a slot it
has already freed.

The unit testbench joins one port to two ``cnmp_rank_top`` through a
controller model with random request backpressure. The controller model
takes no response from a rank in reset. The DRAM model returns
``(n mod 7) + 1`` for every element of local row ``n``. A splitter model packs
random bags with every form of packet end, and a merge model checks the tags,
source, slot and value of every chunk and drives aborts. Every test runs on
seeds 1 and 2 from random initial state.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``host_chan_basic``, ``host_chan_backpressure``
     - 150 random bags on both ranks, then with request ready 40%, chunk ready
       25% and a poll interval of 5
   * - ``host_chan_one_rank``
     - second rank not populated, no request reaches it
   * - ``host_chan_timeout``, ``host_chan_abort``
     - rank 1 window held closed so every part there times out, and random
       merge aborts under traffic
   * - ``host_chan_host_reset``, ``host_chan_host_reset_traffic``
     - port reset between and under traffic against ranks that kept state
   * - ``host_chan_rank_reset``, ``host_chan_rank_reset_traffic``
     - rank 1 reset found by polling, between and under traffic, every lost bag
       reported
   * - ``host_chan_rank_reset_read``
     - rank 1 reset after a status shows a one-chunk slot complete and before
       its read, so the read is answered empty and the bag still gets its link
       report
   * - ``host_chan_teardown``
     - teardown with bags held at rank 1 and entries still queued
   * - ``host_chan_det``, ``host_chan_det_backpressure``
     - 120 bags, 60% deterministic, terms granted at random, then
       deterministic bags only with grants 15%, request ready 50%, chunk ready
       30%
   * - ``host_chan_det_merge``, ``host_chan_det_merge_backpressure``
     - deterministic bags granted as the merge grants them, from counts two
       cycles old and one term per bag in flight, then with grants 60%,
       request ready 50%, chunk ready 40% and a poll interval of 5
   * - ``host_chan_det_end_wait``
     - six deterministic bags whose end-only packet waits at the rank behind a
       later bag held on term places. The slot must stay in use until the rank
       frees it
   * - ``host_chan_teardown_other``
     - tenant 0 torn down while tenant 3 reads chunks at both ranks, until
       abort tenant has met a chunk of tenant 3 twice
   * - ``host_chan_abort_flagged``
     - six bags with a row out of bounds at rank 0, each aborted by the merge
       at another offset from its held flagged responses
   * - ``host_chan_abort_flagged_poll``
     - one such bag aborted while its flagged responses are held, with a status
       issued after them and ahead of the drain read. The slot must still go
       back through abort slot
   * - ``host_chan_det_flagged_pop``
     - a deterministic bag at rank 0 with its first row out of bounds, every
       term granted and popped, and the merge abort held back until a status
       issued after the last pop shows the slot free. The port must send abort
       slot itself and report the slot free only after a status issued after it
   * - ``host_chan_rank_reset_load``
     - the only rank reset under traffic up to six times with no read in
       flight, with chunk places used up and requests held from its first
       status read after the reset until the answer, until a restart has met
       a waiting instruction twice. No read may be given up
   * - ``host_chan_abort_restart``
     - a bag at rank 0, with the window held closed, aborted by the merge
       after a rank reset while the answer to the first status read is held
       and a register write waits for ready. The abort slot must not be loaded
       once the restart is decided
