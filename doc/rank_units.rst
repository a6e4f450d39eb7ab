Rank engine unit interfaces
===========================

The rank engine is a pipeline from the packet port to the accumulators and
back. Packets land in the mailbox, the scheduler picks a tenant, the decoder
expands its head packet into rows, the address generator splits rows into
bursts, each subchannel's DRAM scheduler issues them, read return checks ECC
and buffers whole bursts, and the reduction adds them into accumulator copies.
The result unit answers status and chunk reads. Every struct below is in
``cnmp_pkg``.

.. code-block:: text

   packet port -> mailbox/decoder -> addr_gen -> dram_sched[0,1] -> DRAM
                     ^  sched          |  alloc       | RD issue
                     |                 v              v
                  slots  <-------- read_return <- DRAM data
                     |                 | burst (valid/ready)
                  result <-- acc read -- reduce
                  regs (config to every unit)

Signals are named ``source_destination_meaning`` with the units ``mbx``
(mailbox and decoder), ``sched``, ``slots``, ``ag`` (address generator),
``ds`` (DRAM scheduler), ``win`` (window controller), ``rr`` (read return),
``rd`` (reduction), ``res`` (result) and ``regs``. Arrays indexed by
subchannel have two entries.

Configuration
-------------

``cnmp_rank_regs`` drives ``regs_cfg`` (``rank_cfg_t``), ``regs_tenant_cfg``
(16 x ``rank_tenant_cfg_t``) and ``regs_tables`` (64 x ``rank_table_t``) from
flops, and consumers register their own copies where timing needs it.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``mbx_regs_wr_valid``, ``mbx_regs_addr``, ``mbx_regs_wdata``
     - 1, 16, 32
     - mbx, regs
     - register write packet
   * - ``mbx_regs_rd_valid`` (with ``mbx_regs_addr``)
     - 1
     - mbx, regs
     - register read packet
   * - ``regs_res_rd_seq``, ``regs_res_rd_addr``, ``regs_res_rd_data``
     - 8, 16, 32
     - regs, res
     - last finished register read
   * - ``mbx_regs_proto_err_valid``, ``mbx_regs_proto_err_tenant``
     - 1, 4
     - mbx, regs
     - count one protocol error
   * - ``ag_regs_bounds_err_valid``, ``ag_regs_bounds_err_tenant``
     - 1, 4
     - ag, regs
     - count one refused row
   * - ``rr_regs_ecc_corr_valid``, ``rr_regs_ecc_corr_tenant``,
       ``rr_regs_ecc_corr_count``
     - 1, 4, 5
     - rr, regs
     - corrected beats of one burst
   * - ``rr_regs_ecc_uncorr_valid``, ``rr_regs_ecc_uncorr_tenant``
     - 1, 4
     - rr, regs
     - one burst with an uncorrectable beat

Mailbox, slots and scheduler
----------------------------

The mailbox takes ``ctl_rank_pkt_wr_*`` from the top. The slot table
(``cnmp_rank_slots``) holds ``slot_state_t`` for the 32 slots and each
tenant's open count for the quota check. The signals among the mailbox,
decoder, scheduler and slot table are in "Rank engine control units", and
those between the window controller and the DRAM schedulers in "Rank memory
path". Toward the rest of the rank:

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``mbx_ag_row_valid``, ``mbx_ag_row``, ``ag_mbx_row_ready``
     - 1, ``row_req_t``, 1
     - mbx, ag
     - one row or end-only marker per transfer, costs already reserved
   * - ``ds_sched_rq_free``
     - 2
     - ds, sched
     - one read queue entry left the queue
   * - ``rr_sched_rb_free``
     - 2 (count 0 to 2)
     - rr, sched
     - return buffer entries freed this cycle
   * - ``ag_sched_ret_valid``, ``ag_sched_ret``
     - 1, ``credit_ret_t``
     - ag, sched
     - reservations the row did not use
   * - ``slots_rd_open_valid``, ``slots_rd_open_slot``
     - 1, 5
     - slots, rd
     - a slot opened for a new bag, clear its reduction state
   * - ``slots_state``
     - 32 x ``slot_state_t``
     - slots, res, rd, ds and rr
     - tags and mode of every slot
   * - ``slots_res_free``, ``slots_res_tenant_idle``
     - 32, 16
     - slots, res
     - status bitmaps
   * - ``res_slots_free_valid``, ``res_slots_free_slot``
     - 1, 5
     - res, slots
     - last chunk read, last term popped, or a complete slot with nothing
       left to read (aborted, or deterministic with no term)
   * - ``mbx_res_credits``, ``mbx_res_fifo_empty``, ``mbx_res_epoch``
     - 16 x 8, 16, 8
     - mbx, res
     - status fields

Address generator to memory path
--------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``rr_ag_free_valid``, ``rr_ag_free_idx``
     - 1, 7
     - rr, ag
     - head of the return buffer free list
   * - ``ag_rr_alloc_valid``, ``ag_rr_alloc_meta``
     - 1, ``rb_meta_t``
     - ag, rr
     - take entry ``rr_ag_free_idx`` for a burst or a marker
   * - ``ag_rd_slot_alloc_valid``, ``ag_rd_slot_alloc_slot``
     - 1, 5
     - ag, rd
     - one more allocation for the slot, in the same cycle as the alloc
   * - ``ag_res_abort_end_valid``, ``ag_res_abort_end_slot``
     - 1, 5
     - ag, res
     - the abort end marker of an aborted slot is allocated
   * - ``ag_ds_req_valid``, ``ag_ds_req``
     - 2, 2 x ``rq_req_t``
     - ag, ds
     - burst for a subchannel's read queue, never refused
   * - ``ds_rr_rd_valid``, ``ds_rr_rd_idx``
     - 2, 2 x 7
     - ds, rr
     - RD issued for return buffer entry ``idx``, data following in RD order
   * - ``ds_rr_discard_valid``, ``ds_rr_discard_idx``
     - 2, 2 x 7
     - ds, rr
     - queued burst of an aborted slot dropped without an RD
   * - ``rank_dram_cmd_valid``, ``rank_dram_cmd``
     - 2, 2 x ``dram_cmd_t``
     - ds, top
     - DRAM command ports

Only the DRAM scheduler may drop a burst once its entry is allocated, and
only for an aborted slot. A marker allocation has no DRAM read and is filled
at once.

Read return to reduction
------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``rr_rd_valid``, ``rr_rd_burst``, ``rd_rr_ready``
     - 1, ``rr_burst_t``, 1
     - rr, rd
     - one filled burst, marker or poisoned burst, with INT scale and bias
       already as FP32

Default-mode entries are released in any order, and deterministic ones per
slot in allocation order.

Reduction and result
--------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - From, to
     - Meaning
   * - ``rd_res_complete``
     - 32
     - rd, res
     - end mark processed and every allocation of the slot added
   * - ``rd_res_error``, ``rd_res_cause``
     - 32, 32 x 4
     - rd, res
     - slot poisoned and its first cause
   * - ``rd_res_touched``
     - 32 x 4
     - rd, res
     - copies that hold a term
   * - ``rd_res_term_avail``
     - 32 x 7
     - rd, res
     - deterministic terms ready
   * - ``res_rd_acc_rd_valid``, ``res_rd_acc_rd_slot``, ``res_rd_acc_rd_word``
     - 1, 5, 3
     - res, rd
     - read word ``w`` (elements ``32w`` to ``32w+31``) of every copy
   * - ``rd_res_acc_rd_valid``, ``rd_res_acc_rd_data``
     - 1, 4 x 1024
     - rd, res
     - the four banks at address ``slot*8 + w`` (bank ``b`` holds copy
       ``(b - w - slot) mod 4``), exactly ``ACC_RD_LATENCY`` (3) cycles after
       the request
   * - ``res_rd_term_pop_valid``, ``res_rd_term_pop_slot``
     - 1, 5
     - res, rd
     - the head term of a deterministic slot was read out
   * - ``rd_res_term_head``
     - 32 x 6
     - rd, res
     - position of each deterministic slot's head term in 16-FP32 units
       (copy, word, half), applied one cycle after a pop
   * - ``rd_sched_term_free_valid``, ``rd_sched_term_free_slot``
     - 1, 5
     - rd, sched
     - one term place of the slot is free again, in the cycle after the pop

Accumulator reads from the result unit take priority over the reduction's
read-modify-write and see every add of a complete slot, including adds still
in the write-back buffer.
