Rank data path
==============

The rank data path takes DRAM read data from both subchannels, checks and
buffers whole bursts, and adds them into the accumulator copies of their bag
slots. ``cnmp_rank_read_return`` owns the 128-entry return buffer and decides
which filled entry goes next. ``cnmp_rank_reduce`` owns the lanes, the
accumulators and the per-slot state that the result unit reads. Their ports
are those of the rank unit interfaces.

Read return
-----------

Each subchannel has its own ``cnmp_rank_rr_ecc``, which decodes the eight
beats of a cycle between two registers, stages the first half of a burst and
moves the whole burst into a one-burst register with the entry index from a
24-deep FIFO of issued RDs. Both subchannels share the single write port of
the return buffer (128 x 512), and subchannel 0 wins a tie. A subchannel
completes at most one burst every two cycles, so the loser is written in the
next cycle and nothing stalls the DRAM side.

``cnmp_rank_rr_release`` keeps every entry's ``rb_meta_t`` and these flags in
flops:

* ``busy`` from allocation to free, ``filled`` from the buffer write (at once
  for a marker), ``picked`` once handed over;
* ``dropped`` when a DRAM scheduler discarded the queued burst of an aborted
  slot. The entry counts as filled and leaves as a marker with ``poison`` and
  ``CAUSE_ABORT`` unless already poisoned. A dropped parameter burst also
  releases its row's data bursts;
* ``ecc_poison`` when a beat was uncorrectable, so the burst leaves with
  ``poison`` and ``CAUSE_ECC`` unless already poisoned;
* ``param_ready`` for INT data bursts, set once the row's parameter burst is
  written;
* ``det_head`` for the oldest unreleased entry of a deterministic slot.

The lowest free entry is registered as ``rr_ag_free_idx``. A parameter burst's
write captures bytes 56 to 63, which are row bytes R-8 to R-1. INT8 takes the
FP32 scale and bias at bytes 56 and 60, and INT4 converts the FP16 values at
bytes 60 and 62. They are attached to every burst of the row as it is handed
over.

An entry is eligible when it is busy, filled and not picked, and an INT data
burst also needs ``param_ready`` and a deterministic one ``det_head``. A
128-way ``cnmp_arb_rr`` picks one per cycle into a three-deep output FIFO that
drives ``rr_rd_*``, only while the FIFO has room counting the burst in flight.
Default-mode entries are released in any order, and deterministic ones per
slot in allocation order, at most one burst every two cycles per slot.

In the handover cycle a data burst or marker frees its own entry. Every burst
of an INT row counts one on the parameter entry, which is freed when the count
reaches ``row_bursts``. The up to two frees a cycle are reported on
``rr_sched_rb_free`` one cycle later. Corrected beats are counted per burst on
``rr_regs_ecc_corr_*``, and a burst with an uncorrectable beat is reported
once on ``rr_regs_ecc_uncorr_*``.

Reduction pipeline
------------------

A burst is taken into ``cnmp_rank_rd_step`` and issued as one or more steps,
one a cycle, each carrying a ``rd_step_t`` record down a shift register that
moves with the FP units. Each of the 32 lanes (``cnmp_rank_rd_lane``) keeps
its own registered copy of the step fields. The lanes are kept with
``keep_hierarchy``, because a flat synthesis merges the copies back into one
flop with 32 times the load.

======= =====================================================================
Stage   Work
======= =====================================================================
0       slot row in hand, read-after-write gap check, integer lanes extracted
1 to 4  ``cnmp_fp_dequant`` on 32 lanes for INT rows
4       FP16, BF16 or FP32 element unpacked (``cnmp_rank_unpack``)
5 to 7  ``cnmp_fp32_mul`` by the weight, or by 1.0 for unweighted bags
6       accumulator read issued
7       read data patched from the write-back buffer and stage 11
8 to 10 ``cnmp_fp32_add`` of the term and the accumulator half
11      sum pushed into the write-back buffer, slot counts updated
======= =====================================================================

FP16 and BF16 bursts take one step, FP32 one step on the 16 lanes of one half,
INT8 two and INT4 four. A step whose elements all lie at or past ``dim`` is not
issued. A parameter burst that holds elements is reduced and placed like any
data burst (an INT8 table at ``dim`` 48 with one burst per row issues two
read-modify-writes for it). A burst with no element (a marker, a poisoned
burst, a parameter burst wholly past ``dim`` or a burst of an aborted slot)
still takes one empty step so that it is counted in order. The multiply by 1.0
makes every NaN canonical before the first-term write.

Two conditions stop the whole pipeline, both decided a cycle ahead so that the
enable is one flop (``a_advance_exact``):

* a result read takes every bank in the cycle after its request, so a step
  that needs its accumulator read then is held for one cycle;
* a sum that finds the write-back buffer full with no entry of its own address
  holds the pipeline until a bank drains one.

Accumulators
------------

The accumulators are four single-port banks of 256 x 1024 bits, each built
from two 256 x 512 RAMs so that a step writes only the halves it covers. Word
``w`` of a copy holds elements ``32w`` to ``32w+31``, and the 16-element half
is the unit of every hazard check. Copy ``c`` of word ``w`` of slot ``s`` is
placed at address ``s*8 + w`` of bank ``(c + w + s) mod 4`` (``acc_bank`` in
``cnmp_pkg``). The four copies of one address fill the four banks, rotated by
``(w + s) mod 4``, so a result read of one address returns every copy.

The rotation spreads successive read-modify-writes over the banks. The bursts
of a row go to successive words and so to successive banks, and the same row
of bags in neighbouring slots goes to different banks. Note that with one bank
per copy every burst of a row, and the same row of bags that advance together,
would read one bank, and the write-backs to that bank could not drain while it
is read.

A step carries its ``copy`` from stage 0 and its ``bank`` from stage 2, where
the bank is computed from the registered stage 1 record to keep the sum off the
issue path. The read-after-write gap at stage 0 compares slot, copy, word and
half. The stage 8 forward, the buffer and the read patch compare bank and
address. Both tests are exact because the placement is one to one.

A copy's sum starts from its first term. ``cnmp_rank_rd_slots`` keeps an
``init`` bit per slot, copy and half, cleared on ``slots_rd_open``. A step on a
half whose bit is clear adds its term to -0.0 and sets the bit at issue, and a
step whose halves are all first issues no read. The init bits, the term ring
tail and the count of bursts issued form the slot's row (``slot_row_t``). An
open always finds the slot with no row write in flight
(``a_row_write_not_open``).

The write-back buffer has eight one-word entries with a half mask, and a push
to an address already in it merges into its entry. Per bank a result read
comes first, then the reduction's read, and the buffer drains one entry into
every bank that neither uses. Read data is patched from the buffer and then
from the newer stage 11 sum, a step three stages behind another on the same
half takes the stage 11 sum at stage 8, and a step that needs a read waits in
stage 0 while an overlapping half of the same slot, copy and word is in stage
1 or 2. The checker keeps the newest pushed value of every half by slot, copy
and word. The operand that the lanes add to a half they read at stage 8,
forwarded or not, must equal the stage 11 sum when stage 11 pushes the same
slot, copy, word and half, and the kept value otherwise (``a_read_newest``).
A missed or a false forward therefore fails the check.

Slot state
----------

Per slot the reduction keeps the allocations outstanding (+1 on
``ag_rd_slot_alloc``, -1 when a burst's last step reaches stage 11), an end
mark flag, the poison flag with its first cause, and ``touched`` per copy.
``rd_res_complete`` is the end mark with no allocation outstanding while the
slot is active, and a result read from the next cycle on sees every sum. The
end mark and the term count are dropped while the slot is inactive, because the
open notice arrives one cycle after ``slots_state`` shows the new bag. The data
of a poisoned burst, or of a burst of a slot that is aborted or not active, is
not added, but the burst is counted.

Deterministic terms
-------------------

A deterministic slot uses its 4 KiB as a ring of 64 halves of 16 FP32. Ring
position ``H`` is copy ``H[5:4]``, word ``H[3:1]`` and half ``H[0]``, and term
``k`` element ``e`` lies at ``H = (base_k + e/16) mod 64``. Terms are packed at
``dim/16`` halves each, so the ring holds ``floor(64 / (dim/16))`` terms. The
scheduler admits a deterministic row only while its slot has a place
(``a_term_place_free``).

Bursts of a term arrive in allocation order and are written without an add at
the slot's tail, which moves by ``dim/16`` after the row's last allocation. A
term that starts on an odd half straddles two words and is issued as two
single-half steps with the lane halves swapped. A poisoned marker advances the
ring like a term, and an end-only marker has no term. ``rd_res_term_avail``
counts terms whose last step has been pushed, and ``res_rd_term_pop`` removes
the head at ``rd_res_term_head``.

Testbench
---------

The reduction testbench (``dv/unit/rank_reduce``) drives bursts of every format
into ``cnmp_rank_reduce`` with random gaps and allocations that run ahead of
the data, acts as the result unit, and compares every element bit for bit with
a C model (binary32 SSE arithmetic, ``fmaf`` for dequantization, canonical
NaN) that adds in acceptance order. It also checks completion against the end
mark and the allocation count, and the error, cause and touched flags.

====================== =============================================================================
Test                   Stimulus and check
====================== =============================================================================
``rank_reduce_random`` default and deterministic bags of all formats, poison, stray result reads
``rank_reduce_hazard`` rows of one word, all in copy 0, back to back
``rank_reduce_det``    deterministic bags only, three at a time, terms read late, rings filled to
                        every place
``rank_reduce_rate``   BF16 rows of 256 bytes, 1 to 8 rows a bag, at least 0.8 bursts per cycle
``rank_reduce_skew``   one-word BF16 and FP32 rows of 32 bags, slot ``s`` ``s`` rows behind slot 0,
                        0.7 and 1 burst per cycle offered, at least 0.70 accepted at 0.7
``rank_read_return``   the read return with DRAM and address generator models, ECC errors, three
                        traffic mixes, two aborted slots with about half of their bursts discarded
====================== =============================================================================
