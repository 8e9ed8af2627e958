=========================================
Cholesky Array Arithmetic (mtn_cholesky)
=========================================

1. Design
=========

The Cholesky array factorizes the normalized matrix a_hat of one group into
a lower triangular L with L L^H ~= a_hat + delta I. It runs the
left-looking algorithm with 16 row lanes. For column j every lane i >= j
forms its own inner product over the finished columns k < j, one complex
product per cycle. The pivot then goes through a square-root and an
inverse-square-root unit in parallel, and the lanes scale their entries by
the inverse square root. No divider is used.

The array takes exactly M rows per group (gram_row_t, field a) and emits
exactly M rows (chol_row_t). M is the row count of the received matrix,
which equals the template layer count. Only the lower triangle of the
leading M x M block of a is read (a_ij with j <= i < M). The imaginary
part of a diagonal entry and every entry above the diagonal are ignored.
Matrices leave in the order they arrived, each with the tag it arrived
with.

All sums are exact integer sums, so the order of accumulation is free.
The operators rnd, sat18 and msb are those of the Gram array document
(rnd(x, s) = (x + 2^(s-1)) >> s with an arithmetic shift, a left shift
for negative s). In addition, clamp(x, lo, hi) limits x to [lo, hi].

2. Attempts and Diagonal Loading
================================

A matrix is factorized in up to three attempts r = 0, 1, 2. Attempt 0
factorizes a_hat itself. Attempt r = 1 or 2 follows a pivot underflow and
factorizes a_hat + delta_r I with delta_r = delta_0 * 16^r, where
delta_0 = load_step / 2^16 in units of a_hat. In mantissa units the loading
is the exact integer

.. code-block:: none

   d_0 = 0
   d_r = load_step * 16^r        (r = 1, 2)

An attempt ends early when a pivot underflows (section 4). The next
attempt then starts again from column 0. After an underflow in attempt 2
the group is marked failed. The output field flags.retries holds r, so
l l^H ~= a_hat + delta_r I holds with delta_r = 0 for r = 0.

3. Column Sums
==============

For column j (0 to M - 1) of attempt r, the pivot sum and the column sums
are exact integers with 32 fraction bits:

.. code-block:: none

   S_j    = (a_jj + d_r) * 2^16 - sum_{k<j} ( Re(l_jk)^2 + Im(l_jk)^2 )

   Re C_ij = Re(a_ij) * 2^16 - sum_{k<j} ( Re(l_ik) Re(l_jk) + Im(l_ik) Im(l_jk) )
   Im C_ij = Im(a_ij) * 2^16 - sum_{k<j} ( Im(l_ik) Re(l_jk) - Re(l_ik) Im(l_jk) )

for i = j + 1 to M - 1. Here l_ik are the 18-bit results of the earlier
columns of the same attempt. Every product is 18 x 18 bits and the sums
fit in 44 signed bits.

4. Pivot Underflow
==================

The underflow limit is S_j <= 2^20, that is a pivot of at most 2^-12 in
units of a_hat (a_jj + d_r <= 16 in mantissa units for the first column).
A pivot at the limit, zero or negative underflows. The array then starts
attempt r + 1, or marks the group failed after attempt 2. Every pivot that
reaches the root units is therefore greater than 2^20.

The limit lies above the rounding noise of the pivot path. Every input
mantissa and every earlier l carries up to 2^-17 of rounding error, so a
pivot sum over 16 columns can be off by about 2^-13. A smaller pivot cannot
be told apart from zero, and two collinear users give exactly such a pivot.

5. Square Root and Inverse Square Root
=======================================

The pivot is shifted by an even power of two into [1, 4) held as unsigned
Q2.16, truncating the bits shifted out:

.. code-block:: none

   p   = msb(S_j)
   k   = floor((p - 16) / 2)            (2 <= k <= 13)
   y   = S_j >> 2k                      (2^16 <= y < 2^18)
   idx = (y >> 9) - 128
   r0  = RsqrtSeed[idx]
   s0  = SqrtSeed[idx]

The value of the pivot is S_j * 2^-32 = (y * 2^-16) * 2^(2k-16). The seed
tables are described in the LUT document. One Newton step refines each
root. The square root uses the inverse-square-root seed r0 in place of a
division by s0.

.. code-block:: none

   t1 = rnd(r0 * r0, 17)
   t2 = rnd(y * t1, 16)
   e  = clamp(2^17 - t2, -2^17, 2^17 - 1)
   rr = clamp(r0 + rnd(r0 * e, 18), 0, 2^18 - 1)

   u  = rnd(s0 * s0, 16)
   dd = clamp(y - u, -2^17, 2^17 - 1)
   ss = clamp(s0 + rnd(r0 * dd, 18), 0, 2^18 - 1)

Then rr ~= 2^17 / sqrt(y * 2^-16) and ss ~= 2^16 sqrt(y * 2^-16).

6. Column Results
=================

The diagonal entry, the inverse and the entries below the diagonal are

.. code-block:: none

   l_jj      = min( rnd(ss, 8 - k), 2^17 - 1 )     (imaginary part 0)
   rinv_mant = rr
   rinv_exp  = 8 - k
   m_ij      = sat18( rnd(C_ij, 9 + k) )           (each part)
   l_ij      = sat18( rnd(m_ij * rr, 16) )         (each part, i > j)

so that l_jj ~= sqrt(S_j) * 2^16 and 1/l_jj ~= rinv_mant * 2^(rinv_exp - 17)
in units of a_hat. For k > 8, rnd(ss, 8 - k) is a left shift.

7. Output Rows
==============

Row i (0 to M - 1) of chol_row_t is filled as listed below.

.. table:: Output fields

   ============== ===============================================================
   Field          Value
   ============== ===============================================================
   l[j]           l_ij for j <= i, zero for j > i
   rinv_mant      rinv_mant of column i
   rinv_exp       rinv_exp of column i
   flags.retries  r, the attempt that finished (2 for a failed group)
   flags.failed   1 when attempt 2 underflowed
   flags.mode     INV_CHOLESKY
   flags (other)  divergent = 0, fallback = 0
   tag            the tag of the input rows
   row, last      row index i, last = 1 on row M - 1
   ============== ===============================================================

A failed group has every l, rinv_mant and rinv_exp equal to zero.

8. Limits
=========

L is held with 16 fraction bits, so the magnitude of l_ij stays below 2. The loaded diagonal
a_hat_jj + delta_r must stay below 4 to avoid saturation of l_jj. Because
the largest diagonal of a_hat is below 2, a load step of at most 512
(delta_0 <= 2^-7) keeps every attempt inside this range.

9. Timing
=========

The array holds up to two matrices, one in each input context, and each
context has its own column sequencer. The product pipeline, the column sums
and the root units are shared. A sequencer holds the product pipeline from
the start of a column to its pivot check, and releases it while the roots
of that column are formed. The other matrix then forms its next column
sums, so the root latency of one matrix is filled with work of the other.
When both sequencers wait for the pipeline, the older matrix is served
first. Matrices are copied to the output buffer in arrival order, and a
younger matrix that finishes first is held in its context until the older
one has left.

Column j of one attempt takes j cycles of products plus a fixed latency of
17 cycles, most of it in the root units, and can be delayed by a column of
the other matrix. The latencies and intervals measured in the testbench at
M = 16 without retries are given below.

.. table:: Cholesky latency and interval, M = 16

   ========================================================== ==========
   Event                                                      Cycles
   ========================================================== ==========
   Last input row to first output row, idle array             392
   Column j of one attempt, other context idle                j + 17
   Interval between matrices, back-to-back input              230
   Last input row to first output row, back-to-back input     485 max
   Last input row to first output row, one matrix per 256     480 max
   ========================================================== ==========

The testbench requires an interval of at most 256 cycles and a latency of
at most 500 cycles under both loads. A retry adds one attempt of the same
length to its own matrix only, and the other matrix continues.
