==================================
Gram Array Arithmetic (mtn_gram)
==================================

1. Design
=========

The Gram array forms G = H^H H for one subcarrier group from the N channel
estimate beats of that group, then the regularized matrix A = Es G + N0 I,
and normalizes both to 18-bit mantissas with one block exponent each. Every
sum below is an exact integer sum, so the order of accumulation is free.
Rounding and saturation happen only where this document names them.

Only the first M layers (M = template layers, 1 to 16) take part. Layer
entries m >= M of every H beat are treated as zero, and rows and columns
i, j >= M of both outputs are zero.

2. Notation
===========

The operators used below are defined on unbounded two's-complement
integers.

.. table:: Operators

   ============== ==============================================================
   Operator       Definition
   ============== ==============================================================
   x >> s         arithmetic shift right (floor of x / 2^s)
   rnd(x, s)      (x + 2^(s-1)) >> s for s >= 1, x for s = 0, x * 2^(-s) for s < 0
   sat18(x)       x clamped to [-2^17, 2^17 - 1]
   msb(x)         position of the highest set bit of x > 0 (msb(1) = 0)
   ============== ==============================================================

3. Gram Matrix
==============

Each H entry h_nm is a complex 16-bit sample (I and Q two's complement).
For every antenna row n < N and every pair i, j < M the array adds the
exact product conj(h_ni) h_nj:

.. code-block:: none

   Re G_ij = sum_n ( I(h_ni) I(h_nj) + Q(h_ni) Q(h_nj) )
   Im G_ij = sum_n ( I(h_ni) Q(h_nj) - Q(h_ni) I(h_nj) )

G is Hermitian and its diagonal is real and non-negative. With N <= 64 the
magnitude of every part is at most 2^37, so the array keeps each part in a
40-bit signed accumulator without overflow. Only the upper triangle
(j >= i) is accumulated. Row i of the output takes G_ij for j >= i and
conj(G_ji) for j < i.

4. Regularized Matrix
=====================

The template holds es (unsigned Q1.15, Es = es / 2^15) and noise (unsigned
Q24.8, N0 = noise / 2^8). The array forms the exact integer

.. code-block:: none

   X_ij = es * G_ij + [i = j] * noise * 2^7

so that A_true = X * 2^-15. X fits in 56 signed bits. The product es * G_ij
is exact. It is split into three partial products in hardware, which
changes nothing in the result.

A group whose first H beat has irc.irc set is a whitened group of an IRC
job. Its beats hold H~ (Whitening Array Arithmetic), and the array uses
noise = WhitenedNoise = 2^22 (N0 = 2^14) in place of the template's noise
field, here and in section 5. Every other group uses the template's
noise field, including the groups of a failed covariance span.

5. Normalization
================

Both outputs use the same rule with their own integer matrix and their own
exponent offset. The largest diagonal entry over the first M layers is

.. code-block:: none

   Dg = max_{i<M} G_ii
   Dx = max_{i<M} X_ii = es * Dg + noise * 2^7

The second form holds because es and noise are non-negative. For a matrix
Y with largest diagonal D the shift and mantissas are

.. code-block:: none

   s      = msb(D) - 16
   y_ij   = sat18( rnd(Re Y_ij, s) ) + j * sat18( rnd(Im Y_ij, s) )

The largest diagonal mantissa then lies in [2^16, 2^17 - 1]. The
saturation can act only when rounding carries a value to 2^17. A matrix
with D = 0 has exponent 0 and every mantissa 0.

The fields of gram_row_t are filled as listed below.

.. table:: Output fields

   ============== ===============================================================
   Field          Value
   ============== ===============================================================
   a              mantissas of X with s = sa = msb(Dx) - 16
   tag.exponent   sa - 15, so A_true ~= a * 2^exponent, and 0 when Dx = 0
   g              mantissas of G with s = sg = msb(Dg) - 16
   g_exponent     sg, so G ~= g * 2^g_exponent
   tag.seq        group sequence number (seq of the group's H beats)
   tag.last_group 1 when seq = group_count - 1
   tag.job_id     job identifier of the running job
   tag.irc        irc field of the group's first H beat
   row            row index i, 0 to M - 1
   last           1 on row M - 1
   ============== ===============================================================

The exponent tag.exponent lies in [-31, 22] and g_exponent in [-16, 21].
Both output ports carry the same rows with both a and g filled. The port
a_o feeds the Cholesky array and g_o feeds the filter former. The two
ports have their own handshakes, so one port can run ahead of the other.

The normalized matrix used downstream is a_hat = a / 2^16, with its
largest diagonal in [1, 2).

6. H Buffer
===========

Every accepted H beat is also written unchanged (all 16 layers) into the H
buffer. The buffer holds six slots of 64 rows of 512 bits. Group g uses
slot g mod 6, taken from a ring counter that advances after the last beat
of each group and returns to 0 when the job is cleared. Row n of the slot
holds antenna row n. Reads return data one cycle after the read enable.

7. Timing
=========

The array takes one H beat per cycle. Its accumulators are double
buffered, so a group streams in while the previous group drains. The
estimate input is held (est_ready_o low) only when both accumulator banks
are in use. The latencies measured in the testbench are given below.

.. table:: Gram latency

   ====================================================== ==========
   Event                                                  Cycles
   ====================================================== ==========
   Last H beat accepted to first row valid on a_o and g_o 22
   Row rate on each port without back-pressure            1 per cycle
   ====================================================== ==========
