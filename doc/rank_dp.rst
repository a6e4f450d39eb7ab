Rank data path
==============

The rank data path takes DRAM read data from both subchannels, checks and
buffers whole bursts, and adds them into the accumulator copies of their bag
slots. It is two units. ``cnmp_rank_read_return`` owns the 128-entry return
buffer and decides which filled entry goes next. ``cnmp_rank_reduce`` owns
the lanes, the accumulators and the per-slot state that the result unit
reads. Their ports are those of the rank unit interfaces.

.. code-block:: text

   dram[s] -> rr_ecc[s] -> write port -> return buffer -> rr_release -> reduce
   ds_rr_rd[s] --^ (issue FIFO)             ^ alloc, free list (ag, sched)

   reduce: rd_step -> rd_lane x32 (dequant, unpack, mul, add) -> write-back buffer -> acc banks
              ^ rd_slots (slot rows, counts, term ring)              result read port ^

Read return
-----------

Each subchannel has its own ``cnmp_rank_rr_ecc``. The eight beats of a cycle
are registered, decoded by eight ``cnmp_hsiao_dec`` and registered again.
The first half of a burst waits in a staging register, and the whole burst
then moves into a one-burst register with the entry index popped from a
24-deep FIFO of issued RDs. Read data comes back in RD order, so the FIFO
head names the burst. Bit 39 of a beat is dropped at the input.

Both subchannel registers share the single write port of the return buffer
(``cnmp_ram_1r1w``, 128 x 512), and subchannel 0 wins a tie. A subchannel
completes at most one burst every two cycles, so the loser is written in the
next cycle and nothing stalls the DRAM side (design review R3).

``cnmp_rank_rr_release`` keeps every entry's ``rb_meta_t`` and flags in
flops:

* ``busy`` from allocation to free, ``filled`` from the buffer write (at once
  for a marker), ``picked`` once handed over;
* ``dropped`` when a DRAM scheduler discarded the queued burst of an aborted
  slot (``ds_rr_discard_*``). The entry counts as filled and leaves as a
  marker with ``poison`` and, unless already poisoned, cause ``CAUSE_ABORT``.
  A dropped parameter burst also releases its row's data bursts;
* ``ecc_poison`` when a beat was uncorrectable. The burst leaves with
  ``poison`` and, unless already poisoned, cause ``CAUSE_ECC``;
* ``param_ready`` for INT data bursts, set when the row's parameter burst is
  written, or at allocation if it was written before;
* ``det_head`` for the oldest unreleased entry of a deterministic slot.

The lowest free entry is encoded from the next-cycle state and registered as
``rr_ag_free_idx``. A parameter burst's write captures scale and bias from
bytes 56 to 63, which are row bytes R-8 to R-1. INT8 takes FP32 scale and
bias at bytes 56 and 60, and INT4 converts the FP16 values at bytes 60 and 62
with ``cnmp_fp16_to_fp32``. They are attached to every burst of the row when
it is handed over.

An entry is eligible when it is busy, filled and not picked, an INT data
burst also has ``param_ready``, and a deterministic one also has
``det_head``. A 128-way ``cnmp_arb_rr`` picks one per cycle and reads the
buffer. The data, metadata and parameters go into a three-deep output FIFO
that drives ``rr_rd_*``, and a pick is made only while the FIFO has room
counting the burst in flight.

In the handover cycle a data burst or marker frees its own entry. Every burst
of an INT row, the parameter burst included, counts one on the parameter
entry, which is freed when the count reaches ``row_bursts``. The up to two
frees a cycle are reported on ``rr_sched_rb_free`` one cycle later.
Deterministic entries form a linked list per slot, and releasing the head
passes ``det_head`` to its successor, so one deterministic slot releases at
most one burst every two cycles without holding back other slots.

Corrected beats are counted per burst and reported with the entry's tenant on
``rr_regs_ecc_corr_*``. A burst with an uncorrectable beat is reported once
on ``rr_regs_ecc_uncorr_*``.
Reduction pipeline
------------------

A burst is taken into ``cnmp_rank_rd_step`` and issued as one or more steps,
one a cycle. Each step carries a ``rd_step_t`` record down a shift register
that moves with the FP units and is pushed into the write-back buffer 11
stages after its issue. Each of the 32 lanes (``cnmp_rank_rd_lane``, kept in
the hierarchy with ``keep_hierarchy``) registers its own copy of every step
field that its arithmetic uses, one stage before the unit that uses it, so
no step flop drives more than 32 copies. Flattened, synthesis would merge
the copies back into one flop.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - pass and destination from the slot row in hand, read-after-write gap
       check, integer lanes extracted
   * - 1 to 4
     - ``cnmp_fp_dequant`` on 32 lanes (INT rows), raw burst delayed
   * - 4
     - FP16, BF16 or FP32 element unpacked in each lane (``cnmp_rank_unpack``)
   * - 5 to 7
     - ``cnmp_fp32_mul`` by the weight, or by 1.0 for unweighted bags
   * - 6
     - accumulator read issued
   * - 7
     - read data patched from the write-back buffer and the done stage
   * - 8 to 10
     - ``cnmp_fp32_add`` of the term and the accumulator half
   * - 11
     - sum pushed into the write-back buffer, slot counts updated

FP16 and BF16 bursts take one step, FP32 one step on the 16 lanes of one
half, INT8 two and INT4 four. A step whose elements all lie at or past
``dim`` is not issued, but a burst with no element (a marker, a poisoned
burst, a parameter-only burst or a burst of an aborted slot) takes one empty
step so that it is counted in order. The multiply by 1.0 makes every NaN
canonical before the first-term write.

Two conditions stop the whole pipeline, both decided one cycle ahead so that
the enable is one flop:

* a result read takes every bank in the cycle after its request, so a step
  that needs its accumulator read then is held for one cycle;
* a sum that finds the write-back buffer full with no entry of its own
  address holds the pipeline until a bank drains one (tested in
  ``cnmp_rank_acc`` on the buffer's next state).

The checker asserts that the registered enable equals these conditions in
its own cycle (``a_advance_exact``).
Accumulators
------------

Each copy is a bank of 256 x 1024 bits at address ``slot*8 + word``, word
``w`` holding elements ``32w`` to ``32w+31``, built from two ``cnmp_ram_1rw``
of 256 x 512 bits with a shared address, so a step writes only the halves it
covers. The 16-element half is the unit of every hazard check.

A copy's sum starts from its first term. ``cnmp_rank_rd_slots`` keeps an
``init`` bit per slot, copy and half (2,048 flops), cleared on
``slots_rd_open``. A step on a half whose bit is clear adds its term to -0.0
and sets the bit at issue. A step whose halves are all first issues no read.

The init bits, the term ring tail and the count of the term's bursts issued
form the slot's row (``slot_row_t``). The step unit reads the row when a
burst is taken in, keeps it in a register while the burst's steps issue and
writes it back one cycle after each issue. A burst of the same slot takes the
row from the register, and a burst whose slot was written back in the
previous cycle takes that write. An open always finds the slot with no row
write in flight (``a_row_write_not_open``).

The write-back buffer has eight one-word entries with a half mask. A push to
an address already in the buffer merges into its entry, so forwarding needs
no age order. Per bank, a result read comes first, then the reduction's read,
and the buffer drains into a bank that neither uses. Read data is patched
half by half from the buffer entry and then from the newer stage 11 sum.

The read of stage 6 sees sums that reach stage 11 one cycle later. A step
three stages behind another on the same half takes the stage 11 sum into the
adder input at stage 8. A step that needs a read waits in stage 0 while a
step with an overlapping half of the same slot, copy and word is in stage 1
or 2. Stalls freeze every stage, so these distances hold, and a read whose
data arrives during a stall is parked in a hold register.
Slot state and completion
-------------------------

Per slot the reduction keeps the allocations outstanding (+1 on
``ag_rd_slot_alloc``, -1 when the last step of a burst or marker is pushed in
stage 11), an end mark flag, the poison flag with its first cause, and
``touched`` per copy, set once any init bit of the copy is set.
``rd_res_complete`` is the end mark flag with no allocation outstanding,
while the slot is active, and every result read from the next cycle on sees
every sum. The end mark flag and the term count are dropped while the slot is
inactive, because the open notice reaches the reduction one cycle after
``slots_state`` shows the new bag, and terms left by an aborted deterministic
slot must not show for the new bag.

The data of a poisoned burst, and of any burst of a slot that is aborted or
not active, is not added, but the burst is still counted.
Deterministic terms
-------------------

A deterministic slot uses its 4 KiB as a ring of 64 halves of 16 FP32. Ring
position ``H`` (0 to 63) is copy ``H[5:4]``, word ``H[3:1]`` and half
``H[0]``, and term ``k`` element ``e`` lies at ``H = (base_k + e/16) mod 64``.
Terms are packed, each ``dim/16`` halves long, so the ring holds
``floor(64 / (dim/16))`` terms (4 at dim 256, 64 at dim 16). The scheduler
admits a deterministic row only while its slot has a place free, counting
places back on ``rd_sched_term_free``. The checker asserts that a starting
term fits (``a_term_place_free``).

Bursts of a term arrive in allocation order and are written without an add
at the slot's tail, which moves by ``dim/16`` after the row's last
allocation. A term that starts on an odd half has passes that straddle two
words, issued as two single-half steps with the lane halves swapped. A
poisoned marker stands for a refused row and advances the ring like a term,
and an end-only marker has no term.

``rd_res_term_avail`` counts terms whose last step has been pushed, and
``res_rd_term_pop`` removes the head. The result unit reads chunk ``c`` of
the head term from word ``H[3:1]`` at ``H = head + c`` and takes copy
``H[5:4]``, half ``H[0]``. The head position is given on
``rd_res_term_head``.
Verification
------------

The reduction testbench (``dv/unit/rank_reduce``) drives bursts of every
format into ``cnmp_rank_reduce`` with random gaps and allocations that run
ahead of the data, acts as the result unit, and compares every element bit
for bit against a C model (binary32 SSE arithmetic, ``fmaf`` for
dequantization, canonical NaN) that adds in acceptance order. It checks
``rd_res_complete`` against the end mark and the allocation count, and the
error, cause and touched flags.

.. list-table::
   :header-rows: 1

   * - Test
     - Traffic
     - Checks
   * - ``rank_reduce_random``
     - default and deterministic bags, all formats, poison, stray result reads
     - values, terms, flags, completion
   * - ``rank_reduce_hazard``
     - rows of one word, all in copy 0, offered back to back
     - read-after-write on one word and one half
   * - ``rank_reduce_det``
     - deterministic bags only, three at a time, terms read late, rows
       admitted only with a place free
     - term values, ring positions, rings filled to every place
   * - ``rank_reduce_rate``
     - BF16 rows of 256 bytes, 1 to 8 rows a bag, every word read once
     - at least 0.8 bursts per cycle
   * - ``rank_read_return``
     - DRAM and address generator stand-ins, ECC errors, three traffic mixes,
       two aborted slots with about half of their bursts discarded
     - data, poison, parameters, deterministic order, discards, frees, ECC
       counts
