Centaury-NMP verification
=========================

We verify each top at its ports from the interface specification. One
transaction-level reference model predicts every result, and every test
compares the design with it or with an independent implementation. Tests are
self-checking, run on fixed seeds from random initial state with assertions
on, and print ``TEST PASSED`` only after every check has run. Bound checker
modules assert these invariants in every test:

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
       windows, ECC injection) and a DRAM device model per subchannel that
       checks every timing and window rule
   * - ``dv/system``
     - ``cnmp_host_top`` with real rank engines (channel 0 in CI, 12 channels
       in the all-channel build), AXI4 memory with backpressure and error
       injection, APB and doorbell models
   * - ``dv/unit/*``
     - the hardest units alone, with the FP units, library modules and the
       reference model, described with their tests in the unit notes

Reference model
---------------

The model is the package ``cnmp_model_pkg`` in ``dv/model``, written from the
interface specification. The rank and system testbenches feed it every packet,
register access and descriptor as issued and check every response, vector and
completion entry. ``cnmp_rank_model`` models one rank over a sparse DRAM image,
and ``cnmp_system_model`` the host with one rank model per destination over a
sparse AXI image, where unwritten bytes read as zero. FP32 arithmetic goes
through DPI-C to C ``float`` (``-O2 -ffp-contract=off``), because Verilator
promotes ``shortreal`` to ``double``. ``chain_terms`` gives the index-order
chain and ``fold_terms`` the fold ``(c0 + c1) + (c2 + c3)``.

A check function returns an empty string on a match and otherwise names the
stimulus, the expected value and the value seen. A default-mode chunk passes
when every element is within the bound of the float64 sum of its slot's terms
(``n`` the row count) or equals ``fold_terms`` bit for bit. Infinities, NaN,
deterministic terms and header fields are compared exactly.

Where the specification leaves a choice, the model takes the reading below and
accepts nothing wider.

* ECC injection is tied to a burst address and applies to every read of it.
* Any cause that occurred in the bag is accepted as its first cause, because
  bounds and ECC errors are found at different pipeline points. A
  deterministic term must be flagged if it or an earlier term is poisoned and
  clean if the bag has no poison. Data of a flagged default-mode partial or a
  poisoned term is not compared.
* ``term_seq`` is compared for deterministic terms only. Other fields of status
  and empty responses are not compared.
* A slot's chunk count is ``dim/16`` of its table when the first packet
  arrives, and at least one.
* ``term_avail`` at rest is the smaller of the terms left and ``1024/dim``.
* The default-mode bound adds ``(n+1)*2^-150`` for subnormal rounding, and
  infinity or NaN is accepted when ``sum(|w*x|)`` reaches the FP32 maximum.
  For MEAN the sum and the bound are divided by the bag length.
* ``wgt_ptr`` alignment is checked for WSUM only.
* The completion ``first_cause`` may be that of any aborted bag of the
  descriptor, because aborts are found out of bag order.
* After an AXI read error only ``bags_written + bags_aborted = bags`` is
  checked.

Golden vectors
--------------

``dv/scripts/gen_golden.py`` writes fixed cases into
``dv/tests/cases/golden/`` with NumPy, ml-dtypes and softfloatpy, and checks
that every index-order chain lies inside the default-mode bound.
``model_golden_fresh`` reruns it and fails unless the output equals the
committed files. ``model_golden`` checks the model against every case, and
every check function must reject a wrong value (one ulp off, just outside the
bound, a wrong tag, flag, credit or completion field). ``model_rank`` checks
the rank model's protocol rules against values typed from the specification.

.. list-table::
   :header-rows: 1

   * - Cases
     - Content
   * - ``r1_one_rank_det``, ``r1_two_ranks_det``, ``r1_one_rank_default``,
       ``r1_two_ranks_default``
     - element 0 of five rows is 1.0 and four times 2^-24. The chain gives
       0x3F800000 and the one-rank fold 0x3F800001
   * - ``fp32_sum_one_rank``, ``fp16_wsum_two_ranks_det``,
       ``bf16_mean_four_ranks`` (and ``_det``)
     - FP formats, every op, empty bags and repeated indices
   * - ``int8_wsum_uneven_det``, ``int8_sum_two_bursts``,
       ``int4_sum_one_rank``, ``int4_wsum_three_bursts_det``
     - INT formats, a region where one destination owns two entries, rows
       across the subchannel bit
   * - ``fp32_mean_full_row_det``, ``fp32_wsum_long_bag``
     - dim 256 on 1 KiB rows, and 400 indices with cancellation at the
       tightest bound
   * - ``fp32_specials_*``, ``fp16_specials_det``, ``bf16_specials_det``,
       ``int4_param_specials_det``
     - signaling and quiet NaN, infinities, subnormals, -0.0, overflow, NaN
       scale or bias
   * - ``aborts_sum``
     - decreasing offsets, a bag over 65,535 indices, an invalid pattern
       entry, a local row past the rank's bound, another tenant's table
   * - ``ecc_last_burst_det``
     - an uncorrectable error in a deterministic bag's last burst, and
       corrected beats

Rank tests
----------

Tests are named as ``make test-<name>`` runs them, and a known issue is marked
``KNOWN_FAIL`` in its testbench's ``tests.mk``. Every rank test checks every
chunk against the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``rank_smoke``, ``rank_one_bag``
     - one tenant, one FP32 table, short bags, window always open
   * - ``rank_formats``, ``rank_row_sizes``, ``rank_page_cross``
     - every format at dim 16 to 256 in both modes under random windows, rows
       of 64 B to 1 KiB, rows one burst short of a page end
   * - ``rank_bags32``, ``rank_tenants16``
     - 32 bags of one tenant in flight, 16 tenants of random shapes
   * - ``rank_repeat_index``, ``rank_empty_bags``, ``rank_end_packets``
     - rows repeated up to 20 times, empty bags, end-only packets, both modes
   * - ``rank_random_2`` to ``_4``, ``rank_det_random_5`` to ``_7``,
       ``rank_mixed_8`` to ``_10``
     - 2 to 16 tenants of random quotas, depths, tables and ECC errors, with a
       quarter, all or half of the bags deterministic. Seeds 2, 5 and 8 add a
       random timing set, seeds 3, 6 and 9 special values
   * - ``rank_one_row_bags``, ``rank_one_row_full_queue``
     - one-row bags split across subchannels, then with the other queue
       backlogged. A one-row chunk must equal its term
   * - ``rank_full_rate``
     - one- and two-row BF16 bags of dim 128 with concurrent chunk reads, each
       data bus busy at least 70%
   * - ``rank_window``, ``rank_window_close``, ``rank_window_mid_row``,
       ``rank_window_handover``
     - random grants and closes, 60 closes under 1 KiB rows with the banks
       checked at every release, closes after an RD of a middle burst, and the
       controller's own commands between windows
   * - ``rank_ecc_single``, ``rank_ecc_double``, ``rank_ecc_param_burst``
     - single-bit errors in every beat position, double-bit errors in a
       deterministic last burst and in INT parameter bursts. Every default
       chunk and every term from the poisoned row on carries cause 3
   * - ``rank_errors``, ``rank_bounds``, ``rank_invalid_table``
     - bounds and owner failures, no room, quota overrun, unknown slot, depth
       0, and a table not valid, whose every chunk read carries cause 2 until
       abort slot. Other tenants are unaffected
   * - ``rank_table_bursts_over16``
     - tables of row bursts 17 to 31 and 0 beside good tables of the same and
       another tenant. Every chunk of their bags carries cause 2, no RD falls
       in their regions and ``ERR_BOUNDS`` counts each of their rows
   * - ``rank_abort``, ``rank_reset``, ``rank_link_tag``, ``rank_epoch_wrap``
     - abort slot around the last packet and against an issued chunk read,
       abort tenant with rows in flight, reset rank and ``rst_n`` under
       traffic, packets before the first reset rank, tags 254, 255 and 1
   * - ``rank_registers``
     - every register at reset, written twice and read back, read-only and
       unmapped addresses, every counter after traffic
   * - ``rank_large_row_share``, ``rank_reentry``
     - 64-byte against 1 KiB rows at equal weight (share within 3 points of
       0.5), tenants leaving and rejoining during each other's turns
   * - ``rank_mailbox_depths``, ``rank_term_full``, ``rank_fp_specials``,
       ``rank_shared_rows``
     - every FIFO at its depth with the window closed, every term FIFO at
       ``1024/dim`` terms, special values in every format, two tenants'
       tables over the same rows
   * - ``rank_pick_rate``
     - 64-byte rows at weight 15 against 1 KiB rows at weight 1, every RD a
       row hit. Rows per cycle and each data bus busy at least 0.70 (a pick in
       every cycle gives 0.941)
   * - ``rank_pick_next_packet``, ``rank_pick_alternate``,
       ``rank_pick_end_only``, ``rank_pick_term_ring``, ``rank_pick_quota``,
       ``rank_pick_mailbox_limit``
     - packets back to back behind short heads, two tenants alternating each
       cycle, ends followed at once by a bag, one row more than the term places
       left, first packets past the quota, FIFOs of depth 1 to 3 kept full
   * - ``rank_pick_abort``, ``rank_pick_abort_tenant``,
       ``rank_pick_flush_first_burst``
     - aborts just after the packets while another tenant streams, and a
       weight-1 tenant of 1 KiB rows flushed at its first pick with 15
       backlogged, whose next bag gets its first burst within 1,500 cycles
   * - ``rank_pick_queue_room``, ``rank_pick_buffer_room``
     - tenants keeping the read queues or the return buffer full beside three
       backlogged ones, each of which gets bursts within 16,384 cycles
   * - ``rank_bus_busy_long``
     - 16 tenants of one 65,536-row BF16 table each, with 256-row bags keeping
       every mailbox FIFO full, polls 2 to 4 cycles apart and read latency 20.
       Each data bus busy at least 70% of 200,000 cycles
   * - ``rank_bus_busy``, ``rank_fairness``, ``rank_fairness_sliding``,
       ``rank_first_burst`` and its variants
     - the targets

System tests
------------

The CI build has one channel with both ranks. The all-channel build has 12,
and its tests (``sys_all_channels``, ``sys_all_channels_rate`` and the
``_all`` tests) run by name only. Every system test has two cycle watchdogs,
which name the step, the missing completion entries and the reads in flight:
a test budget, lowered with ``+watchdog=N``, and a stall watchdog after 20,000
cycles without a handshake at any port other than a status poll. The budgets
of ``sys_example`` (600,000 cycles) and ``sys_accuracy`` (800,000) exceed
their 300 s limit, so a slow run stops on the wall clock first.

The all-channel build runs at about 45 cycles per second. Its tests last ran
on the tree before the scheduler's charge in flight and the merge slot groups,
each by name with at most one other beside it.

=========================== ======== =========== ========== ======
Test                        Cycles   Wall time   Peak RSS   Result
=========================== ======== =========== ========== ======
``sys_det_teardown_all``    27,232   588 s       497 MB     PASS
``sys_teardown_all``        28,929   686 s       486 MB     PASS
``sys_det_formats_all``     41,118   936 s       395 MB     PASS
``sys_all_channels_rate``   50,161   1,201 s     696 MB     PASS
``sys_all_channels``        59,000   1,454 s     492 MB     PASS
``sys_det_rate_all``        not run
=========================== ======== =========== ========== ======

* Every default-mode vector is also checked against the bound alone, and the
  worst error is reported per format (``sys_worst_error_over_bound_<format>``).
* On a rank reset the controller model closes the rank's banks, ends its
  window and drops unanswered reads.
* The reset, teardown and quota tests run a port monitor. It fails on an
  instruction before a clean status after reset rank, on more credits returned
  than packets sent, and on a slot given to a bag while a fenced one still
  holds it.
* Every ``sys_err_`` test checks ``STATUS`` and every ``TSTATUS`` idle at the
  end and reports ``STALE_DROPS``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``sys_smoke``, ``sys_example``
     - six WSUM bags of BF16 dim 64 on one rank, and {op=WSUM, fmt=BF16,
       dim=128, table=7, bags=1024} over both ranks in bags of 1 to 16
   * - ``sys_formats``, ``sys_accuracy``
     - every format at dims 16 to 256 and every op in both modes, and bags of
       200 to 400 indices within the default-mode bound
   * - ``sys_empty_repeat``, ``sys_det_repeat_empty``
     - empty bags and descriptors, rows repeated up to 12 times or alternating
       ranks, every op, both modes. Every empty bag is +0.0
   * - ``sys_tenants``, ``sys_long_bag``, ``sys_ring_wrap``
     - four tenants at 1:2:4:8, bags of 3,000, 1,200 and 700 indices through a
       256-index prefetch region, rings of 4 and 2 entries rewritten once
       ``SQ_HEAD`` shows them fetched
   * - ``sys_bounds_abort``
     - an index past the table in a default and a deterministic bag. Only
       those bags abort
   * - ``sys_all_channels``, ``sys_all_channels_rate``
     - 12 channels, 16 tenants, every format and op, AXI backpressure, then
       eight tenants of SUM bags with four 128-byte BF16 rows on every rank
       (96 index words and 96 chunks a bag) with everything ready. Rates are
       reported with the port counts that limit them, not checked
   * - ``sys_det_r1``
     - the R1 bag on one rank and over both beside two reorderings. Element 0
       must be 0x3F800000 and the model's fold must differ
   * - ``sys_det_long_spread``, ``sys_det_one_tenant_2000``
     - a 3,000-index FP16 WSUM bag over every rank (``RATE
       cycles_per_index``), and a 2,000-index bag with only its first index on
       rank 0
   * - ``sys_det_ecc_last``
     - two flipped bits in the last burst of a bag's last row beside a default
       descriptor and a second tenant. Only that bag aborts (cause 3), one
       error is logged, and the rank ECC counters are exact
   * - ``sys_det_ecc_first_split``, ``sys_err_poison_splitting``
     - an uncorrectable first row of a 5,000-index or 2,000-index bag still
       being split, beside a tenant at a small merge quota
   * - ``sys_det_slow_reader``
     - a deterministic tenant with chunk reads held 48 cycles beside a default
       tenant whose share over 8,192 cycles stays within 3 points
   * - ``sys_det_random``, ``sys_det_out_of_order``, ``sys_det_rank_speed``
     - three tenants over tables of 64, 16 and 4 term places with random poll
       interval and read hold, and ranks of different speeds. Completions stay
       in descriptor order while vectors are written out of order
   * - ``sys_det_rate``, ``sys_det_rate_all``, ``sys_det_formats_all``
     - the example call in deterministic mode over one channel and 24 ranks
       (``RATE cycles_per_index``), every format and op over 24 ranks
   * - ``sys_det_teardown``, ``sys_det_teardown_all``, ``sys_teardown``,
       ``sys_teardown_all``
     - tenant 0 torn down with bags or slots at every rank while tenant 1
       finishes bit-exact. Every rank gets abort tenant and no later
       instruction, every fetched descriptor completes (cause 9), and every
       slot and credit comes back
   * - ``sys_teardown_cross``
     - 15 tenants torn down in turn with 6 bags of 12 indices in flight, 100 to
       400 cycles after their doorbell, while tenant 15 runs 4 bags of 6
       indices at dim 16, deterministic in every other trial. The controller
       takes each abort tenant with a chunk of tenant 15 when one comes within
       48 cycles (``sys_teardown_cross_hits``), and tenant 15 completes exactly
       every time
   * - ``sys_abort_last_chunk``
     - 576 one-chunk bags while ``TIMEOUT`` steps from 24 to 261 cycles.
       ``ERR_COUNT`` equals the aborted count
   * - ``sys_mid_bag_switch``
     - tenant 1's index reads held mid-bag while tenant 2 runs 72 bags on the
       same channel
   * - ``sys_rst_host``, ``sys_rst_rank``, ``sys_rst_both``
     - host ``rst_n`` for 3 to 30 cycles, rank 0's ``rst_n``, or both, under
       traffic. Bags at a reset rank may abort with cause 12, or 2 before its
       tables are rewritten, and no rank counts a protocol error
   * - ``sys_rst_rank_tag``
     - rank 0's ``rst_n`` pulsed 10 times for 1 to 10 cycles while it has no
       work, then calls of 24-index bags streaming to both ranks, polls every 1
       to 3 cycles and the controller ready except for 12 cycles before each
       tag 0 status, so that requests back up behind it. No instruction, abort
       or chunk read may reach the rank later than the cycle after a status
       with another tag until link start ends, and every later call completes
       exactly
   * - ``sys_window_mid_row``
     - windows of 40 to 440 cycles under 1 KiB rows, at least 10 closes inside
       a row (``sys_window_closes_mid_row``)
   * - ``sys_rank_quota``
     - rank quotas 1, 1, 2 and 4 and merge quotas 1, 2, 3 and 16, the three
       small quotas reached
   * - ``sys_reg_map``, ``sys_reg_rank_indirect``, ``sys_reg_error_log``,
       ``sys_reg_counters``
     - every host register under random strobed writes against
       ``include/cnmp_regs.h``, every rank register through ``RANK_REG_*``,
       each cause alone with every log register and ``irq`` under every enable,
       every counter of three tenants
   * - ``sys_err_isolation``
     - tenants 3, 7 and 11 of 16 hit a bounds error, an uncorrectable beat and
       a timeout (``TIMEOUT`` 5,000). Each logs one error, the others none
   * - ``sys_err_ecc_single``
     - single-bit errors in all 16 beat positions, data and check bits, INT8
       parameter bursts. ``ERR_ECC_CORR`` exact, ``ERR_ECC_UNCORR`` zero
   * - ``sys_err_axi_read``, ``sys_err_axi_write``
     - SLVERR or DECERR on every kind of read line, output lines and
       completion entries. Only that bag or descriptor is affected
   * - ``sys_err_stale_reuse``, ``sys_err_gen_wrap``
     - a bag aborted while its rank 1 part waits behind a closed window, its
       merge slot reused or wrapped to the old generation. No old chunk may
       come back, and the test fails if the reuse is not seen
   * - ``sys_err_r2``
     - ``col_bits`` 1 and an odd table base, so the bursts of every row sit on
       both subchannels, beside a tenant keeping one busy
   * - ``sys_err_flag_reuse``
     - every third bag of a dim 64 table has an index past the table at rank 0,
       and responses wait 0 to 12 cycles in the controller. Every slot that
       returns a flagged chunk gets abort slot and is opened again only after
       a later status shows it free, and the calls after it complete exactly
   * - ``sys_reg_db_wrap``
     - WRAP doorbell bursts of 4, 8 and 16 beats from every start offset.
       ``SQ_TAIL`` takes beat ``n - s``, and each burst rings one descriptor
       that is fetched once
   * - ``sys_err_protocol``
     - host rank quota 4 against the ranks' 1. ``ERR_PROTOCOL`` counts the
       drops, and the log holds the timeout and never cause 11

Corner cases and targets
------------------------

================================================================ ==============================================
Case                                                             Covered by
================================================================ ==============================================
Window closing in the middle of a 1 KiB row                      ``rank_window_mid_row``, ``rank_window``,
                                                                 ``sys_window_mid_row``
Empty bags, bags that repeat an index                            golden cases, ``rank_empty_bags``,
                                                                 ``rank_repeat_index``, ``sys_empty_repeat``,
                                                                 ``sys_det_repeat_empty``
Uncorrectable error in a deterministic bag's last burst          ``ecc_last_burst_det``, ``rank_ecc_double``,
                                                                 ``sys_det_ecc_last``
Partial of a timed-out generation arriving after slot reuse      ``sys_err_stale_reuse``, ``sys_err_gen_wrap``,
                                                                 ``host_merge_stale``
Tenant torn down with bags in flight on every channel            ``sys_teardown`` (one channel),
                                                                 ``sys_teardown_all``
================================================================ ==============================================

The README's results name the rank test that measures each target. At unit
level, ``rank_dram_sched_perf`` checks bus use, ``rank_sched_fair`` burst
share, ``rank_sched_first_pick`` and its ``_int4``, ``_slow`` and ``_refill``
variants the first burst, and ``rank_dram_sched_window`` the window close.
``rank_fairness`` measures two back-to-back windows, and
``rank_fairness_sliding`` steps the window by 1,024 cycles over four windows'
length.

Cover points
------------

Cover points are cover properties and covergroups in two bound modules,
``cnmp_rank_cover`` and ``cnmp_host_cover``, and ``make coverage`` takes its
list from them. Verilator merges the points of generate copies, so a point per
tenant or per beat is written out once for each. A point that no passed test
hits fails, unless ``dv/coverage/cover_known.tsv`` gives its reason. Hits in
the merge unit testbench do not count for the host top, because an idle port
could make a tie-off count.

* Formats: ``cg_host_op_format.op_fmt_mode`` (30 bins, descriptors taken by
  the splitter), ``cg_rank_format.fmt_weighted_mode`` (20 bins, bursts entering
  the reduction), ``cg_rank_format.dim``, ``cg_rank_format.row``,
  ``cg_host_op_format.dim``, ``cp_int_param_later_burst``.
* Bags: ``cg_host_bag_length.length`` (0, 1, 4, 5 and over 64, per bag at the
  merge), ``cp_empty_bag``, ``cp_repeat_index``, ``cp_bag_ranks_1``, ``_2``
  and ``_24``, ``cp_same_row_two_tenants``, ``cp_term_fifo_full_dim16`` to
  ``_dim256`` (every multiple of 16).
* Causes: ``cp_cause_<name>_logged`` for each cause that the descriptor fetch
  or the merge logs (``bounds``, ``owner``, ``ecc``, ``timeout``, ``axi_rd``,
  ``axi_wr``, ``offsets``, ``bag_len``, ``teardown``, ``desc``, ``link``,
  ``abort``), ``cp_cause_protocol_counted`` for cause 11, ``cg_rank_cause`` for
  the rank's error responses.
* Windows and ECC: ``cp_window_close_mid_row``, ``_banks_open``,
  ``_banks_closed`` and ``_act_select``, ``cp_ecc_corrected_beat_0`` to
  ``_15``, ``cp_ecc_uncorr_det_last_burst``, ``cp_ecc_uncorr_only_burst``,
  ``cp_ecc_uncorr_param_burst_int8`` and ``_int4``.
* Wraps: ``cp_credit_wrap`` (256), ``cp_generation_wrap`` (16),
  ``cp_epoch_wrap`` (skipping 0), ``cp_submission_ring_wrap``,
  ``cp_completion_ring_phase_flip``.
* Limits: ``cp_slot_quota_reached``, ``cp_mailbox_at_depth_t0`` to ``_t15``,
  ``cp_mailbox_depth_zero``, ``cp_chunk_read_not_complete``,
  ``cp_read_queues_both_full``, ``cp_read_queue_full_sc0`` and ``_sc1``,
  ``cp_return_buffer_full``, ``cp_read_queue_one_left_sc0`` and ``_sc1``,
  ``cp_return_buffer_one_left``, ``cp_row_hit_cap_sc0`` and ``_sc1``,
  ``cp_binding_t_rcd``, ``_t_rp``, ``_t_ras``, ``_t_rc``, ``_t_ccd_s``,
  ``_t_ccd_l``, ``_t_rrd_s``, ``_t_rrd_l``, ``_t_faw``.
* Meetings: ``cp_stale_gen_after_reuse``, ``cp_two_chunks_one_merge_chunk``,
  ``cp_abort_slot_chunk_read_issued``, ``cp_term_count_zero_open``,
  ``cp_abort_last_chunk``, ``cp_teardown_every_channel``.
* AXI: ``cp_axi_ar_backpressure``, ``_aw_backpressure``, ``_w_backpressure``,
  ``_r_valid_gap``, ``_b_delayed``, ``_b_backpressure`` (B held while the host
  is not ready), ``_rresp_error`` and ``_bresp_error``,
  ``cp_completion_ring_full_other_posts``.
* Special values: ``cp_fp_<kind>_<format>`` for ``pos_zero``, ``neg_zero``,
  ``subnormal``, ``inf``, ``nan`` and ``overflow`` in ``fp32``, ``fp16``,
  ``bf16``, ``int8`` and ``int4`` (30 points).

These points follow the rules below.

* A timing parameter binds a command issued exactly that many cycles after the
  command that starts it. ``tCCD_S`` and ``tRRD_S`` count only after a command
  in another bank group, and ``tFAW`` counts from the fourth ACT back.
* A close is mid-row when the subchannel's last RD was neither among the first
  two nor the last two bursts of a 1 KiB row.
* A stale chunk is one the merge drops for its generation. A ring wraps when
  its head or tail index returns to entry 0.
* A term FIFO is full when ``term_avail`` times dim is at most 1,024 and one
  more term would not fit.
* A repeated index equals an earlier one of its bag in the same item or the
  item before. Two tenants read the same row when a read queue request goes to
  a DRAM location last requested by another tenant.
* Abort slot meets an issued chunk read when it arrives in the cycle of a chunk
  read of that slot or while such a read is unanswered.
* A zero term count with the slot open counts the first term of a slot whose
  count fell to zero while it stayed open and not aborted.
* An abort meets a last chunk when a timeout report, another source's flagged
  chunk or a teardown start reaches the merge within two cycles of the chunk
  that completes a default-mode bag.
* An input kind is taken as a burst enters the reduction, from the elements
  below ``dim`` or from an INT row's scale and bias (an FP16 subnormal
  parameter arrives as an FP32 below 2^-14). A result overflows when an
  unflagged chunk holds an infinity while no element, parameter or weight of
  its slot was infinite or NaN since the slot became active.
* R backpressure is a cycle without ``rvalid`` after a beat that was not its
  burst's last, because the host keeps ``rready`` high.
* Two chunks for one merge chunk count when both are offered in one cycle.
* The teardown point takes every channel of the build (both ranks of channel 0
  in CI). ``make coverage`` merges the data of ``sys_teardown_all`` when it has
  passed in the same build folder.

Coverage
--------

``make coverage`` runs no simulation. It merges the data files that passed
tests wrote from builds with ``--coverage-line --coverage-user``, and prints
the line and branch figures of both tops (floor 90%), the missed lines and
branches (``BUILD_DIR/coverage/<top>.missed``) and every cover point, one check
each. ``dv/coverage/coverage.vlt`` turns line points off in the checkers, cover
modules and testbenches. A point is a source position (file, line, column,
kind, arm), summed over every instance in every testbench. A top owns the
points of its instances in files under ``rtl/`` outside ``rtl/*/chk/``, so the
common library counts in both tops.

* A line is a source line that a line or branch point spans, as in the ``DA``
  records of ``coverage.info``, and it is hit when any of its points is.
* A branch is one arm of a decision. An arm of ``if``, ``else if`` or ``else``
  and every ``case`` item (``default`` included) is a line point named ``if``,
  ``elsif``, ``else`` or ``case``, or a branch point named ``if`` or
  ``else``. An ``if`` without ``else`` gets a branch point for its implicit
  ``else``. A conditional operator forming a whole right-hand side or an arm of
  another gets ``cond_then`` and ``cond_else``, and one inside a larger
  expression is not counted. A ``case`` without ``default`` counts its items
  only. The ``BRDA`` records group points by line, so they are not used.

Expression and toggle coverage are off. Every exclusion is a row of
``dv/coverage/exclusions.tsv`` with its reason, and a row that matches no point
fails both figures of both tops. The only rows are the two behavioral RAM
models, which are not in the netlist. Covergroup bins are read from the data
file, because ``get_coverage()`` returns 0 in Verilator 5.052.

Formal proofs
-------------

``make formal`` runs SymbiYosys on one harness per unit in ``dv/formal/``. A
harness constrains the unit's inputs with assumptions, keeps the ghost state
its properties need and asserts them, and each property is also concurrent SVA
in a bound checker that every Verilator test of the unit runs. The merge slot,
release order, DRAM scheduler and credit harnesses read a copy of ``cnmp_pkg``
with smaller sizes. A small size must leave a spare value in its index field,
because the RTL compares indices against casts such as ``DEST_W'(NUM_DEST)``,
so the merge harness has 4 destinations in a 3-bit source field.

A ``prove`` task is complete by k-induction, a ``bmc`` task holds up to its
depth from reset, and a ``cover`` task fails unless every cover statement is
reached within its depth. The check name gives kind and depth (for example
``formal-rank_dram_sched_rules-bounded14``). A proof that fails, ends UNKNOWN
or ERROR, or runs past ``FORMAL_TIMEOUT`` (900 s) fails.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Configuration
     - Kind
     - SVA in the tests
   * - ``rank_sched_credits``
     - The free counts that a pick sees (the stored counts less the charge of
       the pick in flight) equal their size less the entries picked and not
       given back, and the stored counts exceed them by exactly that charge.
       Every pick is of a backlogged tenant and takes no entry held past
       capacity.
     - 16 tenants, any weights, rows of 1 to 16 bursts and markers, any
       return pattern
     - complete, depth 2
     - ``a_rq_capacity``, ``a_rq_not_negative``, ``a_rb_capacity``,
       ``a_rb_not_negative``, ``a_pick_backlogged``,
       ``a_rq_charge_in_flight``, ``a_rb_charge_in_flight``
   * - ``rank_sched_deficit``
     - Every signed deficit that a decision sees stays from -32 (one early row
       from one row of debt) to 45 (a carry of 15 and a quantum of 30). The
       stored deficit of the pick's tenant exceeds it by exactly the pick's
       charge (0 to 16), and every other stored deficit equals it.
     - as above
     - complete, depth 6
     - ``a_deficit_bound``, ``a_deficit_charge_in_flight``,
       ``a_charge_bound``
   * - ``rank_sched_first_pick``
     - A tenant backlogged from idle gets its first row within 40 cycles, with
       at most 112 rows of others picked meanwhile (two turns of 45 bursts and
       one early row of every other tenant).
     - 3 tenants at weights up to 7, mailbox room always, credits back next
       cycle
     - bounded, depth 45
     - ``a_first_pick_bound``
   * - ``rank_mailbox_order``
     - Packets are written only in their tenant's region and refused for room
       only when it is full. No FIFO passes its depth and no quota is
       exceeded. A tracked packet reaches the head intact after exactly the
       packets ahead of it.
     - 2 tenants in regions of 1 to 3 entries, slot quota up to 2, rank slots
       0 to 3, up to 2 entries per packet, 8-bit RAM words
     - bounded, depth 6
     - ``a_push_in_region``, ``a_refuse_own_full``, ``a_pop_in_order``,
       ``a_queued_count``, ``a_count_range``, ``a_quota``
   * - ``rank_mailbox_entries``
     - The order properties, and the registered head entry and the entry
       after it equal the entries they stand for. Depth 8 lets a three-entry
       FIFO pop its third (step 7).
     - as above
     - bounded, depth 8
     - ``a_head_entry``, ``a_next_entry``
   * - ``rank_mailbox_flags``
     - The registered compares of every FIFO count (0, 1, 2, 3, nonzero, two
       or more) equal the count. The registered head flags (slot aborted, term
       fits, marker on offer) and ``mbx_sched_ready`` equal a lookup of the slot table and term
       rings. A queued packet's slot neither opens nor frees in the cycle of
       its flags. The pick in flight is carried out only for a tenant with a
       queued packet at the offered cost, an offered marker is live, and no
       ring passes 64 halves.
     - as above, term places given back in any pattern
     - bounded, depth 8
     - ``a_marker_flags``, ``a_aborted_flags``, ``a_ready_flags``,
       ``a_head_slot_stable``, ``a_pick_has_row``, ``a_pick_cost``,
       ``a_marker_live``, ``a_ring_bound``, ``a_count_flags``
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
       released, at most four reads past an older miss of their bank between
       two row changes.
     - one subchannel and the window controller, 8 queue entries (6 queued),
       2 bank groups of 2 banks, 2 rows, timing values 1 to 5 (tFAW up to
       10), hit cap 4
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
     - Credits taken from a status never pass what the rank counted, which
       never passes the packets sent. Every return is of at least one credit.
     - one rank's poll unit, one mailbox of packets outstanding, a link start
       drain of 4 cycles
     - complete, depth 3
     - ``a_credit_within_sent``, ``a_credit_positive``

The merge proof closes with 14 helper invariants that tie the slot table to the
ghost state. They name harness state and have no SVA copy. A generation update
that does not advance on a free fails the induction step at ``a_gen_uses``, so
they are not vacuous.

Each small harness also has a cover task. ``host_mg_slots_reach`` (depth 16)
reaches an accepted chunk at step 3, a slot taken again after its free at 8,
and a wrapped slot's third use at 14. ``rank_rr_release_reach`` (depth 10)
reaches an entry allocated again at 5, a poisoned data burst released at 6 and
a slot's second release at 7. ``rank_dram_sched_reach`` (depth 16) reaches
PREA at 3, RD at 5, a bank at its row-hit cap at 12 and a PRE forced by the cap
with hits waiting at 13. ``host_cp_poll_reach`` (depth 24) reaches a credit
return taken by the splitter at 20, also while a packet of the tenant is still
uncounted at the rank. The mailbox cover task ``flags_reach`` runs outside
``make formal``. A refill from the wrong entry fails the entry task at step 7
and ``a_next_entry`` in ``rank_random_2``, but not the order proof at depth 6.

The small configurations leave out the following:

* The first-pick proof has three tenants at weights up to 7, so the
  1,500-cycle target with 15 tenants stays with the tests. Its bound allows two
  turns of others, because a tenant chosen as next just before the newcomer
  was marked new takes its turn first.
* The mailbox proofs cover two tenants and four rank slots, and the refill
  after the head holds only while a region lies within the 128 entries.
* The release proof has no INT rows and no default-mode release, and it
  reaches an entry reuse but no wrap of the allocation numbers.
* The DRAM proof has the other subchannel answering PREA at once and no
  discards, and it holds one row-hit cap of a bank, not two.
* The merge proof is of the slot table alone (read through its 16 slot
  groups), its neighbours modeled by their port contracts. The full 256 slots and 4-bit generation are checked by the
  same properties as SVA in the tests.
* The credit proof is of one rank's poll unit. The splitter's counters are
  checked by ``a_credit_no_underflow`` and ``a_credit_bound`` in the tests
  only.

Planted bugs
------------

Planted one-line bugs show that the checkers, model checks and target monitors
fire. ``dv/planted/planted_bugs.tsv`` has one row per bug (file, old and new
text, the check that must fire, test, last result), and ``make planted``
applies each to a ``git archive`` copy and runs its test, outside CI. A bug is
caught only when its test fails on a checker assertion, a model check, a
monitor figure or the cycle watchdog.

* ``ds_window`` is not caught. By reasoning the edit changes no command,
  because an ACT also needs ``win_ds_act_allow``, an RD or PRE needs an open
  bank, and every bank is closed outside a window. No equivalence check has
  been run, and ``ds_act_close`` is planted on the window rule instead.
* ``sched_new_first`` is caught only by ``rank_first_burst_large_rows``, whose
  new tenant at weight 1 needs four quanta for its eight-burst rows.
* ``regs_tras_reset`` is caught only by the figure of ``rank_window_close``,
  because ``a_last_command_bound`` applies only under the default timing set,
  which this bug changes.
* No bug is planted for ``a_chunk_once``, because the merge drops a repeated
  chunk before the checker would count it, so by reasoning no one-line fault
  in the merge alone reaches it.
* ``cp_flag_no_abort`` hands a flagged slot back on a later status without
  abort slot. The port checker holds such a slot until a status issued after
  an abort that follows every flagged read, so ``a_free_not_held`` catches it,
  and so does ``a_flagged_abort_sent`` on a copy without that assertion.
* ``cp_abort_restart`` loads abort slot in the cycle a link restart is
  decided. ``host_chan_abort_restart`` has an abort slot waiting behind a held
  register write when the status with tag 0 arrives, and ``a_abort_link_up``
  fires. ``cp_read_restart`` shows the same load check on a chunk read.

Mutants
-------

``dv/mutants/mutants.tsv`` has one row per one-line RTL mutant (unit, class,
file and line, old and new text, test, waiver reason, last result).
``dv/mutants/run_mutant.sh`` extracts the committed tree into a copy, replaces
the old text once on the line nearest the recorded one, and runs ``make
test-<test>`` there. A row whose test is ``formal-<proof>`` runs that proof on
the copy instead, where a failed assertion with its counterexample is the kill
and a proof without a verdict or at its time limit is none. An edit that moves
a mutated line must update its row.

* A mutant passes when it is killed (its test fails on a checker assertion, a
  model or testbench check or the cycle watchdog), proved equivalent (its row
  names ``eqy`` and ``dv/mutants/<id>.eqy`` proves it), or waived with the
  reason in its row. More than two waivers fail every waived row.
* A passing test, a build failure and the wall-clock limit are never a kill.
* A row fails when its old text is not found, its new text leaves the file
  unchanged, or its test is a known issue.

The lines were drawn once, at commit e4a2f24, with ``dv/mutants/candidates.sh
<files of the unit> | shuf`` per unit, without a seed. A candidate is an
``assign``, an assignment, an ``if`` or ``case`` condition, a case item or a
``return`` outside the reset branch of a flop. The 30 mutants were shared among
the units by candidate count (largest remainder), leaving out the tops and the
generated reciprocal table, and each shuffled list was walked from the top
into a control share (valid, ready, enable, state, flag, count, pointer or
condition) and a datapath share, so 15 of the 30 are control.

.. list-table::
   :header-rows: 1

   * - Unit (files beyond its prefix)
     - Candidates
     - Mutants
   * - Host descriptor fetch, splitter, channel port, merge
     - 549, 567, 548, 620
     - 4 each
   * - Host registers
     - 310
     - 2
   * - Rank mailbox and decoder, scheduler (``cnmp_rank_slots``), address
       generator
     - 238, 134, 134
     - 1 each
   * - Rank DRAM scheduler (``cnmp_rank_ds_*``, ``cnmp_rank_window``), read
       return, reduction (``cnmp_rank_rd_*``, ``_unpack``, ``_acc``)
     - 217, 144, 217
     - 1 each
   * - Rank result and registers (``cnmp_rank_res_fold``)
     - 244
     - 2
   * - Common library, FP units
     - 107, 397
     - 1, 3

The rank rows name the shortest rank test that kills them.

* ``cp_last_chunk`` frees a slot on an empty response, which a rank gives after
  a rank reset that the port has not yet seen. ``host_chan_rank_reset_read``
  resets rank 1 once a dim-16 slot shows complete, and ``a_free_not_held``
  fires.
* ``df_beat_error`` is waived. It passes the beats after a failed beat of a
  head read to the prefetch, which counts fill, errors and the offsets
  frontier only while the stream error is clear. The failed beat, or the pop
  that makes its read head, sets that error a cycle before any later beat of
  the read, and only a drain after every read of the tenant has retired clears
  it, so the fault cannot be seen at the descriptor fetch ports. This is
  argued, not proved, because an equivalence check over matched registers does
  not hold the invariant between the read contexts and the stream state.
* ``mb_pick_row`` drops the marker check from the decoder's row pick. The
  mailbox flags proof (depth 8) kills it on ``a_pick_has_row`` at step 7, and
  ``rank_abort`` on ``a_pick_outcome``. The row names the proof, because the
  fault renumbers Verilator's temporaries in the testbench class, so a rank
  testbench copy would recompile every file.

Synthesis
---------

``make synth`` synthesizes each top with the OpenROAD flow's Yosys script for
ASAP7 (slang front end, RAMs on fakeram7 and fakeregfile macros) and times it
with OpenSTA at 1,876 ps at the slow corner, with input and output delays of
20% of the period on every port. Each run writes ``synth_summary.txt`` under
``build/synth/reports/asap7/<design>/base/``.

* The rank is one hierarchical run (``SYNTH_HIERARCHICAL = 1``), because a
  flat top is one ABC call that does not finish in 40 minutes.
* The host is built bottom-up, because it has not finished as one Yosys run.
  Each part in ``SYNTH_HOST_PARTS`` is synthesized alone and the top with the
  parts as black boxes, and ``syn/cnmp_stitch.py`` joins the netlists, which
  are then timed whole. Logic is not optimized across a part boundary.

We place a table on macros where it is read and written at one index per cycle
and exceeds 4,096 bits. Of the largest host units only the next descriptor of
each tenant qualifies. The merge slot table's bag records (95 bits a slot)
stay in flops, because the writer and abort records are read in the cycle
after the registered pick, and the rest of each slot is read by all four lanes
or by every slot at once. The ring state, the host registers and the channel
port are read at every entry at once or are under 4,096 bits.

The whole rank has 1,247,339 cells of 159,809 µm² and 34 macros, and meets
the clock with +94.5 ps and no failing endpoint (``make synth-rank``, about
1 hour 45 minutes on a loaded machine, 1.4 GB). Its worst paths run from the
scheduler's pick register into the mailbox's third copy (41 levels).

``make synth-host`` gives 4,291,486 cells of 529,552 µm² and 210 macros. With
four parts at a time on a machine at a load of about 12 the parts took about
an hour, most of it the longest two (``cnmp_host_desc_fetch`` 47 minutes,
``cnmp_host_splitter`` 39 minutes). Reading the stitched netlist into the flow
takes 4 minutes at 10.6 GB, and the timing run, which reads the slow corner
only, 12 to 20 minutes at 16.5 GB. In the run of these figures the channel
port and the boxed top were synthesized again after the last channel port
change, and the other parts were kept from an earlier run of the target on
the same sources. Its 78,115 failing endpoints fall into these groups, by the
unit that starts and the unit that ends each path.

================================================ ========== =========
Start to end                                     Worst      Endpoints
================================================ ========== =========
merge slot table to its slots                    -5,506.0   3,584
merge input to order unit, slots, adder, stale   -4,684.7   36,001
merge input to itself                            -2,120.3   2,333
merge input to completion unit and writer        -1,856.8   910
splitter to itself                               -1,328.4   6,044
descriptor fetch to itself                       -769.7     6,046
registers to descriptor fetch                    -633.8     9,783
order unit to trace                              -474.7     38
splitter to descriptor fetch                     -404.5     12,848
splitter to order unit                           -164.4     528
================================================ ========== =========

The first two groups are the broadcast nets into the 256 slots described
below. The merge input unit alone met the clock with +30.0 ps, so its own
paths fail here on the load of those nets. The splitter and the descriptor
fetch have not been timed alone on their present RTL. ``SYNTH_RANK_UNITS`` and ``SYNTH_HOST_UNITS`` run
named modules alone from the configuration and constraints of their top (for
example ``make synth-rank_acc SYNTH_RANK_UNITS=cnmp_rank_acc``), where the port
delays stand in for the neighbouring units. Each row below is one run on a
tree whose RTL of that unit is the present one, and area excludes macros.

======================================== ======= ========== ====== ===========
Unit, synthesized alone                  Cells   Area (µm²) Macros Setup slack
======================================== ======= ========== ====== ===========
``cnmp_host_regs``                       112,276 14,427     0      +420.4 ps
``cnmp_host_chan_port``                  96,413  12,849     9      +184.7 ps
``cnmp_host_df_rings``                   57,339  7,984      6      +418.4 ps
``cnmp_host_mg_in``                      72,374  11,024     0      +30.0 ps
``cnmp_host_mg_det``                     169,880 20,879     0      +442.8 ps
``cnmp_rank_mailbox``                    92,160  10,790     10     +109.2 ps
``cnmp_rank_decoder``                    48,739  not given  0      +244.6 ps
``cnmp_rank_sched``                      12,618  1,612      0      +176.8 ps
``cnmp_rank_read_return``                136,653 20,232     8      +281 ps
``cnmp_rank_regs``                       50,361  6,522      0      +798 ps
``cnmp_rank_addr_gen``                   15,714  1,547      0      +757 ps
``cnmp_rank_window``                     113     19         0      +1,082 ps
``cnmp_fp_dequant`` (per lane)           5,104   606        0      +379 ps
``cnmp_fp32_mul`` (per lane)             5,607   672        0      +367 ps
``cnmp_fp32_add`` (lane, fold and merge) 2,596   309        0      +598 ps
======================================== ======= ========== ====== ===========

The DRAM scheduler, ``cnmp_rank_acc``, ``cnmp_rank_unpack``,
``cnmp_rank_rd_slots``, ``cnmp_rank_rd_step`` and ``cnmp_rank_slots`` have not
been synthesized alone on their present RTL, and the descriptor fetch,
splitter and merge have not been synthesized whole as units.
``cnmp_host_mg_slots`` (16 ``cnmp_host_mg_slot_group`` of 16
``cnmp_host_mg_slot``) has 1,284,569 cells of 145,118 µm² and no macros
(``make synth-netlist-host_mg_slots``, 6 minutes). Timed alone it misses by
5,506.0 ps, on the nets that carry a report, a lane header or a bag record
from the table to all 256 slots. Each reaches the slots only through module
ports, so neither ABC nor the timing run buffers it, and the worst is driven
by one NOR2x1 with 1,536 loads (5,242 ps on that gate alone).

Layout
------

``make pnr`` lays out the units of ``PNR_RANK_UNITS`` and ``PNR_HOST_UNITS``
(``syn/pnr.mk``) one at a time with the stock OpenROAD flow, from the
configuration and constraints of their top, because neither top fits the
flow's run time and memory whole.

* A unit is synthesized flat and placed at 40% core utilization with a
  density of 0.60 and a 2 µm macro halo. At 40% the pins go on M4 and M5 two
  tracks apart, about 10 sites per micron of edge, so a unit with more port
  bits than that gets a larger die (``cnmp_rank_slots`` and
  ``cnmp_rank_rd_step`` at 25%). The units with the most port bits, which are
  register state or wide buses from their neighbours, place them on M4 to M7
  one track apart instead (about 36 sites per micron), with the die sized for
  them in ``syn/pnr.mk``. A die sized for 5,622 pins two tracks apart
  (``cnmp_rank_addr_gen``, 177 µm of edge) ran out of memory in detailed
  route at 13.9 GB, a fifth of the way through its first pass.
* Every port has a maximum delay of 20% of the period for setup and a
  minimum delay of 0 ps for hold (``syn/rank/constraint.sdc``,
  ``syn/host/constraint.sdc``), so an input may change at the clock edge and
  nearly every input path gets hold buffers. The resizer's cap of 20% new
  buffers is lifted in the repair steps (``syn/asap7/hold_repair.tcl``),
  because small units with many ports exceed it.
* Hold is repaired with a 20 ps margin, because the flow repairs it on
  estimated parasitics and sign-off uses extracted ones.
* After detailed route, ``syn/pnr_check.tcl`` reports the worst setup and hold
  slack at the WC and BC corners on OpenRCX parasitics, the unrouted nets, the
  router's DRC count and the constraint check. A unit passes with every net
  routed, no DRC violation, a clean constraint check and no negative slack at
  either corner. A missing summary or a line of unknown form fails it.

Each row is one run of ``make pnr-<unit>`` with the present port delays and
RTL, with cells excluding fillers, taps and decaps. The hold buffers at the
inputs account for most of the growth of small units over their synthesized
size.

========================== ====== ========= ========= =========== ========= === ======
Target                     Cells  Setup WC  Hold WC   Setup BC    Hold BC   DRC Result
========================== ====== ========= ========= =========== ========= === ======
``pnr-cnmp_rank_window``   230    +968.3 ps +55.8 ps  +1,053.2 ps +25.1 ps  0   PASS
``pnr-cnmp_rank_unpack``   268    +716.8 ps +65.3 ps  +931.7 ps   +33.2 ps  0   PASS
``pnr-cnmp_host_mg_abort`` 996    +908.8 ps +26.7 ps  +1,020.1 ps +13.3 ps  0   PASS
``pnr-cnmp_fp32_add``      2,745  +587.7 ps +40.3 ps  +1,071.4 ps +18.4 ps  0   PASS
``pnr-cnmp_fp32_mul``      5,565  +354.6 ps +38.4 ps  +956.8 ps   +14.8 ps  0   PASS
``pnr-cnmp_fp_dequant``    5,097  +361.7 ps +48.0 ps  +964.4 ps   +20.1 ps  0   PASS
``pnr-cnmp_rank_slots``    7,470  +413.7 ps +67.9 ps  +785.0 ps   +26.7 ps  0   PASS
``pnr-cnmp_rank_sched``    15,754 +443.6 ps +43.8 ps  +1,000.8 ps +10.8 ps  0   PASS
``pnr-cnmp_host_sp_queue`` 11,909 +775.4 ps +80.3 ps  +1,137.8 ps +36.1 ps  0   PASS
``pnr-cnmp_rank_rd_step``  14,524 +276.4 ps +46.1 ps  +722.9 ps   +17.9 ps  0   PASS
``pnr-cnmp_rank_rd_slots`` 25,287 +532.5 ps +90.9 ps  +845.8 ps   +32.2 ps  0   PASS
``pnr-cnmp_rank_addr_gen`` 21,026 +677.1 ps +57.4 ps  +912.7 ps   +24.5 ps  0   PASS
========================== ====== ========= ========= =========== ========= === ======

The other 10 units of the lists have not been laid out. Each unit took 30
minutes to 3 hours on two cores beside the other runs
(``cnmp_rank_addr_gen``, its pins on four layers, was clean only after the
29th pass of detailed route), and the runs were stopped to leave the machine
to synthesis and CI.

* ``cnmp_host_mg_cpl`` (4,898 port bits, 40%) was stopped a tenth of the way
  through the first pass of detailed route at 8.5 GB, and
  ``cnmp_rank_dram_sched`` in global route.
* ``cnmp_rank_regs``, ``cnmp_rank_mailbox``, ``cnmp_host_sp_sel``,
  ``cnmp_host_df_pf``, ``cnmp_host_df_axi``, ``cnmp_host_df_items``,
  ``cnmp_host_sp_pack`` and ``cnmp_host_df_rings`` were not started with the
  present settings.

The largest units (``cnmp_rank_acc``, ``cnmp_rank_read_return``,
``cnmp_rank_res_fold``, ``cnmp_host_regs``, ``cnmp_host_chan_port`` and the
merge's input, order, adder, slot and writer units) are more than the flow can
route here and take no size parameters, so only ``make synth`` times them. The
merge adder lane is laid out as ``cnmp_fp32_add``.

Gate-level checks
-----------------

``make gate`` runs four checks on the netlists that ``make synth`` writes
(``GATE_RANK_NETLIST``, ``GATE_HOST_NETLIST``), each also a test run by name
outside CI with a limit of ``GATE_TIMEOUT`` (7,200 s). The RAM macros use the
models in ``syn/asap7/ram/models/``.

* ``gate_rank_reset`` and ``gate_host_reset`` run the netlist in Icarus from X.
  ``rst_n`` is held low for 16 cycles with every input idle, and in each of the
  200 cycles after release every control output must be 0 or 1. For the rank
  these are ``rank_ctl_pkt_rsp_valid``, ``rank_ctl_win_released``,
  ``rank_dram_cmd_valid`` and every bit of ``rank_dram_cmd``. For the host they
  are every AXI valid and ready the host drives, ``s_apb_pready``,
  ``host_ctl_req_valid`` and ``irq``.
* ``gate_rank_smoke`` runs ``rank_smoke`` in Verilator on the rank netlist with
  only the checkers on the top's ports, and ``gate_sys_smoke`` runs
  ``sys_smoke`` on the host netlist with ``dv/gate/cnmp_host_top.sv`` holding
  the unbuilt channels idle.

The macro models read X from a word never written and the wrappers do not
reset their read-hold register, so the reset checks show that no control
output depends on RAM contents before they are written. In Icarus every
combinational cell is replaced by assignments that
``dv/gate/cnmp_gate_inline.py`` builds from the platform's cell model, because
the models as they are need about 14 GB for the rank. All 169 cells were
compared with their inlined form over every 0, 1, X and Z input.

For Verilator, flops come from ``dv/gate/cnmp_gate_seq_cells.v`` (checked
against the UDPs in Icarus over 20,000 random steps), and
``dv/gate/cnmp_gate_share.py`` merges repeated modules, because a whole
netlist does not fit one Verilator model. The asynchronously reset flop
(``DFFASRHQNx1``) holds ``QN`` at its reset or set value for as long as
``RESETN`` or ``SETN`` is low, as the UDP does. An edge-only model is not
enough in a two-state simulator, because a reset synchronizer that starts at
its reset value never makes the internal reset fall, and the flops behind it
keep their random state until the first clock edge. The build runs in two
steps. Verilator's first pass over the testbench and whole netlist (7.2 GB on
the rank) only writes the makefile of the blocks, which are then verilated
and compiled ``GATE_BLOCK_JOBS`` (2) at a time (about 4 GB each).

``gate_host_reset`` and ``gate_sys_smoke`` have not been run. The host netlist
of ``make synth-host`` has 4,291,486 cells, so
``gate_host_reset`` would need about 30 GB in Icarus at the 7 kB a cell
measured on the channel port, which is more than the machine has. ``gate_rank_smoke`` passes on the
netlist of the present rank RTL at its seed and at Verilator seeds 1 to 40.
``gate_rank_reset`` passes on it in 526 s, and the Verilator build takes
about an hour at a peak of 8.6 GB.
