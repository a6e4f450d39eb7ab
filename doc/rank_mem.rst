Rank memory path
================

The memory side of the rank engine turns rows into DRAM reads. The address
generator (``cnmp_rank_addr_gen``) checks each row against its table, splits
it into 64-byte bursts and gives every burst a return buffer entry. Each
subchannel has its own DRAM scheduler (``cnmp_rank_dram_sched``), which holds
the bursts in a 48-entry read queue and issues ACT, RD and PRE under the
timing set. The window controller (``cnmp_rank_window``) is shared by both
schedulers and runs the ownership handshake with the host controller.

.. code-block:: text

   mbx_ag_row -> S1 row -> S2 table -> S3 check, offset -> S4 addresses -> splitter
                                                                     |  alloc (rr, rd)
                                                                     v  one cycle later
                        ag_ds_req[0] -> dram_sched[0] -> rank_dram_cmd[0]
                        ag_ds_req[1] -> dram_sched[1] -> rank_dram_cmd[1]
                                           ^  open, ACT allowed, PREA request
                                           |  PREA ready, PREA issued
                                        window <-> ctl_rank_win_*

Sub-modules are ``cnmp_rank_ds_bank_timer`` (bank state and timing counters)
and ``cnmp_rank_ds_oldest`` (oldest-entry pick from an age matrix).

Address generator
-----------------

The generator is a four-stage row pipeline in front of a burst splitter. S1
registers the row, S2 the table descriptor, S3 checks owner, validity and
bounds and computes ``local_row * row_bursts``, and S4 adds the base. The
splitter emits one allocation per cycle while ``rr_ag_free_valid`` is high and
maps each burst address with the registered ``col_bits``.

Every allocation drives ``ag_rr_alloc_valid`` and ``ag_rd_slot_alloc_valid``
in the same cycle, and a data burst reaches its read queue one cycle later.
INT8 and INT4 rows emit their last burst first with ``param_burst`` set, then
bursts 0 to ``row_bursts - 2`` with ``param_idx`` naming the parameter burst's
entry. The end mark goes on the last allocation of the bag's last row, which
for an INT row is not its highest burst.

A row is refused with ``CAUSE_OWNER`` when the table is not valid, has another
owner, or has ``row_bursts`` outside 1 to 16, and with ``CAUSE_BOUNDS`` when
``local_row`` is not below ``rows``. A refused row sends one poisoned marker
allocation and one ``ag_regs_bounds_err`` pulse. An end-only row sends one
marker allocation. A row with ``abort_bag`` set has every allocation poisoned
with ``CAUSE_ABORT``.

Unused reservations go back on ``ag_sched_ret`` one cycle after the allocation:

===================== ================ ======= =========
Allocation            ``rq0``          ``rq1`` ``rb``
===================== ================ ======= =========
burst on subchannel 0 0                1       0
burst on subchannel 1 1                0       0
refused row           ``n``            ``n``   ``n - 1``
end-only marker       nothing returned
===================== ================ ======= =========

Here ``n`` is what the mailbox reserved for the row. It is ``row_bursts`` for
a table with 1 to 16 bursts, and 1 for any other value, so a misprogrammed
table reserves one burst per row.

DRAM scheduler
--------------

Read queue
~~~~~~~~~~

The queue is 48 entries of flops. An entry holds bank group and bank, row,
column, return buffer index, slot and tenant, a first mark, a valid bit and a
hit bit kept current by the commands while the entry's row is open. A new
entry goes to the lowest free index and into two 48 x 48 flop matrices, an
age matrix and a same-bank matrix.

Selection and issue
~~~~~~~~~~~~~~~~~~~

Selection takes two stages.

#. Select. From flops only, two one-hot picks are made with the age matrix and
   registered with the chosen entry's fields. The RD pick is the oldest hit
   whose bank, bank group and subchannel allow an RD in the next cycle. The
   ACT/PRE pick is the oldest miss whose bank can take an ACT (bank closed) or
   a PRE (bank open, no waiting hit or hit cap reached) in the next cycle.
#. Issue. Both picks are checked again against the live state, which includes
   the command of the select cycle. The RD goes first, and the ACT or PRE
   issues when no RD does.

Timing readiness is "legal next cycle if nothing issues now" for the select
and "legal now" for the issue, so with tCCD_S of 2 an RD can issue every other
cycle. PREA goes first while the window controller requests it.

A burst whose tenant holds no other entry in the queue when it arrives is
marked first. Both picks take the oldest marked request if there is one, and
the oldest request otherwise. A marked burst still waits for the earlier hits
to the open row, but not for the older misses of its bank, which could cost a
new tenant up to 47 x 27 = 1,269 cycles.

Abort discard
~~~~~~~~~~~~~

An entry whose slot is aborted in ``slots_state`` is dropped without an RD.
The lowest such entry is picked and registered, and it leaves in the next
cycle in which no RD issues, reported on ``ds_sched_rq_free`` and
``ds_rr_discard_*``. Discards also run while the window is closed.

Row-hit cap
~~~~~~~~~~~

Each entry has a registered flag that an older entry of its bank waits for
another row, and every RD issued with that flag counts for its bank. After
four, the bank takes no more RDs and may be precharged with hits waiting, so
the older request is opened next. ACT, PRE and PREA clear the count.

Timing counters
~~~~~~~~~~~~~~~

``cnmp_rank_ds_bank_timer`` holds down-counters per bank for tRCD, tRAS and
the next ACT (the later of tRC and tRP), per bank group for tCCD_L and
tRRD_L, and per subchannel for tCCD_S, tRRD_S and the last four ACTs for tFAW.
A counter is loaded with ``t - 1`` and reaches zero ``t`` cycles after the
command. The timing set comes from a registered copy of ``regs_cfg.timing``.

Window controller
-----------------

======== ======== =======================================================================
State    Released Schedulers
======== ======== =======================================================================
idle     1        nothing issues
open     0        every command, ACT while close is low
closing  0        RD and PRE, PREA once both subchannels report every open bank past tRAS
tRP wait 0        nothing issues
drain    1        nothing issues, waiting for grant to drop
======== ======== =======================================================================

Released falls in the cycle after grant is first sampled and rises ``t_rp``
cycles after the PREA, which both subchannels issue in the same cycle. The ACT
enable is gated with the raw ``ctl_rank_win_close`` input, because no ACT may
issue in the cycle close is first sampled. This leaves a short combinational
path from ``ctl_rank_win_close`` to ``rank_dram_cmd``.

Signals between the schedulers and the window controller:

====================== ===== ===================================
Signal                 Width Meaning
====================== ===== ===================================
``win_ds_open``        2     the subchannel may issue this cycle
``win_ds_act_allow``   2     ACT allowed (open and close low)
``win_ds_prea_req``    2     issue PREA this cycle
``ds_win_prea_ready``  2     every open bank has met tRAS
``ds_win_prea_issued`` 2     PREA issued this cycle
====================== ===== ===================================

Checkers
--------

Bound checkers in ``rtl/rank/chk`` assert:

* address generator: row stream stable while valid and not ready, every data
  burst allocated before it is queued and queued once, at most one queue
  request per cycle, refused rows send a poisoned marker;
* DRAM scheduler: of two valid entries exactly one is the older in the age
  matrix, no request to a full queue, every RD or discard reported as
  a free entry and no discard with an RD, one command per cycle, no
  command outside the window, no ACT without the ACT enable, no RD to a closed
  bank or another row, every bank closed while the subchannel may not issue
  (before a grant and from its PREA on), tRCD, tRAS (PRE and PREA), tRC, tRP,
  tCCD_S/L, tRRD_S/L and tFAW from their own reference counters;
* window controller: no ACT enable from the cycle close is sampled, PREA only
  after tRAS on both subchannels and once per close, released ``t_rp`` cycles
  after the later PREA, and the last command within 48 cycles of close with the
  default timing set.

Verification
------------

The unit testbench (``dv/unit/rank_dram_sched``) drives both schedulers and
the window controller with a request stream that reserves each row in both
queues first, as the tenant scheduler does. Its timing and window checker is
written from the interface specification, and it checks that every request
issues once at its own address and open row, and the row-hit cap. The address
generator has no unit testbench and is covered by the rank tests.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
     - Check
   * - ``rank_dram_sched_perf``
     - random 256-byte BF16 rows over 16 tables, window open for 200,000
       cycles, default timing
     - each data bus busy at least 70%
   * - ``rank_dram_sched_window``
     - random rows, windows of 30 to 3,000 cycles, default timing, one run
       with a reset under traffic
     - last command within 48 cycles of every close
   * - ``rank_dram_sched_hot``
     - rows of 1 to 16 bursts on 3 to 8 banks and 2 to 3 rows, default and
       random timing sets
     - every rule and the hit cap hold
   * - ``rank_dram_sched_abort``
     - random rows and windows, one slot of 32 aborted throughout
     - every request of that slot leaves once, by discard or RD, and only
       that slot's requests are discarded
