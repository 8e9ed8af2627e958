======================================
Neumann Unit Arithmetic (mtn_neumann)
======================================

1. Design
=========

The Neumann unit replaces the Cholesky array and the triangular stage of
the filter former for groups that the conditioning monitor routes to it.
It approximates the inverse of the regularized matrix by a truncated
Neumann series around its diagonal and hands Y = Es X, the gain matrix K
and the layer exponents and shifts to the product stage of the former, in
exactly the formats of the Filter Former Arithmetic, sections 4.3 to 4.5.

With D the diagonal of A and E = A - D, the series with k terms is

.. code-block:: none

   k = 1 (matched filter)   X = D^-1
   k = 2                    X = D^-1 - D^-1 E D^-1
   k = 3                    X = D^-1 - B + B D B,      B = D^-1 E D^-1

The unit writes every case as X = D^-1 S with S = I - F + F^2 truncated
after k terms, where F = E D^-1. Row i of X is then row i of S scaled by
1/A_ii, so each row keeps one exponent, as in the former.

Every sum below is an exact integer sum, so the order of accumulation is
free. Rounding and saturation happen only where this document names them.
Indices i, j and m run over 0 to M - 1 (M = template layers).

2. Notation
===========

The operators rnd, sat18, bitlen, mag and msb are those of the Filter
Former and Gram Array Arithmetic documents. sat18 is symmetric,
[-2^17 + 1, 2^17 - 1]. Complex values are rounded and saturated part by
part. delta_ij is 1 for i = j and 0 otherwise.

3. Inputs
=========

The fields used from each input are listed below.

.. table:: Inputs

   ================== ============================================================
   Input              Use
   ================== ============================================================
   a_ij               gram_row_t.a of the A rows, signed 18-bit
   e_a                gram_row_t.tag.exponent of the last A row
   g_mj               gram_row_t.g of the G rows, signed 18-bit
   e_g                gram_row_t.g_exponent of the G rows
   es                 template es, unsigned Q1.15
   k                  1 in matched filter mode, else neumann_terms (2 or 3)
   ================== ============================================================

A_true = a * 2^e_a and G ~= g * 2^e_g. The tag fields phi, divergent and
fallback of the group arrive from the monitor on a port of their own.

4. Diagonal Reciprocals
=======================

The diagonal entries d_i = Re a_ii are inverted exactly as in the
Conditioning Monitor Arithmetic, section 2.2:

.. code-block:: none

   p_i  = msb(d_i)
   rc_i = min( recip(xm_i), 2^17 - 1 ),     xm_i = d_i * 2^(17 - p_i)

so that 1/d_i ~= rc_i * 2^(-17 - p_i).

A layer whose diagonal lies at or below the floor (d_i <= 16) is erased,
which is the case for an all-zero channel column when N0 is near zero. It
takes rc_i = 0 and p_i = 4. Row i and column i of F, X and Y are zero, and
so is row i of K. Column i of K is formed as in section 6. The other
layers are computed exactly as if row i and column i of A were zero. A
group is failed only when every layer i < M is erased. Section 8 gives the
output rows of both cases.

5. Series
=========

5.1 Scaled Off-Diagonal Part
----------------------------

F = E D^-1 is held with 16 fraction bits:

.. code-block:: none

   f_ij = sat18( rnd(a_ij * rc_j, p_j + 1) )       (j != i, neither erased)
   f_ij = 0                                        (j = i, or i or j erased)

so that F_ij = A_ij / A_jj ~= f_ij / 2^16. Entries of F at or above 2 in
magnitude saturate. They occur only for groups that the monitor flags as
divergent.

5.2 Series Sum
--------------

The series is formed as an exact integer with 32 fraction bits:

.. code-block:: none

   k = 1    Ss_ij = 2^32 delta_ij
   k = 2    Ss_ij = 2^32 delta_ij - 2^16 f_ij
   k = 3    Ss_ij = 2^32 delta_ij - 2^16 f_ij + sum over m of f_im * f_mj

Each row of S is normalized on its own, as in the former:

.. code-block:: none

   xs_i = bitlen( max over j of mag(Re Ss_ij), mag(Im Ss_ij) ) - 16
   s_ij = sat18( rnd(Ss_ij, xs_i) )

The diagonal keeps Re Ss_ii near 2^32 or above, so xs_i is at least 16
and the shift is always to the right.

5.3 Inverse and Y
-----------------

Row i is scaled by the reciprocal of its diagonal entry, then by Es:

.. code-block:: none

   x_ij = sat18( rnd(rc_i * s_ij, 17) )
   y_ij = sat18( rnd(es * x_ij, 15) )

Row i of the scaled inverse is

.. code-block:: none

   Es * X_true ~= y * 2^c_i,     c_i = xs_i - p_i - 32 - e_a

with X_true the series of section 1 in the units of A_true. c_i takes the
place of the row exponent of the Filter Former Arithmetic, section 4.3.

6. Gain Matrix
==============

.. code-block:: none

   P_ij = sum over m of y_im * g_mj
   k_ij = sat18( rnd(P_ij, clamp(-16 - c_i - e_g, -20, 60)) )

k_ij is K_ij = Es (X_true G)_ij with 16 fraction bits. Row i carries k_ij
for j < M and zero for j >= M. The clamp of the amount changes no result
(Filter Former Arithmetic, section 9).

Row i of K is zero when layer i is erased. For an erased layer j and a
kept layer i, k_ij is formed by the same sum and rounding as every other
entry. Column j of Y is zero, but column j of G need not be (a weak channel
column above the floor of section 4). The sum then gives the leak of layer
j into layer i through the applied filter, which the SINR of layer i must
count. Clearing the column overstated that SINR by about 15 dB for a weak
layer collinear with another.

7. Layer Shift
==============

The layer exponent and shift follow the Filter Former Arithmetic,
section 4.5, with c_i of section 5.3:

.. code-block:: none

   R_i   = sum over j of ( Re k_ij * Re y_ij + Im k_ij * Im y_ij )
   v_i   = bitlen(R_i) - 16 - c_i
   s_i   = ((v_i + 1) >> 1) - 14
   w_i   = clamp(s_i + c_i, -64, 63)
   shift = clamp(w_i - c_i, -20, 60)

An erased layer takes w_i = -64 and shift = 0. The lowest exponent keeps
it out of the common exponent of a downlink group (Filter Former
Arithmetic, section 7). With w_i = 0 the other layers of a downlink group
would be shifted far to the right and their precoder would round to zero.

8. Output Rows
==============

Row i (0 to M - 1) of inv_row_t is filled as listed below.

.. table:: Output fields

   ============== ===============================================================
   Field          Value
   ============== ===============================================================
   y[j]           y_ij for j < M, zero for j >= M
   k[j]           k_ij for j < M, zero for j >= M
   w_exp          w_i of section 7
   shift          shift of section 7
   tag            tag of the last A row, with phi, divergent and fallback
                  from the monitor
   flags.mode     INV_MATCHED for k = 1, INV_NEUMANN otherwise
   flags.failed   1 when d_i <= 16 for every i < M
   flags (other)  divergent and fallback as in the tag, retries 0, erased 0
   row, last      row index i, last = 1 on row M - 1
   noise_mant     noise term of a whitened group (section 11), zero otherwise
   noise_exp      noise term of a whitened group (section 11), zero otherwise
   ============== ===============================================================

The row of an erased layer is still emitted. Its y, k and shift are zero
and its w_exp is -64. Its column of k in the other rows follows section 6.
Its k_ii = 0 makes the demapper erase the layer
(SINR and Demapper Arithmetic, section 5.4), which sets its bit in the
report's erased-layer mask, while flags.erased of the row stays 0. In a downlink
group the layer gets a zero precoder column, and the power of the other
layers sets beta. Its layer norm is then zero, so the normalizer sets its
bit of the mask (Precoder Normalizer Arithmetic, section 7).

A failed group has every y, k, w_exp and shift equal to zero. Like a
failed Cholesky group, it still emits its M rows and gets a zero filter.

9. Word Lengths
===============

The sums are held at the widths below, which cannot overflow.

.. table:: Accumulators

   ============== ======= ===================================================
   Sum            Bits    Bound
   ============== ======= ===================================================
   Ss             44      2^32 + 2^33 + 15 terms of two 18 x 18 products
   P              44      16 terms of two 18 x 18 products
   R              40      16 terms of two 18 x 18 products
   ============== ======= ===================================================

10. Structure and Timing
========================

The unit holds the A rows of two groups in a RAM and the G rows of one
group in registers. The diagonal reciprocals are formed as the A rows
arrive. Once the last reciprocal of a group is known, the rows of F are
formed one per cycle from the A RAM. For k <= 2 each row of F goes
straight on to S, X and Y. Its row shift xs_i is always 17, because the
diagonal 2^32 sets bit 32 and no other entry reaches 2^33, so the unit
forms s_ij = 2^15 delta_ij + rnd(-f_ij, 1) (k = 2) without the search for
the largest entry. Because rnd(-f, 1) = -(f >> 1), the row of s is formed
negated in the same stage as the row of F and multiplied by -rc_i, so it
enters X one cycle after F. For k = 3 the rows of F are first collected
in registers and then multiplied by F, one row per cycle.

A product array of 256 complex multipliers forms one row of a
row-times-matrix product per cycle. It serves F^2 (k = 3) and K. A row of
Y enters the array in the cycle after it is formed, and takes priority
over a row of F^2, so no row waits in a buffer. The row energy R_i and
the layer shift follow on each K row. Both adder trees sum four addends
per registered level, two carry-save rows ahead of the segmented add, so
the 32 products summed for an array lane or for R_i take three levels.

Groups are processed one at a time. A group starts when its A rows,
reciprocals and G rows are in and the output queue (two groups) has room
for all of its rows. The monitor fields of the group are taken after the
start. They arrive at most 15 cycles after the group's last A row, well
before the first output row. The G rows of the next group are
loaded once the last row of Y of the current group has entered the array.
An output row that finds the queue empty is presented at once.

The requirements and the figures measured by the unit testbench
(make unit-neumann, monitor and Neumann unit together) are listed below.

.. table:: Timing at M = 16

   ================================================== ========== ==========
   Figure                                             Required   Measured
   ================================================== ========== ==========
   First A row at the monitor to last output row,     70         57
   N = 64, k = 2, fixed route, one group per 64
   First A row at the monitor to output row 7,        none       49
   same conditions
   Interval between groups, k = 1 or 2, back to back  256        39
   Interval between groups, k = 3, back to back       256        75
   ================================================== ========== ==========

11. Interference-Rejection Combining
====================================

A group whose tag.irc.irc is 1 is whitened (Filter Former Arithmetic,
section 12.1). Its A rows already hold the whitened noise level on the
diagonal, so the series, Y, K and the layer shift follow sections 4 to 7
unchanged. The unit adds the noise term of each layer, formed from R_i of
section 7 and c_i of section 5.3 exactly as in the Filter Former
Arithmetic, section 12.3:

.. code-block:: none

   (mR, eR)     = nrm(R_i)                          (zero for R_i <= 0)
   (mP, eP)     = mul( (mR, eR), nrm(noise_w) )
   noise_mant_i = mP
   noise_exp_i  = eP + c_i - 24

nrm and mul are the floating values of the SINR and Demapper Arithmetic,
section 2, and noise_w is WhitenedNoise of the package (Filter Former
Arithmetic, section 12.1). Row i carries noise_mant_i and noise_exp_i. An
erased layer, every layer of a failed group and every layer of a group
that is not whitened carry zero in both fields.

The noise term is formed in the stage after the row energy, beside the
layer shift, and its multiply takes a register stage of its own. Every
output row waits for that stage, for plain and whitened groups alike,
which adds one cycle of latency and leaves the group interval unchanged.
The figures of section 10 include it.
