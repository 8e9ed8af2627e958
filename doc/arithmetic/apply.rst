=============================================
Filter Application Arithmetic (mtn_apply)
=============================================

1. Design
=========

The filter application multiplies each received resource element (RE) by
the filter of its subcarrier group. In a downlink job it multiplies the
layer symbols of each RE by the precoder of the group instead. The
arithmetic is exact, because no rounding and no saturation take place
anywhere in the unit, so the output depends only on the coefficients, the
samples and the job geometry.

2. Inputs
=========

The operands are listed below. Both are complex 16-bit words with I in the
low half and Q in the high half, each two's complement.

.. table:: Operands

   ============ ================================ =============================
   Operand      Source                           Range
   ============ ================================ =============================
   y_n          sample beat, antenna n < N       I, Q in [-2^15, 2^15 - 1]
   s_m          layer-symbol beat, layer m < M   I, Q in [-2^15, 2^15 - 1]
   W_in         filter bank, layer i, antenna n  I, Q in [-2^15, 2^15 - 1]
   ============ ================================ =============================

3. Uplink Output
================

For every layer i < M the unit forms

   z_i = sum_{n < N} W_in y_n

with the complex product (a + jb)(c + jd) = (ac - bd) + j(ad + bc), where
a, b are the I and Q parts of W_in and c, d those of y_n. Every partial
product is kept at full width (32 bits), each complex product part at
33 bits, and the sum of up to 64 such terms at 39 bits. The result is sign
extended into the 40-bit I and Q fields of z_i. Layers i >= M, and every
layer at or beyond the unit's own maximum layer count, are exactly zero.

The following table gives the word length at each step.

.. table:: Word lengths

   ======================= ========== =====================================
   Quantity                Bits       Note
   ======================= ========== =====================================
   ac, bd, ad, bc          32 signed  exact 16 x 16 products
   ac - bd, ad + bc        33 signed  exact
   sum of 2^l terms        33 + l     l = 1 .. 6, exact
   z_i I and Q             40 signed  sign extension of the 39-bit sum
   ======================= ========== =====================================

No sum can overflow, because each complex product part lies within
[-2^31, 2^31] and a sum of 64 of them stays within 2^37 in magnitude.

4. Downlink Output
==================

In a downlink job the bank holds P^T, so W_mn = P_nm up to the common
layer exponent of the group. Lanes m >= M of the layer-symbol beat and the
coefficients of layers m >= M are replaced by zero as they enter the
multipliers, so neither a stale coefficient nor a word of an unused lane
contributes. For every antenna n < N the unit forms

   acc_n = sum_{m < 16} W_mn s'_m,    s'_m = s_m for m < M, 0 otherwise

with the same complex product, the same word lengths and the same 40-bit
output as section 3. The sum has 16 terms, so it stays within 2^35 in
magnitude and needs 37 bits.

The antennas leave in blocks of 16. Block b of an RE holds acc_n for
n = 16b to 16b + 15 in output lanes 0 to 15, and the N/16 blocks of an RE
leave in order b = 0, 1, ... Every block carries the tag of its RE and its
block index b.
