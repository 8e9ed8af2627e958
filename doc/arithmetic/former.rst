=======================================
Filter Former Arithmetic (mtn_former)
=======================================

1. Design
=========

The filter former turns the Cholesky factor of one subcarrier group into
the gain matrix K and the detection filter W of that group. It has two
stages that work on successive groups. The triangular stage forms
T = L^-1 by substitution with the reciprocals supplied by the Cholesky
array, then X = T^H T, then Y = Es X and K. The product stage forms W from
Y and the channel estimate H, which it reads back from the H buffer. Groups
inverted by the Neumann unit arrive with Y and K already formed and enter
at the product stage, in sequence order with the Cholesky groups.

T, X and Y carry one block exponent per group, derived from the Cholesky
reciprocal exponents. W carries one exponent per layer. Every sum below is
an exact integer sum, so the order of accumulation is free. Rounding and
saturation happen only where this document names them.

Only the first M layers (M = template layers) take part. Indices i, j, k
and m below run over 0 to M - 1 unless stated otherwise, and n runs over
the N antennas.

2. Notation
===========

The operators used below are defined on unbounded two's-complement
integers. Complex values are rounded and saturated part by part.

.. table:: Operators

   ============== ==============================================================
   Operator       Definition
   ============== ==============================================================
   x >> s         arithmetic shift right (floor of x / 2^s)
   rnd(x, s)      (x + 2^(s-1)) >> s for s >= 1, x for s = 0, x * 2^(-s) for s < 0
   sat18(x)       x clamped to [-2^17 + 1, 2^17 - 1]
   sat16(x)       x clamped to [-2^15 + 1, 2^15 - 1]
   bitlen(x)      number of bits of x > 0 (bitlen(1) = 1), and 0 for x <= 0
   conj(z)        complex conjugate
   ============== ==============================================================

Both saturations are symmetric, so a saturated value can be negated
without overflow. Note that rnd(x, s) with s < 0 is a left shift whose
result is saturated afterwards.

3. Inputs
=========

The fields used from each input are listed below.

.. table:: Inputs

   ================== ============================================================
   Input              Use
   ================== ============================================================
   l_ij               chol_row_t.l, signed 18-bit, L_ij = l_ij / 2^16
   rinv_mant_i        chol_row_t.rinv_mant of row i, unsigned 18-bit
   rinv_exp_i         chol_row_t.rinv_exp of row i, signed 7-bit
   e_a                chol_row_t.tag.exponent (exponent of A)
   g_ij               gram_row_t.g of row i, signed 18-bit
   e_g                gram_row_t.g_exponent, so that G ~= g * 2^e_g
   es                 template es, unsigned Q1.15
   noise              template noise, unsigned Q24.8, N0 = noise / 2^8
   load_step          template load_step, unsigned 16-bit
   r                  chol_row_t.flags.retries of row 0
   h_nm               H buffer, complex 16-bit sample units
   ================== ============================================================

The loaded matrix that was factorized is A_used = L L^H * 2^(16 + e_a), and
1/L_ii ~= rinv_mant_i * 2^(rinv_exp_i - 17). The Gram array's field a is
not used.

4. Triangular Stage
===================

4.1 Group Exponent
------------------

The group exponent is the largest reciprocal exponent that lies within 4
of the smallest one:

.. code-block:: none

   e_min = min over i < M of rinv_exp_i
   E     = max over i < M with rinv_exp_i <= e_min + 4 of rinv_exp_i

T is held as t with T = t * 2^(E - 13). A layer whose reciprocal exponent
lies above the window has its t_ii saturated by the left shift of
section 4.2, so that it does not take the precision of every other layer.
A layer with an all-zero channel column is the usual case. It is coupled to
no other layer, so the saturation changes none of the other layers'
outputs, and its own K and W are zero in any case.

4.2 Inverse of L
----------------

Rows of t are formed in order i = 0, 1, ..., M - 1. Entries above the
diagonal are zero. The diagonal and the entries below it are

.. code-block:: none

   t_ii = sat18( rnd(rinv_mant_i, E + 4 - rinv_exp_i) )       (real)
   S_ij = sum over k = j .. i-1 of l_ik * t_kj                (j < i)
   u_ij = sat18( rnd(-S_ij, 17 - rinv_exp_i) )
   t_ij = sat18( rnd(rinv_mant_i * u_ij, 16) )

Within the window of section 4.1 the shift of t_ii is at least 4. With the
Cholesky reciprocals in (2^16, 2^17] the largest diagonal entry of t in the
window is at most 2^13, which leaves a factor of 16 for entries below the
diagonal before saturation.

4.3 Inverse of A and Y
----------------------

Each row of X is normalized on its own, with the shift xs_i:

.. code-block:: none

   Xs_ij = sum over k of conj(t_ki) * t_kj          (all i, j < M)
   mag(v) = v for v >= 0, and -v - 1 for v < 0
   xs_i  = bitlen( max over j < M of mag(Re Xs_ij), mag(Im Xs_ij) ) - 16
   x_ij  = sat18( rnd(Xs_ij, xs_i) )
   y_ij  = sat18( rnd(es * x_ij, 15) )

Every entry is computed from its own sum, so y need not be exactly
Hermitian. Row i of the scaled inverse is

.. code-block:: none

   Es * A_used^-1 ~= y * 2^c_i,     A_used^-1 ~= x * 2^c_i,     c_i = 2E - 42 - e_a + xs_i

4.4 Gain Matrix
---------------

The factorized matrix is A_used = Es G + nu I up to its rounding, where nu
is the regularization of the group, so K = Es A_used^-1 G also equals
I - nu A_used^-1. The entries off the diagonal are formed in this second
form from the rows of x. Their error then shrinks with nu, which keeps the
interference terms of the SINR accurate at high SNR, where the first form
would leave the error of y in every entry and cost up to 0.5 dB. The
diagonal is formed in the first form, as (Y G)_ii, so that the gain of a
layer matches the filter that is applied to it. A zero or very weak channel
column then still gets a gain near zero, which the second form cannot give
once the rounding of A is as large as nu.

The regularization is the noise term of the Gram array plus the diagonal
loading of the Cholesky attempt that succeeded (Cholesky Array
Arithmetic, section 2). With r = flags.retries, d_r = load_step * 16^r
for r >= 1 and d_0 = 0:

.. code-block:: none

   nu    = noise * 2^-8 + d_r * 2^e_a
   b     = min(-8, e_a)
   V     = noise * 2^(-8 - b) + d_r * 2^(e_a - b)          (exact, below 2^56)
   n_v   = bitlen(V)
   nm    = rnd(V, n_v - 16)                                (zero for V = 0)
   sk_i  = -(n_v + b + c_i)
   D_i   = sum over m of y_im * conj(g_im)
   k_ii  = sat18( rnd(D_i, -16 - e_g - c_i) )
   k_ij  = sat18( -rnd(nm * x_ij, sk_i) )                  (j != i)

nm lies in [2^15, 2^16] unless it is zero, and nu ~= nm * 2^(n_v - 16 + b).
A whitened group takes the whitened noise level in place of noise
(section 12.2).
D_i uses row i of g, which equals column i of G up to the rounding of its
mantissas. k_ij is K_ij with 16 fraction bits. Gain row i carries k_ij for
j < M and zero for j >= M. Exactly M rows are emitted.

4.5 Layer Shift
---------------

The product stage needs the shift of each layer before the layer's first
coefficient, so the shift is taken from the row energy of W, which is
known from K and y (W W^H = K (Es A_used^-1)^H):

.. code-block:: none

   R_i   = sum over j of ( Re k_ij * Re y_ij + Im k_ij * Im y_ij )
   v_i   = bitlen(R_i) - 16 - c_i
   s_i   = ((v_i + 1) >> 1) - 14
   w_i   = clamp(s_i + c_i, -64, 63)
   s_i'  = w_i - c_i

R_i * 2^(-16 - c_i) estimates the energy of row i of Q (section 5), so
the largest magnitude in that row, scaled by 2^-s_i, stays below about 2^14.
One bit is left for the estimate's own error. The layer exponent is
w_exp_i = w_i.

5. Product Stage
================

For every layer i < M and antenna n < N

.. code-block:: none

   Q_in   = sum over m of y_im * conj(h_nm)
   Wm_in  = sat16( rnd(Q_in, s_i') )
   w_norm_i = sum over n < N of ( Re(Wm_in)^2 + Im(Wm_in)^2 )

so that W_true,in ~= Wm_in * 2^(w_exp_i). Written in parts,
Re Q_in = sum (Re y_im Re h_nm + Im y_im Im h_nm) and
Im Q_in = sum (Im y_im Re h_nm - Re y_im Im h_nm).

Coefficient c = 64 i + n goes to bank address c / 8, lane c mod 8. Layers
are written in blocks of eight (0 to 7, then 8 to 15), and a block is
written only if it holds a layer below M. Only antennas n < N are written.
Written coefficients of layers i >= M are zero. For i >= M, w_exp_i = 0
and w_norm_i = 0.

A whitened group reads b in place of h, and its layer data is first
folded with the exponent and shift of its bdone message (section 12.4).

6. Group Order
==============

Groups reach the product stage from two sources. Cholesky groups come from
the triangular stage. Neumann and matched-filter groups come from the
inverse input as M rows in row order, each row holding y, k, w_exp and the
shift of one layer in the formats of section 4. The product stage takes the
groups, and gain rows leave, in sequence order (tag.seq, from 0 in every
job), whichever source finishes a group first. The inverse input is listed
below.

.. table:: Inverse input

   ============== ====== ============================================================
   Port           Dir    Description
   ============== ====== ============================================================
   inv_valid_i    in     row valid
   inv_i          in     inv_row_t: tag, flags, row, last, y, k, w_exp, shift
   inv_ready_o    out    row accepted when valid and ready are both high
   ============== ====== ============================================================

Both sources write into two group slots. Group s is held in slot s mod 2,
and a source may start on group s only when group s - 2 has left that
slot. Every source delivers its own groups in sequence order, so the group
next in sequence always finds its slot free, and neither source can hold a
slot that the other one needs. A slot keeps Y and the layer data in
registers, because the product stage reads eight rows of Y in every cycle,
and K in a RAM of one row per word.

The triangular stage writes the rows of Y and K as the rows of X leave its
pipeline, and the group is complete when the shift of its last layer is
written. An inverse row is written in the cycle it is accepted, and the
group is complete with its last row. An inverse row is refused only while
its slot still holds group s - 2 or while the triangular stage writes a row
of K in the same cycle.

The product stage can start on an uplink inverse group in the cycle after
row 7 is accepted (or the last row, for M <= 8), because its first pass
reads only rows 0 to 7. The second pass starts only once the group is
complete, and the layer data of the group is taken again at that point.
Cholesky groups and downlink groups start when they are complete, since
the downlink exponent of section 7 depends on every layer.

The gain rows of a complete group are read from the RAM in row order as
soon as the group is the oldest one with gain rows left. A slot is freed
when the product stage has released it and its last gain row has been read.

7. Downlink
===========

For a downlink job the job context gives es = 1.0 (0x8000) and
noise = alpha. Then Y = X, and the product stage forms W = Y H^H = P^T with
the precoder P = conj(H) X of N rows and M columns. This holds because the
downlink matrix conj(G) + alpha I has the inverse conj((G + alpha I)^-1).

The filter application sums over the layers of each antenna in downlink,
so every layer of a downlink group must carry one exponent. When the
product stage takes a downlink group, Cholesky and inverse groups alike,
its layers i < M are given the largest exponent of the group, and each
shift is raised to match:

.. code-block:: none

   w_max     = max over i < M of w_exp_i
   sd_i      = min(s_i' + w_max - w_exp_i, 60)
   wd_i      = w_max

The coefficients then follow section 5 with sd_i in place of s_i', and the
layer exponent handed on is wd_i. Layers i >= M keep w_exp_i = 0. K and
w_norm are formed as in uplink.

8. Special Cases
================

A failed group (flags.failed = 1) has every k_ij, Wm_in, w_exp_i and
w_norm_i equal to zero. It still claims a bank, writes its coefficients,
emits its M gain rows and its filter information, and releases its H slot.

A layer with R_i <= 0 (for example an all-zero channel column) gets
bitlen = 0 in section 4.5. Its coefficients follow from the same rules.

9. Word Lengths
===============

The sums are held at the widths below, which cannot overflow for the
input ranges of section 3.

.. table:: Accumulators

   ============== ======= ===================================================
   Sum            Bits    Bound
   ============== ======= ===================================================
   S, Xs, D       44      16 terms of two 18 x 18 products
   Q              39      16 terms of two 18 x 16 products
   R              40      16 terms of two 18 x 18 products
   w_norm         40      64 terms of two 16 x 16 products
   ============== ======= ===================================================

The variable shifts are exact when their amount is clamped to [-20, 60].
Below -20 every nonzero value saturates, and above 60 every value rounds
to zero.

10. Accuracy
============

X and Y keep 16 bits in every row. T is the limit for W, because it has
one exponent per group. The strongest layer of a group keeps 13 - (E - e_min)
bits in its t_ii, so a group whose layers differ strongly in strength
loses accuracy in its strong layers. A weak layer above the window of
section 4.1 is saturated, which is exact for an all-zero column and
approximate for a column that is weak but not zero. The entries of K off
the diagonal are formed from nu times x, so their error is that of x
scaled by nu.

The unit testbench compares the outputs with double precision, taking
A_used = L L^H * 2^(16 + e_a) from the quantized L and comparing K with
Es A_used^-1 G on the diagonal and with -nu A_used^-1 elsewhere. The limits below apply
to groups with N >= 2M that are not failed. Other groups are checked bit
for bit only.

.. table:: Accuracy limits

   ================================================ ========
   Quantity                                         Limit
   ================================================ ========
   Row error of W, relative to the row norm of W    2^-8
   Entry error of K, absolute                       2^-8
   Either error, group with an all-zero column      2^-5
   ================================================ ========

11. Structure and Timing
========================

The triangular stage has one array of 64 complex multipliers. Each cycle it
forms, for 16 output lanes, a four-term sum of a scalar times a row, and
accumulates such sums over cycles. Substitution and X use it, one row at a
time. A row of t is forwarded to the array in the cycle it is written, and
the chunks of row i that do not read row i - 1 are issued while row i - 1
is still in the pipeline.

Rows of X leave the array through a pipeline of their own. It finds the
row's largest magnitude, rounds the row, forms y and the entries of K off
the diagonal, and writes both to the group slot. The G row of the same
layer is read from the G store as the row passes, and the diagonal of K
follows seven cycles later from a 16-term product of the y row with it.
The row energy of section 4.5 is summed from the same rows, and the
diagonal term is added once it is known. G rows wait in a RAM of 64 rows
(four groups of 16), so the Gram array can run up to three groups ahead.
The mantissa nm of section 4.4 is formed over six cycles while
substitution runs.

L and T share one row store, because row i of L is last read when row i
of T is written. Substitution reads four rows of T and the row of L being
solved in every cycle, so the store is built from registers with one bank
of four rows per engine term. The next group's Cholesky rows are accepted
as soon as X has read the last row of T, and its substitution overlaps the
end of the current group's X pipeline.

The product stage reads one H row per cycle and forms eight layers of that
antenna with 128 complex multipliers and a 16-input adder tree per layer,
in one pass for M <= 8 and two passes otherwise. The first H row is read
in the cycle the bank is claimed. An 8 x 8 transpose buffer turns the
results into bank writes of eight antennas of one layer. The first write of
a block goes out in the cycle its last antenna is rounded, and the filter
information is valid in the cycle after the last write.

Both stages, the diagonal of K and the row energy build their complex
products from one multiply-and-sum block, which the triangular engine uses
for four terms and 16 lanes and the product stage for 16 terms and eight
layers with conj(h). Every multiplier is at most 18 x 18 bits, has its own
operand registers and its own register stage, and every adder-tree level
is registered. The operand registers are marked to be kept, because
synthesis otherwise joins the copies that load the same value (the
engine's scalar in all 16 lanes) into one register with a wide fan-out. The complex combines, the adder trees, the engine
accumulator and the energy sum cut their adds into segments of 16 bits,
and each upper segment is formed for a carry of 0 and of 1 and chosen by
the carry below it, because one carry chain of 37 bits or more misses the
clock at the slow corner. The product stage sums four addends per tree
level, two carry-save rows ahead of the segmented add, so the 32 partial
products of a layer take three levels.

The memories of the former are listed below. Arrays of more than 4,096
bits that are read one word at a time sit behind the RAM wrapper.

.. table:: Memories

   ================ ============== ============================ ======================================
   Memory           Words x bits   Built from                   Use
   ================ ============== ============================ ======================================
   G store          64 x 584       RAM, 10 macros of 64 x 64    one write, one read per X row
   K store          64 x 576       RAM, 9 macros of 64 x 64     two slots of 16 rows, half unused
   L and T rows     16 x 576       registers                    five rows read per cycle
   Y slots          2 x 16 x 576   registers                    eight rows read per cycle
   Gain FIFO        4 x 619        registers                    output buffer of the gain rows
   ================ ============== ============================ ======================================

The cycle counts measured in the unit testbench (make unit-former) at
N = 64 and M = 16 are listed below.

.. table:: Measured timing, N = 64, M = 16

   =================================================== ========
   Interval                                            Cycles
   =================================================== ========
   Last Cholesky row accepted to bank claim            217
   Row 7 of an uplink inverse group to bank claim      1
   Bank claim to filter information valid              143
   Interval between groups with inputs always ready    206
   Interval between whitened groups, same conditions   206
   =================================================== ========

The group interval is set by the triangular stage (loading, substitution
and X of one group). The product stage is free again after about 150
cycles.

12. Interference-Rejection Combining
====================================

12.1 Whitened Groups
--------------------

A group whose tag.irc.irc is 1 is whitened (Matane-MIMO Interface,
section 11). Its Gram rows describe the whitened matrix
A~ = Es G~ + Nw I, which the triangular stage and the Neumann unit invert
as they invert A for a plain group. The product stage then applies Y to
the matrix b that the whitening array left in the group's H slot in place
of H. A group with tag.irc.irc = 0 follows sections 4 to 8 unchanged, in an
IRC job or not. This includes the groups of a failed covariance span.

The inputs of a whitened group are listed below, in addition to those of
section 3.

.. table:: Inputs of whitened groups

   ================== =======================================================================
   Input              Use
   ================== =======================================================================
   irc                tag.irc.irc of the group
   noise_w            WhitenedNoise of the package (2^22), unsigned Q24.8, Nw = noise_w / 2^8
   b_nm               H slot of the group, complex 16-bit, read in place of h_nm
   e_b                bdone_t.exponent of the group, signed 8-bit
   n_b                bdone_t.norm_shift of the group, signed 8-bit
   ================== =======================================================================

Nw is the noise level of the whitened channel in the squared sample units
of the Gram array, and it is the value that the Gram array adds to the
diagonal of A~ (Whitening Array Arithmetic). The whitening array delivers
b * 2^e_b = Nw R^-1 H, so that the filter of section 12.4 is the applied
filter W = Es X B^H in the units of the raw samples. n_b bounds, in bits,
the growth of the largest magnitude of row i of Q when b takes the place of
the whitened channel. It is negative when that magnitude shrinks.

12.2 Regularization
-------------------

For a whitened group the regularization of section 4.4 takes noise_w in
place of noise, in nu and in V. The loading d_r of a Cholesky retry is
unchanged.

12.3 Noise Term
---------------

The noise and interference at the output of layer i of a whitened group is

.. code-block:: none

   n_i = w_i R w_i^H = Nw Es Re sum over j of K_ij conj(X_ij)

with X in the units of A~. With k and y of section 4 the sum is
R_i * 2^(c_i - 16), where R_i is the row energy of section 4.5. The
triangular stage forms n_i from R_i with the floating values of the SINR and
Demapper Arithmetic, section 2:

.. code-block:: none

   (mR, eR)     = nrm(R_i)                          (zero for R_i <= 0)
   (mP, eP)     = mul( (mR, eR), nrm(noise_w) )
   noise_mant_i = mP
   noise_exp_i  = eP + c_i - 24

so that n_i ~= noise_mant_i * 2^noise_exp_i in squared sample units.
noise_mant_i is unsigned 18-bit and lies in [2^17, 2^18) when it is not
zero. noise_exp_i is signed 12-bit. A zero product, a failed group, a group
that is not whitened and every layer i >= M give noise_mant_i = 0 and
noise_exp_i = 0. Note that for a plain group the same sum equals
N0 ||w_i||^2, which the demapper takes from w_norm_i instead.

12.4 Product Stage
------------------

In a job with irc_enable set, the product stage takes group s only after
the bdone message of group s has arrived. It reads b in place of h and
forms Q, Wm and w_norm as in section 5. For every layer i < M of a group
that is not failed, e_b and n_b are folded into the layer data before the
group's first coefficient:

.. code-block:: none

   w_i''  = clamp(w_exp_i + e_b + n_b, -64, 63)
   s_i''  = clamp(s_i' + w_i'' - w_exp_i - e_b, -20, 60)

w_exp_i and s_i' are those of section 4.5, or the w_exp and shift of the
inverse row. Section 5 then uses s_i'' in place of s_i', and the layer
exponent handed on is w_i'', so that W_true,in ~= Wm_in * 2^(w_i''). Away
from the clamps the fold adds n_b to the shift and e_b + n_b to the
exponent. A group that is not whitened has e_b = n_b = 0, which leaves its
layer data unchanged. The layers of a failed group and the layers i >= M
keep zero. In a job with irc_enable clear the stage reads no bdone message
and folds nothing.

n_b moves the amplitude shift. It keeps the largest magnitude of a row of
Wm below about 2^14 when the row of Q changes by at most a factor of 2^n_b
from the whitened channel to b, and it costs the row one bit of precision
for every bit by which the change is smaller. A negative n_b lowers the
shift, so a row whose Q shrinks keeps its bits.

12.5 Filter Information
-----------------------

filter_info_t carries the noise term of every layer, as listed below.
Both fields are zero for a plain group.

.. table:: Filter information of IRC

   ============== ====== ==================================================
   Field          Bits   Value
   ============== ====== ==================================================
   noise_mant[i]  18     noise_mant_i of section 12.3, unsigned
   noise_exp[i]   12     noise_exp_i of section 12.3, signed
   ============== ====== ==================================================

The triangular stage writes both fields with the layer data of section 4.5.
An inverse row carries them for its own layer (Neumann Unit Arithmetic,
section 11), and the group slots keep them with w_exp and the shift.

12.6 Ordering and Timing
------------------------

bdone messages arrive in group order, one per group of an IRC job, once the
group's H slot is written. The former queues them in eight entries, at
least one per H slot, and bdone_ready_o is high while an entry is free.
The product stage takes the message at the head when it claims the bank
for the group, and the message's seq and slot must match the group and the
H slot that the stage reads. A job clear empties the queue.

The noise term adds one cycle to the X pipeline of every group, and the
layer shift is held back a cycle to leave with it. The figures of
section 11 include this cycle.
