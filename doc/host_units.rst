Host unit interfaces
====================

The host is a pipeline from the tenant rings to the channel ports and back
through the merge. Descriptor fetch owns the AXI read channels, the merge the
AXI write channels, and the registers APB and the doorbell slave. Every struct
below is in ``cnmp_pkg``.

.. code-block:: text

   s_axi_db, s_apb -> regs --cfg--> every unit
   m_axi AR/R <-> desc_fetch --items--> splitter --entries--> chan_port[0..11] <-> ch[c]
                                           |  bag start/end       | chunks, timeouts
                                           v                      v
                        m_axi AW/W/B <-> merge <------------------+

Signals are named ``source_destination_meaning`` with the units ``regs``,
``df`` (descriptor fetch), ``sp`` (splitter), ``cp`` (channel port, arrays of
12 indexed by channel) and ``mg`` (merge). A destination is numbered
``2*channel + rank``.

Configuration and status
------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``regs_cfg``
     - ``host_cfg_t``
     - regs, all
     - global control
   * - ``regs_tenant_cfg``
     - 16 x ``host_tenant_cfg_t``
     - regs, all
     - tenant configuration, teardown request, ``CQ_HEAD``
   * - ``regs_pattern``
     - 256 x ``pattern_entry_t``
     - regs, sp
     - interleave pattern table
   * - ``regs_tables``
     - 64 x ``host_table_t``
     - regs, df and sp
     - host table descriptors
   * - ``regs_df_sq_tail``
     - 16 x 32
     - regs, df
     - last doorbell value per tenant
   * - ``df_regs_sq_head``
     - 16 x 32
     - df, regs
     - descriptors fetched
   * - ``mg_regs_cq_tail``
     - 16 x 32
     - mg, regs
     - completion entries posted
   * - ``df_regs_err_valid``, ``df_regs_err``
     - 1, ``host_err_t``
     - df, regs
     - refused descriptor or AXI read error, logged for the tenant
   * - ``mg_regs_err_valid``, ``mg_regs_err``
     - 1, ``host_err_t``
     - mg, regs
     - aborted bag, logged for the tenant
   * - ``mg_regs_cpl_valid``, ``mg_regs_cpl_tenant``
     - 1, 4
     - mg, regs
     - completion entry posted (interrupt cause)
   * - ``mg_regs_bag_done_valid``, ``mg_regs_bag_abort_valid``,
       ``mg_regs_bag_tenant``
     - 1, 1, 4
     - mg, regs
     - per-tenant bag counters
   * - ``mg_regs_unsent_valid``, ``mg_regs_unsent_tenant``,
       ``mg_regs_unsent_bags``, ``mg_regs_unsent_cause``
     - 1, 4, 32, 4
     - mg, regs
     - bags of a descriptor that were never dispatched, added to
       ``BAGS_ABORTED`` and ``ERR_COUNT`` when its completion entry is built
   * - ``sp_regs_desc_valid``, ``sp_regs_desc_tenant``, ``sp_regs_desc_slot``,
       ``sp_regs_desc_index``
     - 1, 4, 1, 32
     - sp, regs
     - a descriptor starts in its descriptor slot, with its ring position
   * - ``mg_regs_stale_drop``
     - 3 (count 0 to 4)
     - mg, regs
     - chunks dropped by the tag check this cycle
   * - ``regs_cp_rreg_valid``, ``regs_cp_rreg_dest``, ``regs_cp_rreg_write``,
       ``regs_cp_rreg_addr``, ``regs_cp_rreg_wdata``
     - 1, 5, 1, 16, 32
     - regs, cp
     - indirect rank register access, taken by the port of ``dest / 2``
   * - ``cp_regs_rreg_done``, ``cp_regs_rreg_rdata``
     - 12, 12 x 32
     - cp, regs
     - indirect access finished (read data valid for a read)
   * - ``cp_regs_link_up``
     - 12 x 2
     - cp, regs
     - link start finished for the rank
   * - ``df_regs_tenant_idle``, ``sp_regs_tenant_idle``, ``mg_regs_tenant_idle``
     - 16 each
     - df, sp, mg to regs
     - no work or traffic of the tenant left in the unit
   * - ``cp_regs_tenant_idle``
     - 12 x 16
     - cp, regs
     - abort tenant sent and both ranks report the tenant idle

Teardown is done (``TSTATUS`` bit 0) once every idle bit of the tenant is set
after the request. The splitter and the channel ports log nothing, because
every bag they abort reaches the merge and is logged there once.

Descriptor fetch to splitter
----------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``df_sp_item_valid``, ``df_sp_item``
     - 16, 16 x ``host_item_t``
     - df, sp
     - head item of each tenant, held in flops
   * - ``sp_df_item_pop``
     - 16 (one-hot or zero)
     - sp, df
     - the splitter took the head item of the tenant

Descriptor fetch presents a tenant's new head item in the cycle after a pop,
so the splitter can take one item per cycle. A tenant's items arrive in this
order:

* ``ITEM_DESC`` with a ``desc_info_t``. With ``error`` set the descriptor is
  refused and no bag follows.
* Per bag an ``ITEM_BAG`` with a ``bag_info_t`` (``error`` for decreasing
  offsets or over 65,535 indices), then ``ITEM_IDX`` items of up to four index
  and weight pairs, the last with ``last``. An empty bag has no ``ITEM_IDX``.
* ``ITEM_END``, with ``error`` after an AXI read error, which the
  ``ITEM_IDX`` or ``ITEM_BAG`` before it carries as ``CAUSE_AXI_RD``.

Splitter to channel ports
-------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``sp_cp_valid``, ``sp_cp_entry``, ``cp_sp_ready``
     - 12, 12 x ``host_entry_t``, 12
     - sp, cp
     - at most one entry per channel queue and cycle
   * - ``cp_sp_credit_valid``, ``cp_sp_credit_rank``,
       ``cp_sp_credit_tenant``, ``cp_sp_credit_count``
     - 12, 12, 12 x 4, 12 x 8
     - cp, sp
     - mailbox credits returned by a rank
   * - ``cp_sp_slot_free_valid``, ``cp_sp_slot_free_rank``,
       ``cp_sp_slot_free_slot``, ``cp_sp_slot_free_tenant``
     - 12, 12, 12 x 5, 12 x 4
     - cp, sp
     - a rank slot may be given to a new bag
   * - ``cp_sp_link_up``
     - 12 x 2
     - cp, sp
     - the splitter sends nothing to a rank before its link is up
   * - ``sp_cp_tenant_done``
     - 16
     - sp, all cp
     - no further entry of the tenant will come from the splitter

The splitter decides every packet boundary. ``pkt_first`` opens a packet whose
credit is already taken, and ``pkt_last`` closes it after the entry.
``bag_first`` and ``bag_last`` become the header's ``first`` and ``last``.
``ENTRY_END`` is an end-only packet of its own, and ``ENTRY_CLOSE`` closes the
rank's open packet short without a row, so the port never waits for a credit.

Splitter to merge
-----------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``mg_sp_slot_valid``, ``mg_sp_slot``, ``mg_sp_gen``, ``sp_mg_slot_take``
     - 1, 8, 4, 1
     - mg, sp
     - next free merge slot and the generation it will carry
   * - ``sp_mg_bag_start_valid``, ``sp_mg_bag_start``
     - 1, ``bag_start_t``
     - sp, mg
     - slot taken for a bag, in the cycle of ``sp_mg_slot_take``
   * - ``sp_mg_bag_end_valid``, ``sp_mg_bag_end``
     - 1, ``bag_end_t``
     - sp, mg
     - expected sources of the bag, or empty, or aborted
   * - ``sp_mg_desc_valid``, ``sp_mg_desc``
     - 1, ``desc_track_t``
     - sp, mg
     - descriptor dispatched (at ``ITEM_END``, or at a refused ``ITEM_DESC``)
   * - ``mg_sp_release_valid``, ``mg_sp_release_tenant``
     - 1, 4
     - mg, sp
     - a merge slot of the tenant was freed (quota)
   * - ``mg_sp_stop_valid``, ``mg_sp_stop_tenant``, ``mg_sp_stop_slot``
     - 1, 4, 8
     - mg, sp
     - end the open deterministic bag of that merge slot with an abort
   * - ``mg_df_cpl_valid``, ``mg_df_cpl_tenant``
     - 1, 4
     - mg, df and sp
     - a completion entry of the tenant has posted (its B arrived)

The merge holds every slot's generation and bumps it when the slot is freed. A
descriptor's completion posts once ``sp_mg_desc`` has arrived and every bag it
counted has been written or aborted. A tenant has at most two descriptors
between descriptor read and posted completion, so descriptor fetch reads no
third one and the splitter holds a third ``ITEM_DESC`` until
``mg_df_cpl_valid`` names the tenant. Under teardown every descriptor read is
still announced and ended, so it posts.

Channel ports to merge
----------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``cp_mg_chunk_valid``, ``cp_mg_chunk``, ``mg_cp_chunk_ready``
     - 12, 12 x ``host_chunk_t``, 12
     - cp, mg
     - a chunk read from a rank, with its tags
   * - ``cp_mg_timeout_valid``, ``cp_mg_timeout``, ``mg_cp_timeout_ready``
     - 12, 12 x ``host_abort_report_t``, 12
     - cp, mg
     - a rank slot's partial was not read in time (``CAUSE_TIMEOUT``), or its
       bag was lost to a link start (``CAUSE_LINK``)
   * - ``mg_cp_abort_valid``, ``mg_cp_abort``
     - 1, ``host_abort_t``
     - mg, all cp
     - fence the bag's unread sources
   * - ``cp_mg_abort_ack``
     - 12
     - cp, mg
     - one pulse per abort from every port with a source in the set

The merge issues one abort at a time and frees the slot after the
acknowledgment of every channel in its source set. It takes up to four chunks
per cycle from different ports.

Deterministic terms
-------------------

Each port reports per rank slot the terms that status shows available on
``cp_mg_terms`` (24 x 32 x 7, already less every grant up to the previous
cycle), and the merge grants the next term of the destination that its order
trace names on ``mg_cp_term_grant_valid``, ``mg_cp_term_grant_dest`` (5 bits)
and ``mg_cp_term_grant_slot`` (5 bits). It grants at most one term per cycle,
only while its count is nonzero, and at most one term of a bag is granted and
not yet received. The port answers with the term's chunks 0 to ``dim/16 - 1``
in order, with ``term`` set.

The splitter writes the order trace through ``sp_mg_trace_valid`` (4),
``sp_mg_trace_tenant``, ``sp_mg_trace_dest`` (4 x 5) and
``sp_mg_trace_slot`` (4 x 5, the bag's rank slot at that destination), and
stalls a tenant while ``mg_sp_trace_full`` (16) is set.
