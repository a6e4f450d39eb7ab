Centaury-NMP verification
=========================

We verify the block at its top-level ports from the interface specification.
One transaction-level reference model predicts every result, and every test
compares the design against it or against an independent implementation.
Every test is self-checking, runs on a fixed seed with assertions on, and
prints ``TEST PASSED`` only after every check has run. Bound checker modules
assert the invariants in every test:

* every index is read once and added once;
* no command is issued outside a window or against a timing parameter;
* no read leaves the tenant's table;
* no quota is exceeded.

Testbenches
-----------

.. list-table::
   :header-rows: 1

   * - Testbench
     - Design under test and models
   * - ``dv/rank``
     - ``cnmp_rank_top`` with a host DDR5 controller model (packets, reads,
       windows, ECC injection) and one DRAM device model per subchannel that
       checks every timing and window rule
   * - ``dv/system``
     - ``cnmp_host_top`` with real rank engines (channel 0 in CI, all 12
       channels in the all-channel build), AXI4 memory with backpressure and
       error injection, APB and doorbell models
   * - ``dv/unit/host_chan_port``
     - one channel port with two ``cnmp_rank_top``, splitter and merge models
   * - ``dv/unit/host_merge``
     - the merge alone
   * - ``dv/unit/host_desc_fetch``, ``host_splitter``, ``rank_sched``, ``rank_dram_sched``, ``rank_reduce``
     - the hardest units alone, described in their unit notes
   * - ``dv/unit/fp``, ``dv/unit/lib``, ``dv/model``
     - FP units and Hsiao code against softfloatpy vectors, RAMs, FIFOs and
       arbiters against reference models, and the reference model itself

Reference model
---------------

The model is one package, ``cnmp_model_pkg`` in ``dv/model``, written from
the interface specification. The rank and system testbenches feed it every
packet, register access and descriptor as it is issued, and check every
response, vector and completion entry with its check functions.
``cnmp_rank_model`` models one rank over a sparse DRAM image, and
``cnmp_system_model`` the host with one rank model per destination over a
sparse AXI image. Unwritten bytes read as zero. FP32 arithmetic goes through
DPI-C to C ``float`` (built with ``-O2 -ffp-contract=off``), because Verilator
promotes ``shortreal`` to ``double``. ``chain_terms`` gives the index-order
chain and ``fold_terms`` four copies folded as ``(c0 + c1) + (c2 + c3)``.

A check function returns an empty string on a match and otherwise names the
stimulus, the expected value and the value seen. A default-mode chunk passes
when every element lies within the bound of the float64 sum of its slot's
terms (``n`` the row count), or equals ``fold_terms`` bit for bit.
Infinities, NaN, deterministic terms and header fields are compared exactly.

Model readings
~~~~~~~~~~~~~~

Where the specification leaves a choice, the model and its checks take the
reading below and accept nothing wider.

* ECC injection is tied to a burst address and applies to every read of it.
* The check accepts any cause that occurred in the bag as its first cause,
  because bounds and ECC errors are found at different pipeline points. A
  deterministic term must be flagged if it or an earlier term is poisoned,
  must be clean if the bag has no poison, and may be either otherwise. Data
  of a flagged default-mode partial or a poisoned term is not compared.
* ``term_seq`` is compared for deterministic terms only, and the other fields
  of status and empty responses are not compared.
* The chunk count of a slot is ``dim/16`` of its table when the first packet
  arrives, and at least one.
* ``term_avail`` at rest is the smaller of the terms left and the term
  capacity of the slot, ``1024/dim``.
* The default-mode bound adds ``(n+1)*2^-150`` for subnormal rounding, and
  infinity or NaN is accepted when ``sum(|w*x|)`` reaches the FP32 maximum.
  For MEAN the sum and the bound are divided by the bag length.
* ``wgt_ptr`` alignment is checked for WSUM only.
* The completion ``first_cause`` may be the cause of any aborted bag of the
  descriptor, because aborts are found out of bag order.
* After an AXI read error, only ``bags_written + bags_aborted = bags`` is
  checked.

Golden vectors
--------------

``dv/scripts/gen_golden.py`` writes fixed cases into
``dv/tests/cases/golden/`` with NumPy, ml-dtypes and softfloatpy, and checks
that every index-order chain lies inside the default-mode bound.
``model_golden_fresh`` reruns it and fails unless the output equals the
committed files.

.. list-table::
   :header-rows: 1

   * - Cases
     - Content
   * - ``r1_one_rank_det``, ``r1_two_ranks_det``, ``r1_one_rank_default``, ``r1_two_ranks_default``
     - design review R1: element 0 of five rows is 1.0 and four times
       2^-24. The chain gives 0x3F800000 and the fold on one rank 0x3F800001
   * - ``fp32_sum_one_rank``, ``fp16_wsum_two_ranks_det``, ``bf16_mean_four_ranks`` (and ``_det``)
     - FP formats, every op, empty bags and repeated indices
   * - ``int8_wsum_uneven_det``, ``int8_sum_two_bursts``, ``int4_sum_one_rank``, ``int4_wsum_three_bursts_det``
     - INT formats with scale and bias, an interleave region where one
       destination owns two entries, rows across the subchannel bit
   * - ``fp32_mean_full_row_det``
     - dim 256 on 1 KiB rows
   * - ``fp32_wsum_long_bag``
     - 400 indices with cancellation, the bound at its tightest
   * - ``fp32_specials_*``, ``fp16_specials_det``, ``bf16_specials_det``, ``int4_param_specials_det``
     - NaN (signaling and quiet), infinities, subnormals, -0.0, overflow and
       NaN scale or bias
   * - ``aborts_sum``
     - decreasing offsets, a bag over 65,535 indices, an invalid pattern
       entry, a local row past the rank's bound, a table of another tenant
   * - ``ecc_last_burst_det``
     - an uncorrectable error in the last burst of a deterministic bag, and
       corrected beats

``model_golden`` checks the model's predictions against every case, and every
check function must reject a wrong value (one ulp off, just outside the bound,
a wrong tag, flag, credit or completion field). ``model_rank`` checks the
rank model's protocol rules against values typed from the specification.

Test plan
---------

The tables name the tests as ``make test-<name>`` runs them. The unit
testbenches and their tests are in the unit notes. A known issue is marked
``KNOWN_FAIL`` in the ``tests.mk`` of its testbench.

Rank level
~~~~~~~~~~

Every rank test starts from random initial state and checks every chunk
against the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``rank_smoke``, ``rank_one_bag``
     - one tenant, one FP32 table, short bags, window always open
   * - ``rank_formats``, ``rank_row_sizes``, ``rank_page_cross``
     - every format at dim 16 to 256 in both modes under random windows, rows
       of 64 B to 1 KiB, rows starting one burst short of a page end
   * - ``rank_bags32``, ``rank_tenants16``
     - 32 bags of one tenant in flight, 16 tenants of random row shapes and
       weights
   * - ``rank_repeat_index``, ``rank_empty_bags``, ``rank_end_packets``
     - rows repeated up to 20 times, empty bags, end-only packets, both modes
   * - ``rank_random_2`` to ``_4``, ``rank_det_random_5`` to ``_7``, ``rank_mixed_8`` to ``_10``
     - 2 to 16 tenants of random quotas, depths, tables and ECC errors, with a
       quarter, all or half of the bags deterministic. Seeds 2, 5 and 8 add a
       random timing set and seeds 3, 6 and 9 special values
   * - ``rank_one_row_bags``, ``rank_one_row_full_queue``
     - one-row bags split across subchannels, the second with the other
       queue backlogged. A one-row chunk must equal its term
   * - ``rank_full_rate``
     - one- and two-row BF16 bags of dim 128 with concurrent chunk reads, no
       beat dropped, each data bus busy at least 70%
   * - ``rank_window``, ``rank_window_close``, ``rank_window_mid_row``
     - random grants and closes, 60 closes under 1 KiB rows with the bank
       state checked at every release, closes after an RD of a middle burst
   * - ``rank_window_handover``
     - the controller's own commands between windows, checked with the
       rank's by the device models
   * - ``rank_ecc_single``, ``rank_ecc_double``
     - single-bit errors in every beat position, double-bit errors in a
       parameter burst and in a deterministic bag's last burst
   * - ``rank_errors``, ``rank_bounds``
     - bounds and owner failures, packets without room, quota overrun,
       unknown slot, depth 0, other tenants unaffected
   * - ``rank_abort``, ``rank_reset``, ``rank_link_tag``
     - abort slot around the last packet and against an issued chunk read,
       abort tenant with rows in flight, reset rank and ``rst_n`` under
       traffic, packets before the first reset rank
   * - ``rank_invalid_table``
     - bags on a table not valid in both modes. Every chunk read is flagged
       with cause 2 and the slot stays complete until abort slot
   * - ``rank_registers``
     - every register at reset, written twice and read back, read-only and
       unmapped addresses, every counter after traffic
   * - ``rank_large_row_share``, ``rank_reentry``
     - 64-byte against 1 KiB rows at equal weight (share within 3 points of
       0.5), tenants that leave and rejoin during each other's turns
   * - ``rank_mailbox_depths``, ``rank_term_full``
     - every mailbox FIFO at its reserved depth with the window closed, every
       dim's term FIFO filled to ``1024/dim`` terms
   * - ``rank_fp_specials``, ``rank_epoch_wrap``, ``rank_shared_rows``
     - special values and overflow in every format, link tags 254, 255 and 1,
       two tenants' tables over the same rows
   * - ``rank_pick_rate``
     - a tenant of 64-byte rows at weight 15 and one of 1 KiB rows at weight
       1, every RD a row hit, so the bus stays busy only if the first tenant
       is picked back to back. Rows per cycle (0.941 with a pick in every
       cycle) and each data bus busy at least 0.70. The same shapes then run
       at equal weight on random rows, reported only
   * - ``rank_pick_next_packet``, ``rank_pick_alternate``, ``rank_pick_end_only``
     - packets in consecutive cycles or a few apart behind a head of one or
       two 64-byte rows, two tenants alternating cycle by cycle, and
       end-only packets, abort-marked ends and empty bags followed at once by
       the next bag
   * - ``rank_pick_term_ring``, ``rank_pick_quota``, ``rank_pick_mailbox_limit``
     - one row more than the one or two term places left, in consecutive
       cycles, at dim 16, 128 and 256, first packets past the slot quota
       right after the last slot opened, and mailbox FIFOs of depth 1 to 3
       kept full
   * - ``rank_pick_abort``, ``rank_pick_abort_tenant``, ``rank_pick_flush_first_burst``
     - abort slot and abort tenant in the cycle after the packets or a few
       cycles later, while rows are picked and another tenant streams, and a
       weight-1 tenant of 1 KiB rows flushed at its first pick with 15
       backlogged, whose next bag must get its first burst within 1,500
       cycles
   * - ``rank_pick_queue_room``, ``rank_pick_buffer_room``
     - tenants that keep both read queues or the return buffer full while
       three others stay backlogged. Every tenant gets bursts within 16,384
       cycles
   * - ``rank_ecc_param_burst``
     - double-bit errors in the parameter burst of INT8 and INT4 rows of two
       and three bursts, in both modes, beside a clean tenant. Every chunk of
       a default bag and every term from the poisoned row on carries cause 3
   * - ``rank_bus_busy``, ``rank_fairness``, ``rank_fairness_sliding``, ``rank_first_burst`` and its variants
     - the targets

System level
~~~~~~~~~~~~

The CI build has one channel with both ranks. The all-channel build has 12
channels, and its tests (``sys_all_channels``, ``sys_all_channels_rate`` and
the ``_all`` tests) run by name only. Every system test starts from random initial state and has two
cycle watchdogs, which name the step, the missing completion entries and the
reads in flight:

* the test watchdog, a budget set by each test and lowered with
  ``+watchdog=N``;
* the stall watchdog, after 20,000 cycles without a handshake at any port
  (status polls do not count).

The budgets of ``sys_example`` (600,000 cycles) and ``sys_accuracy``
(800,000) exceed their 300 s limit, so a slow run that does not stall stops on
the wall clock first. Every default-mode vector is also checked against the
bound alone, and the worst error is reported per format
(``sys_worst_error_over_bound_<format>``). On a rank reset the controller
model closes the rank's banks, ends its window and drops the reads not yet
answered. The reset, teardown and quota tests run a port monitor that checks
link start, counts packets against credits, and follows every rank slot until
its last read or, after an abort, until a status shows it free.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``sys_smoke``
     - six WSUM bags of BF16 dim 64 on one rank
   * - ``sys_example``
     - {op=WSUM, fmt=BF16, dim=128, table=7, bags=1024} over both ranks, bags
       of 1 to 16 indices
   * - ``sys_formats``, ``sys_accuracy``
     - every format at dims 16 to 256 and every op in both modes, and bags of
       200 to 400 indices within the default-mode bound
   * - ``sys_empty_repeat``, ``sys_det_repeat_empty``
     - empty bags and descriptors, rows repeated up to 12 times or alternating
       on the two ranks, every op, both modes. Every empty bag is +0.0
   * - ``sys_tenants``, ``sys_long_bag``, ``sys_ring_wrap``
     - four tenants at 1:2:4:8 with doorbells during the run, bags of 3,000,
       1,200 and 700 indices through a 256-index prefetch region, rings of 4
       and 2 entries rewritten once ``SQ_HEAD`` shows them fetched
   * - ``sys_bounds_abort``
     - an index past the table in a default and a deterministic bag. Only
       those bags abort
   * - ``sys_all_channels``
     - 12 channels, 16 tenants, every format and op, AXI backpressure, rates
       over the run and its busiest 1,024 cycles
   * - ``sys_all_channels_rate``
     - 12 channels, eight tenants of SUM bags with four 128-byte BF16 rows on
       every rank (96 index words and 96 chunks a bag), AXI and every
       controller ready at once. Both rates are reported against the design
       points with the port counts that hold them back, and not checked,
       because the splitter's bag start and end cycles bound these bags at
       96/26 = 3.69 index words per cycle
   * - ``sys_det_r1``
     - the R1 bag on one rank and over both, next to two reorderings.
       Element 0 must be 0x3F800000 and the model's fold must differ
   * - ``sys_det_long_spread``, ``sys_det_one_tenant_2000``
     - a 3,000-index FP16 WSUM bag over every rank (``RATE
       cycles_per_index``), and a 2,000-index bag with its first index alone
       on rank 0
   * - ``sys_det_ecc_last``
     - two flipped bits in the last burst of a bag's last row, beside a
       default-mode descriptor and a second tenant. Only that bag aborts
       (cause 3), one error is logged, and the rank ECC counters are exact
   * - ``sys_det_ecc_first_split``, ``sys_err_poison_splitting``
     - an uncorrectable first row of a 5,000-index or 2,000-index bag still
       being split, beside a tenant at a small merge quota
   * - ``sys_det_slow_reader``
     - a deterministic tenant with chunk reads held 48 cycles beside a
       default tenant whose share over 8,192 cycles stays within 3 points
   * - ``sys_det_random``
     - three tenants of mixed descriptors over tables of 64, 16 and 4 term
       places, random poll interval, ready rate and read hold
   * - ``sys_det_out_of_order``, ``sys_det_rank_speed``
     - ranks of different speeds, so later bags are ready first. Completions
       stay in descriptor order, and a vector is written before that of an
       earlier bag
   * - ``sys_det_rate``, ``sys_det_rate_all``, ``sys_det_formats_all``
     - the example call in deterministic mode over one channel and over 24
       ranks (``RATE cycles_per_index``), and every format and op over 24
       ranks
   * - ``sys_det_teardown``, ``sys_det_teardown_all``
     - tenant 0's deterministic descriptors torn down with bags in flight on
       every channel, while tenant 1 finishes bit-exact with no error
   * - ``sys_abort_last_chunk``
     - 576 one-chunk bags while ``TIMEOUT`` steps from 24 to 261 cycles, so
       that timeouts meet last chunks. ``ERR_COUNT`` equals the aborted count
   * - ``sys_mid_bag_switch``
     - tenant 1's index reads held mid-bag while tenant 2 runs 72 bags on the
       same channel and finishes
   * - ``sys_teardown``, ``sys_teardown_all``
     - tenant 0 torn down holding a slot at every rank. Every rank gets abort
       tenant and no later instruction, every fetched descriptor completes
       (cause 9) and every slot and credit comes back
   * - ``sys_rst_host``, ``sys_rst_rank``, ``sys_rst_both``
     - host ``rst_n`` for 3 to 30 cycles, rank 0's ``rst_n``, or both, under
       traffic. Bags at a reset rank may abort with cause 12, or 2 before its
       tables are written again, and no rank counts a protocol error
   * - ``sys_window_mid_row``
     - windows of 40 to 440 cycles under 1 KiB rows, with at least 10 closes
       inside a row (``sys_window_closes_mid_row``)
   * - ``sys_rank_quota``
     - rank quotas 1, 1, 2 and 4 and merge quotas 1, 2, 3 and 16, checked at
       every bag, with the three small quotas reached
   * - ``sys_reg_map``, ``sys_reg_rank_indirect``
     - every host register under random writes with strobes, the package
       against ``include/cnmp_regs.h``, and every rank register through
       ``RANK_REG_*``, absent destinations giving 0
   * - ``sys_reg_error_log``, ``sys_reg_counters``
     - each cause alone with every log register, ``IRQ_STATUS`` and ``irq``
       under every enable bit, and every counter of three tenants
   * - ``sys_err_isolation``
     - tenants 3, 7 and 11 of 16 hit a bounds error, an uncorrectable beat
       and a timeout (``TIMEOUT`` 5,000). Each logs one error, the others none
   * - ``sys_err_ecc_single``
     - single-bit errors in all 16 beat positions, data and check bits, both
       ranks and INT8 parameter bursts, ``ERR_ECC_CORR`` exact and
       ``ERR_ECC_UNCORR`` zero
   * - ``sys_err_axi_read``, ``sys_err_axi_write``
     - SLVERR or DECERR on descriptor, index, offset and weight lines and on
       output lines and completion entries. Only that bag or descriptor is
       affected
   * - ``sys_err_stale_reuse``, ``sys_err_gen_wrap``
     - a bag aborted while its rank 1 part waits behind a closed window, its
       merge slot reused or wrapped back to the old generation. No old chunk
       may come back, and the test fails if the reuse is not seen
   * - ``sys_err_r2``
     - ``col_bits`` 1 and an odd table base, so both bursts of every row sit
       on different subchannels, beside a tenant keeping one busy
   * - ``sys_err_protocol``
     - host rank quota 4 against the ranks' 1. ``ERR_PROTOCOL`` counts the
       drops, and the log holds the timeout and never cause 11

Every ``sys_err_`` test also checks ``STATUS`` and every ``TSTATUS`` idle at
the end and reports ``STALE_DROPS``.

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Covered by
   * - Window closing in the middle of a 1 KiB row
     - ``rank_window_mid_row``, ``rank_window``, ``sys_window_mid_row``
   * - Empty bags, bags that repeat an index
     - golden cases, ``rank_empty_bags``, ``rank_repeat_index``,
       ``sys_empty_repeat``, ``sys_det_repeat_empty``
   * - Uncorrectable error in a bag's last burst in deterministic mode
     - golden case ``ecc_last_burst_det``, ``rank_ecc_double``,
       ``sys_det_ecc_last``
   * - Partial of a timed-out generation arriving after its slot is reused
     - ``sys_err_stale_reuse``, ``sys_err_gen_wrap``, ``host_merge_stale``
   * - Tenant torn down with bags in flight on every channel
     - ``sys_teardown`` (both ranks of one channel), ``sys_teardown_all``

The tests that cover each design review row are named in the design review.

Targets
-------

Each target of the requirements is measured by the rank test named with it in
the README, and again at unit level:

* data bus busy by ``rank_dram_sched_perf``;
* burst share by ``rank_fairness`` (two back-to-back windows) and
  ``rank_sched_fair``, besides ``rank_fairness_sliding`` (every window on a
  1,024-cycle step over four windows' length);
* first burst, for BF16, INT4, the new tenant's rows on one bank, every
  tenant's rows on one bank and 1 KiB rows for the others, by
  ``rank_sched_first_pick`` and its ``_int4``, ``_slow`` and ``_refill``
  variants;
* window close by ``rank_window`` and ``rank_dram_sched_window``;
* results by ``model_golden`` for the model, and by ``rank_formats``,
  ``rank_det_random_5``, ``sys_det_r1`` and ``sys_accuracy`` for the design.

Cover points
------------

The cover points are cover properties and covergroups in two bound modules,
``cnmp_rank_cover`` and ``cnmp_host_cover``. ``make coverage`` takes the list
of points from these modules, so a point is added or renamed there and in the
table below together. Verilator merges the points of generate copies, so a
point asked for per tenant or per beat is written out once for each. A point
that no passed test hits fails, unless it stands in
``dv/coverage/cover_known.tsv`` with its reason.

.. list-table::
   :header-rows: 1

   * - Plan entry
     - Cover points
   * - Every format with every op, in both modes
     - ``cg_host_op_format.op_fmt_mode`` (30 bins, descriptors taken by the
       splitter), ``cg_rank_format.fmt_weighted_mode`` (20 bins, bursts
       entering the reduction, where SUM and MEAN are both unweighted)
   * - Dim 16 and 256, rows of 64 B and 1 KiB, INT parameters in a later
       burst
     - ``cg_rank_format.dim``, ``cg_rank_format.row``,
       ``cg_host_op_format.dim``, ``cp_int_param_later_burst``
   * - Bag length 0, 1, 4, 5 and over 64 (one to four copies and a copy
       wrap), empty bags, repeated index
     - ``cg_host_bag_length.length`` (bag starts at the merge, so lengths are
       per bag and not per rank), ``cp_empty_bag``, ``cp_repeat_index`` (an
       index equal to an earlier one of the same bag in the same item or the
       item before)
   * - Bags spread over 1, 2 and 24 ranks
     - ``cp_bag_ranks_1``, ``_2``, ``_24`` (written bags by the sources of
       their bag end)
   * - The same row in two tenants' bags
     - ``cp_same_row_two_tenants``
   * - Deterministic term FIFO full at every dim from 16 to 256
     - ``cp_term_fifo_full_dim16`` to ``_dim256``, one per multiple of 16
   * - Every cause code from 1 to 13 in a completion entry or error log,
       except cause 11, which a rank counts only in its own ``ERR_PROTOCOL``
     - ``cp_cause_<name>_logged`` for each cause written to the error log by
       the descriptor fetch or the merge (``bounds``, ``owner``, ``ecc``,
       ``timeout``, ``axi_rd``, ``axi_wr``, ``offsets``, ``bag_len``,
       ``teardown``, ``desc``, ``link``, ``abort``, for example
       ``cp_cause_link_logged``), ``cp_cause_protocol_counted`` for a
       packet that a rank drops and counts in ``ERR_PROTOCOL``, and
       ``cg_rank_cause`` for the causes of the rank's error responses
   * - Window close in the middle of a row, with open banks and with none,
       close sampled in the cycle an ACT is selected
     - ``cp_window_close_mid_row``, ``cp_window_close_banks_open``,
       ``cp_window_close_banks_closed``, ``cp_window_close_act_select``
   * - Corrected error in each of the 16 beat positions, uncorrectable error
       in a deterministic bag's last burst, in a row's only burst and in the
       parameter burst of a longer INT8 or INT4 row
     - ``cp_ecc_corrected_beat_0`` to ``_15``,
       ``cp_ecc_uncorr_det_last_burst``, ``cp_ecc_uncorr_only_burst``,
       ``cp_ecc_uncorr_param_burst_int8``, ``cp_ecc_uncorr_param_burst_int4``
   * - Wrap of the credit counter (256), the generation (16), the epoch
       (skipping 0), the submission ring and the completion ring with its
       phase flip
     - ``cp_credit_wrap``, ``cp_generation_wrap``, ``cp_epoch_wrap``,
       ``cp_submission_ring_wrap``, ``cp_completion_ring_phase_flip``
   * - Slot quota reached, every mailbox FIFO at its reserved depth, tenant
       with depth 0, chunk read of a slot that is not complete
     - ``cp_slot_quota_reached``, ``cp_mailbox_at_depth_t0`` to ``_t15``,
       ``cp_mailbox_depth_zero``, ``cp_chunk_read_not_complete``
   * - Both read queues full, the return buffer full, one entry left in a
       read queue or the return buffer, the row-hit cap reached
     - ``cp_read_queues_both_full``, ``cp_read_queue_full_sc0`` and ``_sc1``,
       ``cp_return_buffer_full``, ``cp_read_queue_one_left_sc0`` and
       ``_sc1``, ``cp_return_buffer_one_left``, ``cp_row_hit_cap_sc0`` and
       ``_sc1``
   * - Each timing parameter the binding constraint of some command
     - ``cp_binding_t_rcd``, ``_t_rp``, ``_t_ras``, ``_t_rc``, ``_t_ccd_s``,
       ``_t_ccd_l``, ``_t_rrd_s``, ``_t_rrd_l``, ``_t_faw``
   * - Stale generation arriving after its slot is reused, two chunks for one
       merge chunk in one cycle, abort slot against an issued chunk read
     - ``cp_stale_gen_after_reuse``, ``cp_two_chunks_one_merge_chunk``,
       ``cp_abort_slot_chunk_read_issued``
   * - A term count of zero with its slot open, an abort against a bag's
       last chunk
     - ``cp_term_count_zero_open``, ``cp_abort_last_chunk``
   * - Teardown with bags in flight on every channel
     - ``cp_teardown_every_channel``
   * - AXI backpressure seen by the host (stalls on AR, AW and W, gaps between
       the R beats of a burst, B responses that the memory delays, and B held
       while the host is not ready), ``rresp`` and ``bresp`` errors, a full
       completion ring holding back only its own tenant
     - ``cp_axi_ar_backpressure``, ``cp_axi_aw_backpressure``,
       ``cp_axi_w_backpressure``, ``cp_axi_r_valid_gap``,
       ``cp_axi_b_delayed``, ``cp_axi_b_backpressure``,
       ``cp_axi_rresp_error``, ``cp_axi_bresp_error``,
       ``cp_completion_ring_full_other_posts``
   * - Zero of both signs, subnormal, infinite and NaN inputs (signaling and
       quiet) in every format, and a result that overflows to infinity
     - ``cp_fp_<kind>_<format>`` for the kinds ``pos_zero``, ``neg_zero``,
       ``subnormal``, ``inf``, ``nan`` and ``overflow`` and the formats
       ``fp32``, ``fp16``, ``bf16``, ``int8`` and ``int4`` (30 points)

Some points need a rule to be observable in one cycle:

* A timing parameter binds a command when the command issues exactly that
  many cycles after the command that starts it, for example an RD ``tRCD``
  cycles after the ACT of its bank. ``tCCD_S`` and ``tRRD_S`` count only when
  the command before was in another bank group, and ``tFAW`` is measured from
  the fourth ACT back.
* A close is in the middle of a 1 KiB row when the last RD of a subchannel
  was neither among the first two nor the last two bursts of such a row.
* A stale chunk is one that the merge drops for its generation, which the
  design only sees once the slot has been given again.
* A ring wraps when its head or tail index returns to entry 0, and the
  completion ring's phase flips there.
* A deterministic slot's term FIFO is full when ``term_avail`` times the
  slot's dim is at most 1,024 and one more term would not fit.
* The same row is read for two tenants when a read queue request goes to a
  DRAM location (subchannel, bank group, bank, row and column) whose last
  request was for another tenant.
* Abort slot meets an issued chunk read when the packet arrives in the cycle
  of a chunk read of that slot, or while such a read has no response yet.
* A term count of zero with its slot open counts the first term of a
  deterministic slot whose term count fell to zero while the slot stayed
  open and was not aborted.
* An abort meets a bag's last chunk when a timeout report, another source's
  flagged chunk or a teardown start reaches the merge within two cycles of
  the chunk that completes a default-mode bag.
* An input kind is taken as a burst enters the reduction: the elements below
  ``dim`` for FP32, FP16 and BF16 rows, and the scale and bias for INT8 and
  INT4 rows (an FP16 subnormal parameter arrives as an FP32 below 2^-14). A
  result overflows when a chunk without ``error`` holds an infinity while no
  element, parameter or weight of its slot was infinite or NaN since the slot
  became active.
* The host keeps ``rready`` high, so R backpressure is taken as a cycle
  without ``rvalid`` after a beat that was not its burst's last.
* Two chunks for one merge chunk count when both are offered in one cycle,
  whether or not the merge takes them in that cycle.
* The teardown point takes every channel of the build, which in the CI build
  is both ranks of channel 0 (``sys_teardown``). ``make coverage`` merges the
  data of ``sys_teardown_all`` when that test has passed in the same build
  folder.

Hits of ``cnmp_host_cover`` in the merge unit testbench do not count for the
host top, because an idle port could make a point count a tie-off.

Formal proofs
-------------

``make formal`` runs SymbiYosys on one harness per unit in ``dv/formal/``. A
harness constrains the unit's inputs with assumptions, keeps the ghost state
its properties need and asserts them. Each property stands again as
concurrent SVA in a bound checker that every Verilator test of the unit runs.
The merge slot, release order, DRAM scheduler and credit harnesses read a copy
of ``cnmp_pkg`` with smaller sizes and stop elaboration on any other sizes. A
small size must leave a spare value in its index field, because the RTL
compares indices against casts such as ``DEST_W'(NUM_DEST)``, so the merge
harness uses 4 destinations in a 3-bit source field.

A ``prove`` task is complete by k-induction, a ``bmc`` task holds up to its
depth from reset, and a ``cover`` task fails unless every cover statement is
reached within its depth. The check name gives the kind and depth (for
example ``formal-rank_dram_sched_rules-bounded14``). A proof that fails, ends
UNKNOWN or ERROR, or runs past ``FORMAL_TIMEOUT`` (900 s) fails.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Configuration
     - Kind
     - SVA in the tests
   * - ``rank_sched_credits``
     - Read queue and return buffer free counts equal their size less the
       entries picked and not given back, and every pick is of a backlogged
       tenant.
     - 16 tenants, any weights, rows of 1 to 16 bursts and markers, any
       return pattern
     - complete, depth 2
     - ``a_rq_capacity``, ``a_rq_not_negative``, ``a_rb_capacity``,
       ``a_rb_not_negative``, ``a_pick_backlogged``
   * - ``rank_sched_deficit``
     - Every signed deficit stays from -32 (one early row from one row of
       debt) to 45 (a carry of 15 and a quantum of 30).
     - as above
     - complete, depth 6
     - ``a_deficit_bound``
   * - ``rank_sched_first_pick``
     - A tenant backlogged from idle gets its first row within 40 cycles,
       with at most 112 rows of others picked meanwhile (two turns of 45
       bursts and one early row of every other tenant).
     - 3 tenants at weights up to 7, mailbox room always, credits back in the
       next cycle
     - bounded, depth 45
     - ``a_first_pick_bound`` (rows of others)
   * - ``rank_mailbox_order``
     - Packets are written only inside their tenant's region and refused for
       room only when it is full, no FIFO passes its depth, no slot quota is
       exceeded, and a tracked packet reaches the head intact after exactly
       the packets ahead of it.
     - 2 tenants in regions of 1 to 3 entries, slot quota up to 2, rank
       slots 0 to 3, up to 2 entries per packet, 8-bit RAM words
     - bounded, depth 6
     - ``a_push_in_region``, ``a_refuse_own_full``, ``a_pop_in_order``,
       ``a_queued_count``, ``a_count_range``, ``a_quota``
   * - ``rank_mailbox_entries``
     - The order properties, and the registered head entry and entry after
       the head equal the entries they stand for. Depth 8 lets a FIFO of
       three entries pop its third (step 7).
     - as above
     - bounded, depth 8
     - ``a_head_entry``, ``a_next_entry``
   * - ``rank_mailbox_flags``
     - The decoder's registered head flags (slot aborted, term fits, marker
       on offer) and ``mbx_sched_ready`` equal a lookup of the slot table and
       term rings in every cycle. The slot of a queued packet neither opens
       nor frees in the cycle of its flags. The pick in flight is carried out
       only for a tenant with a queued packet, at the cost that was offered,
       an offered marker is still live, and no term ring passes its 64
       halves.
     - as above, term places given back in any pattern
     - bounded, depth 8
     - ``a_marker_flags``, ``a_aborted_flags``, ``a_ready_flags``,
       ``a_head_slot_stable``, ``a_pick_has_row``, ``a_pick_cost``,
       ``a_marker_live``, ``a_ring_bound``
   * - ``rank_rr_release_order``
     - The bursts of each deterministic slot go to the reduction in
       allocation order, each once, and a poisoned, uncorrectable or
       discarded burst leaves in its own place with the poison flag.
     - 4 buffer entries, 4 rank slots (2 deterministic), 3-bit allocation
       numbers, no INT rows
     - bounded, depth 10
     - ``a_release_in_order``, ``a_release_poison_in_place``
   * - ``rank_dram_sched_rules``
     - No command outside a window, no ACT after a close request, every
       timing parameter met, RD only to the open row, every bank closed while
       released, and at most four reads pass an older miss of their bank
       between two row changes.
     - one subchannel with the window controller, 8 queue entries (6
       queued), 2 bank groups of 2 banks, 2 rows, timing values 1 to 5 (tFAW
       up to 10), hit cap 4
     - bounded, depth 14
     - ``a_in_window``, ``a_act_allowed``, ``a_trcd`` to ``a_tfaw``,
       ``a_closed_outside_window``, ``a_row_hit_cap``
   * - ``host_mg_slots_ownership``
     - An offered slot is free and carries its generation, a bag goes to the
       writer or the abort unit once, and a chunk is added only to a held
       slot of its own tenant with the current generation.
     - 2 slots, 1-bit generation, 2 tenants, 4 destinations, 4 lanes
     - complete, depth 4
     - ``a_offer_slot_free``, ``a_start_slot_free``, ``a_free_owned``,
       ``a_chunk_owner``
   * - ``host_cp_poll_credits``
     - The credits taken from a status never pass what the rank has counted,
       which never passes the packets sent, and every return is of at least
       one credit.
     - one rank's poll unit, one mailbox of packets outstanding, a link
       start drain of 4 cycles
     - complete, depth 3
     - ``a_credit_within_sent``, ``a_credit_positive``

The merge proof closes at depth 4 with 14 helper invariants that tie the slot
table to the ghost state. They name harness state and have no SVA copy. A
generation update that no longer advances on a free fails the induction step
at ``a_gen_uses``, which shows that they are not vacuous. Each harness with a
small configuration also has a cover task.

=================================== ================================================================
Cover task                          Events, with the step at which each is first reached
=================================== ================================================================
``host_mg_slots_reach``, depth 16   a chunk accepted (3), a slot taken again after its free (8), a
                                     slot whose generation has wrapped taken for its third use (14)
``rank_rr_release_reach``, depth 10 an entry allocated again (5), a poisoned data burst released
                                     (6), the second release of one slot (7)
``rank_dram_sched_reach``, depth 16 PREA (3), RD (5), a bank at its row-hit cap of four reads past
                                     an older miss (12), a PRE that the cap forced while hits of the
                                     open row still waited (13)
``host_cp_poll_reach``, depth 24    a credit return taken by the splitter (20), and one taken while
                                     a packet of the same tenant is still uncounted at the rank (20)
=================================== ================================================================

Every event of the release and DRAM covers falls inside the depth of its
bounded proof. Neither abc pdr nor k-induction with helper invariants
converged on the bounded harnesses. The mailbox harness has one more cover
task, ``flags_reach``, outside ``make formal``. A refill fetched from the
wrong entry fails the entry task at step 7 and ``a_next_entry`` in
``rank_random_2``, but not the order proof at depth 6.

The small configurations leave out the following:

* The first-pick proof holds for three tenants at weights up to 7, so the
  1,500-cycle target with 15 tenants stays with the tests. Its bound allows
  two turns of others, because a tenant chosen as next in the cycle before
  the newcomer was marked new takes its turn first.
* The mailbox proofs cover two tenants and four rank slots. The refill of
  the entries after the head holds only while a tenant's region lies within
  the 128 entries, as the specification requires.
* The release proof has no INT rows and no default-mode release, and its
  depth reaches an entry reuse but not a wrap of the 3-bit allocation
  numbers.
* The DRAM proof has the other subchannel answering PREA at once and no
  discards, and its depth holds one row-hit cap of a bank, not two.
* The merge proof is of the slot table alone, with its neighbours modeled
  by their port contracts. The full 256 slots and 4-bit generation are
  checked by the same properties as SVA in the tests.
* The credit proof is of one rank's poll unit. The splitter's counters are
  checked by ``a_credit_no_underflow`` and ``a_credit_bound`` in the tests
  only.

Coverage
--------

``make coverage`` runs no simulation. It merges the data files that the passed
tests wrote from builds with ``--coverage-line --coverage-user``, and prints
the line and branch figures of both tops (floor 90%), the missed lines and
branches (``BUILD_DIR/coverage/<top>.missed``) and every cover point, one
check each. ``dv/coverage/coverage.vlt`` turns line points off in the
checkers, cover modules and testbenches.

A coverage point is a source position (file, line, column, kind and arm), and
its hits are summed over every instance in every testbench. A top owns the
points inside its instances, in files under ``rtl/`` outside ``rtl/*/chk/``,
so the common library counts in both tops.

* A line is a source line that a line or branch point spans, as in the ``DA``
  records of ``coverage.info``, and it is hit when any of its points is.
* A branch is one arm of a decision, counted from the points that
  ``--coverage-line`` gives every arm. An arm of an ``if``, ``else if`` or
  ``else`` and every ``case`` item (``default`` included) is a line point
  named ``if``, ``elsif``, ``else`` or ``case``, or a branch point named
  ``if`` or ``else``. An ``if`` without ``else`` gets a second branch point
  for its implicit ``else``. A conditional operator that forms a whole
  right-hand side or one arm of another gets ``cond_then`` and
  ``cond_else``, and one inside a larger expression is not counted. A
  ``case`` without ``default`` counts its items only. The ``BRDA`` records
  group points by line, so the branch figure is not taken from them.

Expression and toggle coverage are off. Every exclusion is a row of
``dv/coverage/exclusions.tsv`` with its reason, and one that matches no point
fails both figures of both tops. The only rows are the two behavioral RAM
models, which are not in the netlist. Covergroup bins are read from the data
file, because ``get_coverage()`` returns 0 in Verilator 5.052.

Planted bugs
------------

Planted one-line bugs show that the bound checkers, model checks and target
monitors fire. ``dv/planted/planted_bugs.tsv`` holds one row per bug (file,
old and new text, the check that must fire, test, last result).
``make planted`` applies each row to a ``git archive`` copy and runs its test,
outside CI. A bug is caught only when its test fails on a checker assertion,
a model check, a monitor figure or the cycle watchdog.

* ``ds_window`` is not caught. By reasoning the edit changes no command,
  because an ACT also needs ``win_ds_act_allow``, an RD or PRE needs an open
  bank, and every bank is closed outside a window. No equivalence check has
  been run, and ``ds_act_close`` is planted on the window rule instead.
* ``sched_new_first`` is caught only by ``rank_first_burst_large_rows``,
  whose new tenant at weight 1 needs four quanta for its eight-burst rows.
  Plain deficit round robin reaches the new tenant of ``rank_first_burst``
  within two rounds (538 to 980 cycles).
* ``regs_tras_reset`` is caught only by the figure of ``rank_window_close``,
  because ``a_last_command_bound`` applies only under the default timing set,
  which this bug changes.
* No bug is planted for ``a_chunk_once``. The merge drops a repeated chunk
  before the checker would count it, so by reasoning no one-line fault in the
  merge alone reaches it.

Mutants
-------

A mutant is a one-line RTL change, applied to its own copy of the design and
run against one test. ``dv/mutants/mutants.tsv`` has one row per mutant (unit,
class, file and line, old and new text, test, waiver reason and last result).
``dv/mutants/run_mutant.sh`` extracts the committed tree into a copy, replaces
the old text once on the line nearest the recorded one, and runs
``make test-<test>`` in the copy. An edit that moves a mutated line must
update the row.

A mutant passes when it is killed (its test fails on a checker assertion, a
model or testbench check or the cycle watchdog), proved equivalent (its row
names ``eqy`` and ``dv/mutants/<id>.eqy`` proves it), or waived with the
reason in its row. More than two waivers fail every waived row. A passing
test, a build failure and the wall-clock limit are never a kill. A row fails
when its old text is not found, its new text leaves the file as it was, or
its test is a known issue.

The lines were drawn once, at commit e4a2f24, with
``dv/mutants/candidates.sh <files of the unit> | shuf`` per unit, without a
seed. A candidate is an ``assign``, an assignment, an ``if`` or ``case``
condition, a case item or a ``return`` outside the reset branch of a flop.
The 30 mutants were shared among the units by candidate count (largest
remainder), leaving out the tops and the generated reciprocal table, and each
shuffled list was walked from the top into a control share (valid, ready,
enable, state, flag, count, pointer or condition) and a datapath share, so 15
of the 30 are control. The fault is an inverted condition, an off-by-one, a
wrong operand or bit, a stuck value or enable, or a dropped term.

========================== =========== ======= ============================
Unit                       Candidates  Mutants Testbench of the tests
========================== =========== ======= ============================
Host descriptor fetch      549         4       ``tb_host_desc_fetch``
Host splitter              567         4       ``tb_host_splitter``
Host channel port          548         4       ``tb_host_chan_port``
Host merge                 620         4       ``tb_host_merge``
Host registers             310         2       ``tb_host_regs``
Rank mailbox and decoder   238         1       rank testbench
Rank scheduler             134         1       ``tb_rank_sched``
Rank address generator     134         1       rank testbench
Rank DRAM scheduler        217         1       ``cnmp_rank_dram_sched_tb``
Rank read return           144         1       ``tb_rank_read_return``
Rank reduction             217         1       ``tb_rank_reduce``
Rank result and registers  244         2       rank testbench
Common library             107         1       ``tb_fifo``
FP units                   397         3       ``tb_fp_dequant``, ``tb_fp_mul``
========================== =========== ======= ============================

A host unit's files are those of its prefix (``cnmp_host_df_``, ``_sp_``,
``_cp_``, ``_mg_``, ``_regs``) with its top module. In the rank, the
scheduler includes ``cnmp_rank_slots``, the DRAM scheduler
``cnmp_rank_ds_*`` and ``cnmp_rank_window``, the reduction
``cnmp_rank_rd_*``, ``cnmp_rank_unpack`` and ``cnmp_rank_acc``, and the
result unit ``cnmp_rank_res_fold`` and ``cnmp_rank_regs``. The rank rows name
the shortest rank test that kills them.

* ``cp_last_chunk`` frees a slot on an empty response, which a rank gives
  after a rank reset that the port has not yet seen.
  ``host_chan_rank_reset_read`` resets rank 1 once a dim-16 slot shows
  complete, and ``a_free_not_held`` fires.
* ``df_beat_error``, a waived row, passes the beats that follow a failed beat
  of a head read to the prefetch. The prefetch counts fill, errors and the
  offsets frontier only while the stream error is clear, and the failed beat
  itself, or the pop that makes its read head, sets that error one cycle
  before any later beat of the read. The error is cleared only by a drain,
  which waits until every read of the tenant has retired, so the fault
  cannot be seen at the descriptor fetch ports. This is argued, not proved,
  because an equivalence check over matched registers does not hold the
  invariant between the read contexts and the stream state.
* ``mb_pick_row`` drops the marker check from the decoder's row pick of the
  registered scheduler pick, and ``rank_abort`` kills it on
  ``a_pick_outcome``.

Synthesis
---------

``make synth`` synthesizes each top with the OpenROAD flow's Yosys script for
ASAP7 (slang front end, RAMs on fakeram7 and fakeregfile macros) and times it
with OpenSTA at 1,876 ps at the slow corner, with input and output delays of
20% of the period on every port. Each run writes ``synth_summary.txt`` under
``build/synth/reports/asap7/<design>/base/``.

The rank is synthesized in one hierarchical run (``SYNTH_HIERARCHICAL = 1``,
keeping every module above 1,000 NAND2 equivalents), because a flat top is
one ABC call that does not finish in 40 minutes on the reduction datapath
alone. Instance caching in the slang front end maps the 32 lanes once.

The host is built bottom-up, because it has not finished as one Yosys run on
this machine. Each part named in ``SYNTH_HOST_PARTS`` (the channel port once,
the descriptor fetch, the splitter, the host registers, and the merge's
input, slot, trace, order, adder and writer units) is synthesized alone at
its defaults in a flow run of its own, and the top is synthesized with the
parts as black boxes (``SYNTH_BLACKBOXES``), up to ``SYNTH_JOBS`` runs at a
time. ``syn/cnmp_stitch.py`` joins the netlists into one and fails unless
every instantiated module is defined once and every pin of an instance is a
port of its module. The stitched netlist takes the place of synthesis in the
flow (``SYNTH_NETLIST_FILES``) and is timed whole by OpenSTA, so every path
between parts is timed as in a whole run. Logic is not optimized across a
part boundary, so the channel number on each channel port's input is not
propagated into the port.

================= ============ =============== ====== ==========================
Top               Cells        Cell area (µm²) Macros Run
================= ============ =============== ====== ==========================
``cnmp_rank_top`` 1,227,101    157,575         34     79 min on a loaded machine
``cnmp_host_top`` not measured                        bottom-up run not finished
================= ============ =============== ====== ==========================

The slack of each top is in the README's results. The rank run was made
with the registered pick. Its 399 failing endpoints all start at the
mailbox's FIFO counts and end in the scheduler's deficit, read queue and
return buffer credit registers (43 to 44 levels). A count bit reaches the
decoder's flags for the scheduler through six fanout buffers, and the flags
leave the decoder at about 810 ps, which leaves the scheduler's charge and
credit update too little of the period. Before the registered pick the
whole rank missed by 420.6 ps on 1,568 endpoints, on the loop from a count
through the pick back into the decoder (41 to 42 levels), and that loop is
gone.

``SYNTH_RANK_UNITS`` and ``SYNTH_HOST_UNITS`` run named modules alone from
the configuration and constraints of their top, for example
``make synth-rank_acc SYNTH_RANK_UNITS=cnmp_rank_acc``. The port delays stand
in for the neighbouring units, so a path that crosses units is timed only in
a whole-top run. Each row below is one run at a commit after which the unit's
RTL has not changed.

=========================================== ======= ======= ========== ====== ==========
Unit, synthesized alone                     Tree    Cells   Area (µm²) Macros Setup slack
=========================================== ======= ======= ========== ====== ==========
``cnmp_host_regs``                          8579a6b 112,276 14,427     0      +420.4 ps
``cnmp_host_chan_port``                     303dadf 94,601  12,630     9      +112.0 ps
``cnmp_host_df_rings``                      c4814eb 57,339  7,984      6      +418.4 ps
``cnmp_host_mg_in``                         f1275ff 72,374  11,024     0      +30.0 ps
``cnmp_host_mg_det``                        a8f0bd5 169,880 20,879     0      +442.8 ps
``cnmp_rank_mailbox``                       7b748d9 92,160  10,790     10     +109.2 ps
``cnmp_rank_decoder``                       7b748d9 48,739  not given  0      +244.6 ps
``cnmp_rank_sched``                         e1a66ec 12,618  1,612      0      +176.8 ps
``cnmp_rank_read_return``                   1d1be93 136,653 20,232     8      +281 ps
``cnmp_rank_regs``                          1d1be93 50,361  6,522      0      +798 ps
``cnmp_rank_addr_gen``                      7335e6d 15,714  1,547      0      +757 ps
``cnmp_rank_window``                        7335e6d 113     19         0      +1,082 ps
``cnmp_fp_dequant`` (per lane)              667e08c 5,104   606        0      +379 ps
``cnmp_fp32_mul`` (per lane)                667e08c 5,607   672        0      +367 ps
``cnmp_fp32_add`` (lane, fold and merge)    667e08c 2,596   309        0      +598 ps
=========================================== ======= ======= ========== ====== ==========

Area is that of the standard cells, without macros. The DRAM scheduler,
``cnmp_rank_acc``, ``cnmp_rank_unpack``, ``cnmp_rank_rd_slots``,
``cnmp_rank_rd_step`` and ``cnmp_rank_slots`` have changed since their last
unit run and have not been synthesized alone on the present tree, and the
descriptor fetch, the splitter and the merge have not been synthesized whole
as units.

We place a table on macros where it is read and written at one index per
cycle and is larger than the 4,096 bits that the RAM wrapper keeps in flops.
Of the largest host units only the next descriptor of each tenant in the ring
state qualified, which took ``cnmp_host_df_rings`` from 79,804 to 57,339
cells. The merge input buffers hold only the header fields that the merge
reads, which took ``cnmp_host_mg_in`` from 81,871 to 72,374 cells. The rest of
the ring state, the host registers and the channel port are read at every
entry at once or are smaller than 4,096 bits, so they stay in flops.

The worst path of the host registers (18 levels) runs from the merge's bag
tenant into a log counter. The channel port missed by 782 ps before its poll
compare was registered, on a 54-level path from ``POLL_INTERVAL`` through the
request select into the slot table, and its worst path is now 36 levels from
a slot state into the chunk place counter. The worst path of the merge order
unit runs from ``slots_det_cancel`` through the grant pick to a context's
output (22 levels). The worst paths of the mailbox (30 levels, from
``sched_mbx_pick_tenant`` to ``mbx_res_credits``) and of the scheduler start
at the other unit's outputs after the 20% input delay, although in the whole
top the pick comes from a flop.

Layout
------

``make pnr`` lays out the units of ``PNR_RANK_UNITS`` and ``PNR_HOST_UNITS``
(``syn/pnr.mk``) one at a time with the stock OpenROAD flow, from the
configuration and constraints of their top, because neither top fits the
flow's run time and memory whole.

* A unit is synthesized flat for layout.
* The floorplan is sized at 40% core utilization with a placement density of
  0.60, and macros get a halo of 2 µm. ``cnmp_rank_rd_step`` is set to 25%,
  because at 40% its 2,455 pins do not fit the 2,016 pin sites.
* Hold is repaired with a margin of 20 ps, because the flow repairs it on
  estimated parasitics and sign-off uses extracted ones.
* After detailed route, ``syn/pnr_check.tcl`` reports the worst setup and
  hold slack at the WC and BC corners on OpenRCX parasitics, the unrouted
  nets, the router's DRC count and the constraint check.

A unit passes with every net routed, no DRC violation, a clean constraint
check and no negative slack at either corner. A missing summary or a line of
an unknown form fails the unit. Each row below is one run of
``make pnr-<unit>``, with cells excluding fillers, taps and decaps.
``cnmp_rank_slots`` has changed since its run.

========================== ======= ===== ========= ========= =========== ========= === ======
Target                     Commit  Cells Setup WC  Hold WC   Setup BC    Hold BC   DRC Result
========================== ======= ===== ========= ========= =========== ========= === ======
``pnr-cnmp_rank_window``   6df46a7 159   +1,036 ps +86 ps    +1,081 ps   +41 ps    0   PASS
``pnr-cnmp_fp32_add``      6df46a7 2,542 +621 ps   +88 ps    +1,085 ps   +41 ps    0   PASS
``pnr-cnmp_rank_slots``    6df46a7 5,537 +820 ps   +81 ps    +984 ps     +38 ps    0   PASS
``pnr-cnmp_fp32_mul``      71d1cf0 5,485 +377.6 ps +92.8 ps  +968.2 ps   +43.1 ps  0   PASS
``pnr-cnmp_fp_dequant``    e1eb0ff 4,926 +361.7 ps +88.3 ps  +997.3 ps   +40.9 ps  0   PASS
``pnr-cnmp_rank_unpack``   1c58013 268   +716.8 ps +815.7 ps +931.7 ps   +783.6 ps 0   PASS
``pnr-cnmp_host_mg_abort`` 1c58013 561   +932.1 ps +96.1 ps  +1,032.4 ps +44.8 ps  0   PASS
========================== ======= ===== ========= ========= =========== ========= === ======

The other units of the lists have not been laid out, ``cnmp_host_df_rings``
(57,339 cells) among them. ``cnmp_rank_addr_gen`` and ``cnmp_host_sp_sel``
have more port bits than such a die has pin sites.

The units below are larger than the flow can route in a session on this
machine, and none takes its sizes as parameters, so none can be laid out at a
reduced size. Only ``make synth`` times them and the units that contain them.
The adder lane of ``cnmp_host_mg_add`` is laid out as ``cnmp_fp32_add``.

=============================================== ============= ==================================================
Unit                                            Cells         Reason
=============================================== ============= ==================================================
``cnmp_rank_acc``                               172,344       16 fakeram7_256x256 macros and their ports
``cnmp_rank_read_return``                       136,653       return buffer and 16 Hsiao decoders
``cnmp_host_regs``                              112,276       register file of 16 tenants, 64 tables, interleave
``cnmp_host_chan_port``                         94,601        one port, its channel number an input
``cnmp_host_mg_in``                             72,374        two-chunk port buffers
``cnmp_host_mg_det``                            169,880       order unit with registered picks
``cnmp_rank_res_fold``                          about 122,000 48 FP32 adders, counted as 48 laid-out adders
``cnmp_host_mg_add``                            not counted   64 FP32 adders and the 256 KiB slot memory
``cnmp_host_mg_slots``, ``cnmp_host_mg_writer`` not counted   slot table, write FIFO and 16 reciprocal tables
=============================================== ============= ==================================================

Gate-level checks
-----------------

``make gate`` runs four checks on the netlists that ``make synth`` writes
(``GATE_RANK_NETLIST``, ``GATE_HOST_NETLIST``), each also a test run by name
outside CI with a limit of ``GATE_TIMEOUT`` (7,200 s). The RAM macros use the
models in ``syn/asap7/ram/models/``.

* ``gate_rank_reset`` and ``gate_host_reset`` run the netlist in Icarus from
  X. ``rst_n`` is held low for 16 cycles with every input idle, and in each of
  the 200 cycles after release every control output below must be 0 or 1.
  Every combinational cell is read as assignments that
  ``dv/gate/cnmp_gate_inline.py`` builds from the platform's model of that
  cell, because the models as they are need about 14 GB for the rank. The 169
  cells were compared against their inlined form over every 0, 1, X and Z
  input.
* ``gate_rank_smoke`` runs ``rank_smoke`` in Verilator on the rank netlist,
  with only the checkers on the top's ports.
* ``gate_sys_smoke`` runs ``sys_smoke`` on the host netlist, with
  ``dv/gate/cnmp_host_top.sv`` holding the unbuilt channels idle.

================= ==================================================================================
Top               Control outputs checked from X
================= ==================================================================================
``cnmp_rank_top`` ``rank_ctl_pkt_rsp_valid``, ``rank_ctl_win_released``, ``rank_dram_cmd_valid`` and
                   every bit of ``rank_dram_cmd``
``cnmp_host_top`` ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid``,
                   ``m_axi_rready``, ``s_axi_db_awready``, ``s_axi_db_wready``, ``s_axi_db_bvalid``,
                   ``s_axi_db_arready``, ``s_axi_db_rvalid``, ``s_apb_pready``,
                   ``host_ctl_req_valid`` and ``irq``
================= ==================================================================================

The RAM macro models read X from a word never written, and the wrappers do
not reset their read-hold register, so the checks show that no control output
depends on RAM contents before they are written. For Verilator, flops come
from ``dv/gate/cnmp_gate_seq_cells.v`` (checked against the UDPs in Icarus
over 20,000 random steps), and ``dv/gate/cnmp_gate_share.py`` merges repeated
modules, because a whole netlist does not fit one Verilator model. The
netlist's C++ is compiled ``GATE_BLOCK_JOBS`` (2) files at a time whatever the
job pool, to keep the compiles of a large netlist within memory. The
hierarchical build was run on the channel port's netlist (93,085 cells) under
a small testbench, taking 0.64 GB to verilate and 0.47 GB per compile.

Icarus takes about 7 kB a cell to compile a netlist (666 MB for the channel
port), most of it for the inlined combinational cells, so ``gate_host_reset``
on the whole host (an estimated 1.8 million cells) needs about 13 GB.
``gate_host_reset`` and ``gate_sys_smoke`` have not been run, because no host
netlist exists yet, and ``gate_rank_smoke`` has not been run on a rank
netlist of the present tree.
