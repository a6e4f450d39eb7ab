Bag splitter
============

The splitter (``cnmp_host_splitter``) takes the items of one tenant at a time
from descriptor fetch, maps up to four indices per cycle through the
interleave, decides every packet boundary and hands entries to the channel
ports with their mailbox credit already taken. It also starts and ends every
bag at the merge. Its ports are the ``sp`` signals of the host unit
interfaces.

Pipeline
--------

An item moves through five stages on one enable, which the commit stage holds
low while it waits.

===== ===================== ========================================================================
Stage Module                Work
===== ===================== ========================================================================
s0    ``cnmp_host_sp_sel``  picks the tenant, pops its head item, reserves rank and merge slots
s1    ``cnmp_host_sp_map``  pattern entry of each index, ``index >> k``, table lookup, bag times
                             ``dim/16``
s2    ``cnmp_host_sp_map``  local row partial products, output address, table mask in 16 groups
s3    ``cnmp_host_sp_map``  local row, table mask
s4    ``cnmp_host_sp_pack`` packet state, channel queue pushes, merge records
===== ===================== ========================================================================

In s4, ``cnmp_host_sp_lanes`` builds the row entries, ``cnmp_host_sp_marks``
the end and close markers and ``cnmp_host_sp_desc`` the descriptor records.
``cnmp_host_sp_slots`` holds the rank slot pools, slot quotas, mailbox credits
and merge quotas. The local row ``(index >> k) * count + ordinal`` is formed
from the nine bits of ``count`` as two shifted sums over s2 and s3. Twelve
channel queues (``cnmp_host_sp_queue``, eight entries each) take up to four
pushes per cycle and give one entry per cycle to their port, and an entry
enters a queue only after its packet's credit has been taken.

Tenant selection
----------------

A head item is ready when the resources it may need are free:

* ``ITEM_BAG`` needs a merge slot within ``MERGE_QUOTA`` and, unless the bag is
  empty, refused or under teardown, a free rank slot within ``RANK_QUOTA`` at
  every destination of the table's region. The slots are reserved at s0. The
  first index of the bag for a destination turns its reservation into a slot
  from that rank's pool, and the bag end returns the rest.
* ``ITEM_IDX`` needs, at every destination of the region, an up link and
  ``held + inflight + 2 <= MBX_CREDITS``. An item opens at most one packet per
  destination, counting its bag end, and one credit per tenant and rank is
  kept back for an end-only packet. An item of a deterministic bag also needs
  ``mg_sp_trace_full`` low for its tenant.
* ``ITEM_DESC`` waits while the tenant has two descriptors whose completion
  has not posted (``mg_sp_cpl_valid`` counts them down). ``ITEM_END`` is
  always ready. A tenant's next ``ITEM_BAG`` waits until its descriptor has
  committed, because the table mask is written there.

The weighted arbiter (``cnmp_arb_wrr``) counts bags and advances only on an
item that ends one. A tenant in the middle of a bag keeps the splitter while
its next item is ready. When it stalls the arbiter moves on, and the first
item of another tenant at s4 closes every open packet first. When no tenant is
ready, s0 sends a close token for the stalled tenant, so its open packets are
sent and their credits can return, or an abort token for a tenant under
teardown with a bag open. The close token goes out at once when the next item
waits for credits or trace space, and after seven cycles when it has not
arrived. Because the checks cover every destination of the region, a tenant
with a wide table is held back by its most loaded rank.

Packets
-------

Packet state is kept only for the tenant that last pushed rows, since every
other tenant's packets were closed when it lost the splitter. A row entry
opens a packet (``pkt_first``, one credit) when none is open at its rank, and
the packet closes after 8 weighted or 16 plain entries. ``bag_first`` is set on
the entry that opens the bag's first packet at a rank.

At the last index, a row that is the bag's last at its rank carries
``pkt_last`` and ``bag_last``. The cycle after, the bag end puts an
``ENTRY_CLOSE`` with ``bag_last`` on each other open packet and an
``ENTRY_END`` (one credit) on each touched rank without one, and sends
``sp_mg_bag_end`` with the touched ranks as sources. The bag end and a close on
a tenant switch each take a cycle of their own.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - ``ITEM_DESC`` with ``error``
     - ``sp_mg_desc`` with ``CPL_DESC`` and the item's cause
   * - ``ITEM_BAG`` with ``error``, or a length over 65,535
     - bag start, then bag end with ``abort_bag`` (item cause or
       ``CAUSE_BAG_LEN``)
   * - ``ITEM_BAG`` of length 0
     - bag start, then bag end with ``empty``
   * - ``ITEM_IDX`` with ``error``
     - bag aborted with the item's cause
   * - invalid pattern entry
     - bag aborted with ``CAUSE_BOUNDS``, no row of the item sent
   * - index to a rank whose link is down, or link lost after a slot was
       taken there
     - bag aborted with ``CAUSE_LINK``
   * - teardown
     - open bag aborted with ``CAUSE_TEARDOWN``, later bags start and end
       aborted
   * - ``ITEM_END`` with ``error``
     - ``sp_mg_desc`` with ``CPL_AXI``
   * - ``ITEM_END`` without ``error`` before the descriptor's last bag
       (teardown)
     - ``sp_mg_desc`` with ``CPL_ABORTED`` and ``CAUSE_TEARDOWN``

An aborted bag is ended at once. Every touched rank gets its last packet with
``abort_bag``, and the later items of the bag are discarded.

``mg_sp_stop`` (tenant and merge slot) ends a deterministic bag that the merge
has aborted. The commit stage marks the tenant's open bag if it holds that
merge slot and ignores a stop for any other slot. Selection then passes the
bag's next item without credits or trace space, or sends an abort token, and
the commit ends the bag there with abort-marked ends (``CAUSE_ABORT``). A
3-bit bag count per tenant, carried with every item, marks the stopped bag.

No row is pushed for a rank whose link is down. An entry already queued for
such a rank goes to the channel port, which discards it and reports the bag
it opens. Open bags that had taken a slot there end aborted with
``CAUSE_LINK`` without a last packet to that rank. Credits and the slot pool
of a rank are reset when its link comes up, and returns for a rank whose link
is down are dropped. ``MBX_CREDITS`` must be at least 2, because one credit
per rank is held back.

``desc_slot`` toggles per tenant at every descriptor, refused ones included,
and ``sp_mg_desc`` at ``ITEM_END`` counts every ``ITEM_BAG`` of the
descriptor.

Order trace
-----------

Every pushed row of a deterministic bag is also written to the tenant's order
trace in the merge on ``sp_mg_trace``, in index order, with its destination
and the bag's rank slot there (up to four lanes per cycle, packed from lane 0,
one tenant per cycle). The trace-full flag stops the tenant at selection, and
the close token then sends its open packets, so the ranks can return the
terms that free the trace.

Checks and tests
----------------

``cnmp_host_splitter_chk`` asserts that a credit is taken exactly for every
packet and end-only packet, that no credit count exceeds ``MBX_CREDITS`` or
goes below zero, that no channel queue overflows, that nothing is pushed to a
rank whose link is down, that rank slot picks find a reserved free slot, that
neither quota is exceeded, that every bag started is ended once, that no
tenant has more than two descriptors in progress, and that trace lanes are
packed.

The unit testbench in ``dv/unit/host_splitter`` models descriptor fetch,
the channel ports and the merge, and predicts every local row, weight,
destination and bag end from the interleave rules.

========================== =========================================================================
Test                       Traffic
========================== =========================================================================
``host_splitter_basic``    one tenant, SUM and WSUM over 24 ranks, empty bags
``host_splitter_random``   six tenants, every table, small credits and quotas, fetch gaps, refused
                            descriptors
``host_splitter_errors``   bad offsets, long bag, AXI error mid-bag, invalid pattern entry
``host_splitter_stall``    one tenant's credits held back while another shares its ranks
``host_splitter_rate``     long bags over 24 ranks with ready channel ports, index rate
``host_splitter_teardown`` teardown of a tenant in the middle of a bag
``host_splitter_link``     four link losses under traffic, of 40 to 400 cycles each
``host_splitter_credit``   two credits per rank and none returned, then teardown in the middle of
                            the bag
``host_splitter_reset``    reset under random traffic, then the basic traffic
``host_splitter_det``      deterministic bags of two tenants next to a default one, a merge that
                            takes no trace entry for 2,500 cycles so the trace fills, then stops of
                            open bags and a stop for a slot that holds none
========================== =========================================================================

Each test runs on seeds 1 and 7 with random initial state. The merge model
posts a completion once every bag of the descriptor is released and checks
the order trace entry by entry against the bag's indices.

``host_splitter_rate`` prints the cycles in which the tenant had items left
and popped none, by cause. The test's table puts 8 of its 32 pattern entries on
channel 0, whose port takes one entry per cycle, and its rank quota of 4 holds
short bags back while slot frees come up to 60 cycles after a bag's last
packet.
