Arithmetic and ECC
==================

The common library holds the FP32 units of the reduction datapath and the
merge reducer, the row format converters and the Hsiao SEC-DED code that
protects DRAM beats. The units are written for the 533 MHz clock on ASAP7,
with about one 32-bit add or one 16x16 multiply in each stage.

Every FP32 result is IEEE binary32 rounded to nearest even. Subnormal inputs
and results are kept, with no flush to zero. Every NaN result is the canonical
quiet NaN 0x7FC00000, whatever the NaN inputs were. Infinities follow IEEE 754,
so ``inf - inf`` and ``0 * inf`` give NaN and overflow rounds to a signed
infinity. An exact zero sum of operands of opposite sign is +0.

Pipelined units
---------------

The adder, multiplier, dequantizer and mean divider share one interface.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``
     - in
     - 533 MHz clock
   * - ``rst_n``
     - in
     - asynchronous reset, active low, clears the valid bits only
   * - ``en``
     - in
     - advance enable, every stage holds while it is low
   * - ``in_valid``
     - in
     - the operands are taken on a rising edge with ``en`` and ``in_valid`` high
   * - ``out_valid``
     - out
     - the result is taken on a rising edge with ``en`` and ``out_valid`` high

An operand set taken on an enabled edge has its result on the output after
exactly ``LATENCY`` enabled edges. While ``en`` is low the result stays on the
output and ``out_valid`` holds, so a consumer that advances on the same
``en`` sees each result once. Data registers load only with ``en`` and the
valid bit of their stage, and the output is undefined while ``out_valid`` is
low.

.. list-table::
   :header-rows: 1

   * - Module
     - Inputs
     - Output
     - ``LATENCY``
   * - ``cnmp_fp32_add``
     - ``in_a[31:0]``, ``in_b[31:0]``
     - ``out_sum[31:0]``
     - 3
   * - ``cnmp_fp32_mul``
     - ``in_a[31:0]``, ``in_b[31:0]``
     - ``out_product[31:0]``
     - 3
   * - ``cnmp_fp_dequant``
     - ``in_scale[31:0]``, ``in_bias[31:0]``, ``in_q[7:0]``
     - ``out_value[31:0]``
     - 4
   * - ``cnmp_fp32_div_len``
     - ``in_sum[31:0]``, ``in_len[15:0]``
     - ``out_mean[31:0]``
     - 11

Adder
~~~~~

Stage 1 classifies both operands, compares their magnitudes and aligns the
smaller one with guard, round and sticky bits. Both alignments are computed
beside the compare, and the compare only selects one. Stage 2 adds or
subtracts the 27-bit significands and counts leading zeros. Stage 3
normalizes, rounds and packs. The left shift is capped so that the exponent
never falls below 1, which gives subnormal results without a separate path.

Multiplier
~~~~~~~~~~

Stage 1 forms four 12x12 partial products of the significands and, from the
leading zeros of both inputs, the normalizing shift and the exponent. A
product below the normal range is given a right shift instead. Stage 2 adds
the partial products into the 48-bit product. Stage 3 shifts, picks the frame
from the top product bit, rounds and packs.

Dequantizer
~~~~~~~~~~~

``cnmp_fp_dequant`` returns ``scale*q + bias`` with a single rounding, the
same result as a fused multiply-add of ``scale``, the exact FP32 value of
``q`` and ``bias``. INT8 rows use ``q`` from 0 to 255. INT4 rows use ``q``
from 0 to 15 with their FP16 scale and bias converted to FP32 first, which is
exact. The product of a zero ``q`` or a zero scale is a zero with the sign of
the scale, so ``-s*0 + 0`` is +0 and ``-0*q + -0`` is -0.

Stage 1 forms the exact 32-bit product of the scale significand and ``q`` and
places it and the bias in one 66-bit window. Bit 0 of the window lies 8 bits
below the product, so the sum is exact in the window except in two cases.

* A bias far below the product is shifted out of the window into a sticky
  bit. The product then has at least 24 bits above bit 8, so the sticky bit
  cannot change the rounding.
* A bias whose exponent is 34 or more above the scale's reduces the product
  to a sticky bit, because the product then lies below half an ulp of the
  bias in the lower binade.

Stage 2 adds or subtracts, and a negative difference is taken from a second
subtractor that runs in parallel. Stage 3 counts leading zeros and shifts,
with the same exponent cap as the adder, and stage 4 rounds and packs.

Mean divider
~~~~~~~~~~~~

``cnmp_fp32_div_len`` divides a sum by a bag length from 1 to 65535 and
returns the correctly rounded quotient, the same result as an IEEE FP32
division by the length converted to FP32. A length of 0 marks an empty bag
and returns +0, whatever the sum. There is no divide operator. The quotient
comes from a reciprocal and two remainder steps.

#. Stage 1 normalizes the sum significand and the length to 24 and 16 bits.
#. A table of 256 segments, indexed by the length bits below the leading
   one, gives a base and a slope, and stage 3 interpolates a reciprocal of
   about ``2^34/len``. Its relative error is below 4.3e-6 for every length.
#. Stage 4 multiplies the top 18 bits of the significand by the reciprocal
   into a first quotient estimate. Stages 5 and 6 form the remainder of that
   estimate exactly, from the low bits of the product only.
#. Stage 7 multiplies the remainder by the reciprocal, rounded to an integer,
   and stage 8 adds it to the estimate. The refined quotient is then either
   the true quotient or one above it.
#. Stages 9 and 10 compute the final remainder and correct the quotient by
   one in either direction. A nonzero remainder sets the sticky bit.
#. Stage 11 shifts subnormal results right, rounds and packs. Overflow
   cannot occur because the length is at least 1.

The table is the module ``cnmp_fp_recip_table``. It is generated by
``dv/scripts/gen_fp_vectors.py --table``, which also checks its worst
relative error over all 32768 normalized lengths.

Format converters
-----------------

``cnmp_fp16_to_fp32`` and ``cnmp_bf16_to_fp32`` are combinational and exact,
with ports ``in_value[15:0]`` and ``out_value[31:0]``. FP16 subnormals become
normal FP32 values, BF16 subnormals stay subnormal, and a NaN of either format
becomes 0x7FC00000.

Hsiao code
----------

The read return protects each 32-bit data word with a Hsiao (39,32) SEC-DED
code. A 40-bit DRAM beat carries ``{1'b0, check[6:0], data[31:0]}``. Bit 39
is always zero and the decoder takes bits 38 to 0. ``cnmp_hsiao_enc`` maps
``in_data[31:0]`` to ``out_check[6:0]``, and ``cnmp_hsiao_dec`` maps
``in_beat[38:0]`` to ``out_data[31:0]``, ``out_corrected`` and
``out_uncorrectable``. Both are combinational and take the matrix from
``cnmp_hsiao_pkg``.

Hsiao matrix
~~~~~~~~~~~~

Every data bit feeds three check bits, and every check bit covers 13 or 14
data bits. Check bit ``i`` is the XOR of the data bits whose row below lists
``i``. The columns are the weight-3 columns of seven bits in lexicographic
order, leaving out {0, 1, 5}, {2, 3, 6} and {4, 5, 6}.

+----------+------------+
| Data bit | Check bits |
+==========+============+
| 0        | 0, 1, 2    |
+----------+------------+
| 1        | 0, 1, 3    |
+----------+------------+
| 2        | 0, 1, 4    |
+----------+------------+
| 3        | 0, 1, 6    |
+----------+------------+
| 4        | 0, 2, 3    |
+----------+------------+
| 5        | 0, 2, 4    |
+----------+------------+
| 6        | 0, 2, 5    |
+----------+------------+
| 7        | 0, 2, 6    |
+----------+------------+
| 8        | 0, 3, 4    |
+----------+------------+
| 9        | 0, 3, 5    |
+----------+------------+
| 10       | 0, 3, 6    |
+----------+------------+
| 11       | 0, 4, 5    |
+----------+------------+
| 12       | 0, 4, 6    |
+----------+------------+
| 13       | 0, 5, 6    |
+----------+------------+
| 14       | 1, 2, 3    |
+----------+------------+
| 15       | 1, 2, 4    |
+----------+------------+
| 16       | 1, 2, 5    |
+----------+------------+
| 17       | 1, 2, 6    |
+----------+------------+
| 18       | 1, 3, 4    |
+----------+------------+
| 19       | 1, 3, 5    |
+----------+------------+
| 20       | 1, 3, 6    |
+----------+------------+
| 21       | 1, 4, 5    |
+----------+------------+
| 22       | 1, 4, 6    |
+----------+------------+
| 23       | 1, 5, 6    |
+----------+------------+
| 24       | 2, 3, 4    |
+----------+------------+
| 25       | 2, 3, 5    |
+----------+------------+
| 26       | 2, 4, 5    |
+----------+------------+
| 27       | 2, 4, 6    |
+----------+------------+
| 28       | 2, 5, 6    |
+----------+------------+
| 29       | 3, 4, 5    |
+----------+------------+
| 30       | 3, 4, 6    |
+----------+------------+
| 31       | 3, 5, 6    |
+----------+------------+

Decoder results
~~~~~~~~~~~~~~~

The syndrome is the recomputed check XOR the received check.

.. list-table::
   :header-rows: 1

   * - Syndrome
     - ``out_data``
     - ``out_corrected``
     - ``out_uncorrectable``
   * - zero
     - received data
     - 0
     - 0
   * - equal to the column of data bit ``j``
     - received data with bit ``j`` inverted
     - 1
     - 0
   * - a single one (check bit error)
     - received data
     - 1
     - 0
   * - any other value
     - received data, not to be used
     - 0
     - 1

Every single-bit error is corrected and every double-bit error is flagged.
Odd-weight syndromes outside the matrix, which only errors of three or more
bits produce, are flagged as well.

Unit tests
----------

The tests are in ``dv/unit/fp`` and read vectors from ``dv/tests/cases/fp``.
``dv/scripts/gen_fp_vectors.py`` writes the vectors from a fixed seed, with
expected values from softfloatpy, and the FP16 and BF16 conversions are
cross-checked against NumPy and ml-dtypes. The Hsiao check bits are computed
from the matrix table in this document. Each vector file holds directed
corners (signed zeros, subnormals, the largest normals, infinities, NaNs,
ties, exact cancellation, overflow and underflow) and random operands.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``fp_add``, ``fp_mul``, ``fp_dequant``, ``fp_div_len``
     - every vector bit for bit, with random ``en`` stalls, random valid gaps
       and one reset in the middle of traffic, and the latency of every result
   * - ``fp_convert``
     - every FP16 and BF16 vector
   * - ``fp_hsiao``
     - the encoder against the independent check bits, then for each of 292
       words no error, all 39 single-bit errors and all 741 double-bit errors

``make test TESTS_FILTER=fp_`` runs the six tests on the committed vectors.
A longer vector set can be written to a build folder with ``--repeat 20
--seed 7 --out`` and read with ``+vectors=<file>``, and the pipelined tests
and the divider at every length from 1 to 65535 have passed on such sets.
The adder, multiplier and dequantizer have also been synthesized and laid
out alone, and each meets 533 MHz at both corners (*Centaury-NMP
verification*, section Layout). The divider has not been laid out.
