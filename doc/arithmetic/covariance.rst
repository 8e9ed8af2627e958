=============================================
Covariance Factor Arithmetic (mtn_covariance)
=============================================

1. Design
=========

The covariance factor unit takes the covariance R of one span, factors
R = L L^H and delivers L^-1 in one of two L^-1 buffers, from which the
whitening array reads it. L itself never leaves the unit.

The unit has one lane per antenna row, MaxN lanes (64 at full size) with
two complex multiply-accumulators each (128 in all). The factorization is
left-looking and runs one step per column. Step c forms column c of L and
row c of L^-1 together. Lane i > c forms the column sum of L_ic, lane c
forms the pivot, and lane j < c forms the substitution sum of row c of
L^-1 in column j. All lanes multiply their own stored entry by one
broadcast entry, L_ck, for k = 0 to c - 1, two terms per cycle. The pivot
then goes through the inverse-square-root unit of the Cholesky array, and
every lane scales its sum by the same inverse root. No divider is used.

Lane i keeps its own entries in a working store that holds one word per
index k. Word k holds L_ik in lane i > k and the entry of L^-1 at row k
and column i in lane i <= k, so step c reads words 0 to c - 1 and writes
word c. The working store is split into an even and an odd bank so that
each lane reads two words per cycle. Entries of L are 24 bits wide and
entries of L^-1 32 bits, so a word holds 32-bit parts. A lane forms the
product of its own 32-bit entry and the 24-bit broadcast entry from four
partial products, of the upper 18 and the lower 14 bits of its own entry
with the upper 18 and the lower 6 bits of the broadcast entry, so that no
multiplier is wider than 18 x 18 bits. Their sum is formed in two stages,
the lower bits and their carry first. The scaling by the inverse root
splits its products by the upper 18 and lower 14 bits of the scaled entry
and also adds them in two stages.

The kept covariance stays in the R buffer until the factorization
succeeds or fails for good, and every attempt reads it again. A final pass
reads the rows of L^-1 out of the working store, brings them to one
exponent and writes them to the span's L^-1 buffer. An attempt whose
values leave their range fails the span instead (section 9).

Every sum below is an exact integer sum, so the order of accumulation is
free. Rounding and saturation happen only where this document names them.
Indices i, j, k, m and n run over 0 to N - 1, where N is the antenna count
of the job.

2. Notation
===========

The operators are those of the Gram Array Arithmetic, section 2, and are
listed again below. Complex values are rounded and saturated part by
part.

.. table:: Operators

   ============== ==============================================================
   Operator       Definition
   ============== ==============================================================
   x >> s         arithmetic shift right (floor of x / 2^s)
   rnd(x, s)      (x + 2^(s-1)) >> s for s >= 1, x for s = 0, x * 2^(-s) for s < 0
   sat18(x)       x clamped to [-2^17, 2^17 - 1]
   sym24(x)       x clamped to [-2^23 + 1, 2^23 - 1]
   msb(x)         position of the highest set bit of x > 0 (msb(1) = 0)
   mag(z)         max(abs(Re z), abs(Im z)) of a complex integer z
   conj(z)        complex conjugate
   ============== ==============================================================

3. Covariance Input
===================

The covariance of a span arrives as the beats of the Matane-MIMO
Interface, section 11.3. The unit reads the words R_nk (k <= n), complex
with 16-bit parts, and the span exponent e_R, the signed value of bits 7:0
of word 15 of row 0's beat. The covariance in squared sample units is
R_nk * 2^e_R. The imaginary part of a diagonal word is taken as zero, and
every word k > n is ignored apart from e_R.

3.1 Normalization
-----------------

The largest diagonal word and its bit position are

.. code-block:: none

   D = max_n Re(R_nn)
   p = msb(D)        for D > 0
   p = 0             for D <= 0

and the normalized covariance has the 18-bit mantissas

.. code-block:: none

   r_nk = sat18( R_nk * 2^(16 - p) )         (each part, k <= n)
   r_kn = conj(r_nk)

so that R_true = r_hat * 2^(e_R + p) with r_hat = r / 2^16. For D > 0 the
largest diagonal of r_hat lies in [1, 2), and the saturation can act only
on a part larger than the largest diagonal, which a positive semidefinite
R does not have. A part that sat18 changes here (the imaginary part of a
diagonal word excepted, because it is taken as zero) is an input
saturation of the span (section 9).

The square root needs an even exponent. The parity bit

.. code-block:: none

   o = (e_R + p) mod 2        (0 or 1, bit 0 of the two's-complement sum)

doubles the factored matrix when e_R + p is odd.

4. Attempts and Diagonal Loading
================================

A span is factored in up to three attempts r = 0, 1, 2. Attempt 0 factors
r_hat. Attempt r = 1 or 2 follows a pivot underflow (section 6) and
factors r_hat + delta_c 16^r I, where delta_c = cov_load_step / 2^16 is
the load step of template word 8. In units of 2^-16 of r_hat the loading
is the exact integer

.. code-block:: none

   d_0 = 0
   d_r = cov_load_step * 16^r        (r = 1, 2)

A large load can push the diagonal past the range of the root units, so
each attempt scales its matrix by an even power of two. With
Dl_r = max_n r_nn + d_r the attempt shift is

.. code-block:: none

   t_r = 0                                     if Dl_r * 2^o < 2^18
   t_r = floor( (msb(Dl_r * 2^o) - 16) / 2 )   otherwise

The factored matrix of attempt r is

.. code-block:: none

   a_hat = (r_hat + d_r 2^-16 I) * 2^(o - 2 t_r)

whose diagonal stays below 4. Attempt 0 always has t_0 = 0, and t_r is at
most 4. With

.. code-block:: none

   v = (e_R + p - o) / 2 + t_r

the loaded covariance in squared sample units is a_hat * 4^v, so
L_true = L_hat * 2^v and L^-1_true = L^-1_hat * 2^-v, where L_hat is the
factor of a_hat.

5. Column Sums
==============

Step c (0 to N - 1) of an attempt forms the three sums below as exact
integers. Here l_ik are the 24-bit entries of L and x_kj those of L^-1 from
the earlier steps of the same attempt (section 8), and
g = 28 + o - 2 t_r.

.. code-block:: none

   S_c    = (r_cc + d_r) * 2^g - sum_{k<c} ( Re(l_ck)^2 + Im(l_ck)^2 )

   C_ic   = r_ic * 2^g - sum_{k<c} l_ik conj(l_ck)                  (i > c)

   T_cj   = - sum_{k=j}^{c-1} l_ck x_kj                             (j < c)

S_c and C_ic carry 44 fraction bits of a_hat. The exponent g is at least
20, so the loading and the scaling are exact. The products of S_c and C_ic
are 24 x 24 bits and these sums fit in 56 signed bits. The products of
T_cj are 24 x 32 bits, and T_cj is held in 64 signed bits, which no sum
of N - 1 such products can leave.

6. Pivot Underflow
==================

The underflow limit is that of the Cholesky array, a pivot of at most
2^-12 of a_hat, which is S_c <= 2^32. A pivot at the limit, zero or negative
underflows and ends the attempt at once. The unit then starts attempt
r + 1 from the kept covariance at step 0, or fails the span after attempt
2 (section 11.3).

7. Roots
========

A pivot above the limit goes through the inverse-square-root path of the
Cholesky Array Arithmetic, section 5, with the seed tables of the Seed
Tables document. The path takes floor(S_c / 2^12), which carries 32
fraction bits as a pivot of the Cholesky array does, and gives the shift
k_c (2 to 8) and the inverse root rr_c, so that

.. code-block:: none

   1 / sqrt(S_c * 2^-44) ~= rr_c * 2^(8 - k_c - 17)

The square root of the Cholesky array is not used, because L_cc is needed
by neither the later steps nor the output.

8. Column Results
=================

Step c ends with the entries below, each computed part by part.

.. code-block:: none

   m_ic  = sym24( rnd(C_ic, 15 + k_c) )         (i > c)
   l_ic  = sym24( rnd(m_ic * rr_c, 16) )

   x_cc  = rnd(rr_c, 1)                         (imaginary part 0)

   n_cj  = rnd(T_cj, 15 + k_c)                  (j < c)
   x_cj  = rnd(n_cj * rr_c, 16)

The entries of L carry 22 fraction bits, L_hat_ic ~= l_ic / 2^22. The
entries of L^-1 carry one exponent per column, set by the root of the
column's diagonal:

.. code-block:: none

   L^-1_hat_cj ~= x_cj * 2^(-8 - k_j)           (j <= c)

The inverse root rr_c lies in [2^16, 2^17], so the diagonal x_cc lies in
[2^15, 2^16] and every column of L^-1 keeps 16 significant bits at its
diagonal. Every part of n_cj must lie in [-2^30, 2^30 - 1], and a part
outside that range is a working saturation (section 9). Within it,
abs(x_cj) <= 2 abs(n_cj) + 1/2, so x_cj always fits its 32-bit word.

The range of n_cj leaves room for a column of L^-1 that grows to 2^14
times its diagonal. For the exact factor the growth abs(L^-1_cj / L^-1_jj)
is at most sqrt(a_jj / lambda_min), where lambda_min is the smallest
eigenvalue of the factored matrix. A matrix whose smallest eigenvalue is
at least 2^-26 of its largest diagonal therefore stays below 2^13, half
the range, and leaves the other half to rounding. For noise with
interferers lambda_min is at least the noise level, and a_jj is the noise
plus the interference received at antenna j. Four interferers at 50 dB
INR each, received at up to four times their mean power, therefore grow a
column by at most about 2^10.3, whatever N. Such a covariance rarely
passes attempt 0, because its smallest pivots, near the noise level, lie
below the limit of section 6 from about 30 dB INR. Its retries are loaded
with d_r, which keeps the growth of a positive semidefinite R below
sqrt(Dl_r / d_r).

The word lengths of the factorization are listed below.

.. table:: Word lengths

   ============ ================= =============================================
   Value        Bits              Scale
   ============ ================= =============================================
   r_nk         18 signed         r_hat = r / 2^16
   S_c, C_ic    56 signed         a_hat with 44 fraction bits
   T_cj         64 signed         L^-1_hat_cj * L_hat_cc * 2^(30 + k_j)
   rr_c         18 unsigned       section 7
   m_ic, l_ic   24 signed         L_hat_ic = l_ic / 2^22
   n_cj         31 signed         as x_cj, times 2^16 / rr_c
   x_cj         32 signed         L^-1_hat_cj = x_cj * 2^(-8 - k_j)
   x_cc         17 unsigned       as x_cj, in [2^15, 2^16]
   linv_mj      18 signed         L^-1_true = linv * 2^exponent (section 10)
   ============ ================= =============================================

9. Saturation
=============

Every clamp of the factorization and what happens when it acts are listed
below.

.. table:: Clamps and saturation

   ================== ========================= =================================
   Value              Acts when                 Action
   ================== ========================= =================================
   r_nk (section 3.1) a part of R exceeds its   input saturation of the span
                      largest diagonal, so R is
                      not positive semidefinite
   n_cj (section 8)   a column of L^-1 grows    working saturation of the
                      past 2^14 times its       attempt
                      diagonal
   m_ic, l_ic         abs(L_hat_ic) lies within none, step i underflows in the
   (section 8)        about 2^-22 of 2          same attempt
   x_cj (section 8)   never                     none
   linv_mj            never (section 10)        none
   (section 10)
   ================== ========================= =================================

The flags act only at the end of an attempt. An attempt that ends in a
pivot underflow is handled by section 6, whether or not it saturated. An
attempt that passes all N pivot checks fails the span when the span has an
input saturation or the attempt had a working saturation. No L^-1 is then
written, and the span is published as failed (section 11.3) with the
retries r of that attempt. A working saturation therefore never reaches
the L^-1 of a span, and the values that follow it within the attempt need
not be defined.

A clamp of m_ic or l_ic needs no flag. Either clamp leaves a part of l_ic
at 2^23 - 1 or -2^23 + 1, because rr_c >= 2^16, so the term
Re(l_ic)^2 + Im(l_ic)^2 of S_i is at least (2^23 - 1)^2. Because
(r_ii + d_r) * 2^g < 2^46, S_i is then below 2^24 and the attempt
underflows at step i at the latest. The clamp is symmetric so that the
conjugate of every entry of L fits 24 bits. The clamped entry never leaves the
attempt.

The clamps inside the root path (Cholesky Array Arithmetic, section 5) do
not act for the pivots that reach it, and rr_c lies in [2^16, 2^17].

10. Normalization of L^-1
=========================

After step N - 1 of a successful attempt the unit brings L^-1 to one
exponent. The largest part of column j sets its bit position q_j, which
is raised by one where rounding that part to 17 significant bits would
carry into the next bit:

.. code-block:: none

   z_j  = max_{m>=j} mag(x_mj)
   b_j  = msb(z_j)
   q_j  = b_j + 1     if rnd(z_j, b_j - 16) = 2^17
   q_j  = b_j         otherwise
   P    = max_j ( q_j - k_j )
   s_j  = P - 16 + k_j

The carry needs b_j >= 17 and the 18 bits b_j down to b_j - 17 of z_j all
set. The output entries and the span exponent are

.. code-block:: none

   linv_mj  = rnd(x_mj, s_j)              (each part, j <= m)
   linv_mj  = 0                           (j > m)
   exponent = P - 24 - v

so that L^-1_true ~= linv * 2^exponent in units of 1/sample, and
L^-1_true L_true ~= I for the loaded covariance
R_true + delta_c 16^r 2^(e_R + p) I. The shift s_j lies in [-1, 21], and a
negative s_j is an exact left shift. Because s_j >= q_j - 16, every linv
part lies in [-2^17 + 1, 2^17 - 1] without a clamp, and the largest
magnitude of the span lies in [2^16, 2^17 - 1]. P lies in [7, 29] and the
exponent in [-91, 69].

11. Output
==========

11.1 L^-1 Buffers
-----------------

Span s uses buffer s mod 2. A read of row m and chunk q returns, one
cycle after linv_read_en_i, the 16 entries linv_m,16q to linv_m,16q+15
as row18_t (entry w in element w, the I part in cplx18_t.i). Entries above
the diagonal read as zero, and a chunk with 16q > m reads as all zeros.
A read of a row m >= N or of a buffer that is not valid returns zero.

11.2 Buffer Information
-----------------------

linv_valid_o[b] is set when the span's result is written and cleared by
linv_release_i for buffer b or by job_clear_i. The fields of
linv_info_o[b] are listed below.

.. table:: Buffer information

   ============== ===============================================================
   Field          Value
   ============== ===============================================================
   span           cov_i.span of the span's beats
   exponent       exponent of section 10, zero for a failed span
   retries        r, the attempt that finished (2 for a span whose attempt 2
                  underflowed)
   failed         1 when attempt 2 underflowed or an attempt saturated
   ============== ===============================================================

11.3 Failed Span
----------------

A span whose attempt 2 underflows is failed, and so is a span whose
attempt r passes every pivot check with a saturation (section 9). Its
buffer is set valid with failed = 1, retries = 2 or r and exponent 0, and
every read of that buffer returns zero. The whitening array passes the
span's groups on unwhitened. A saturated span is told apart from one that
underflowed only by retries below 2, because the buffer information has
no field of its own for it.

11.4 Span Counters
------------------

The counters of the unit are listed below. They start at zero with every
job and are cleared by job_clear_i.

.. table:: Span counters and pulses

   ======================= =========================================================
   Port                    Content
   ======================= =========================================================
   cov_taken_o             spans whose covariance has left the R buffer, counted
                           when step N - 1 of an attempt passes its pivot check or
                           when attempt 2 underflows
   linv_ready_o            spans whose buffer is valid, counted in the cycle
                           linv_valid_o is set
   factor_remaining_o      see section 12.2
   cov_retry_o             one pulse per start of attempt 1 or 2
   ======================= =========================================================

The R buffer takes the beats of span s + 1 as soon as span s is counted
in cov_taken_o, while span s is still being normalized.

12. Timing
==========

12.1 Schedule
-------------

An attempt starts when the span's beats have all arrived, the working
store is free and buffer s mod 2 is not valid. It loads the first 16
covariance columns into the lanes, then runs the N steps. Step c issues
ceil(c / 2) cycles of term pairs (one for c = 0). Only the pair that holds
term c - 1 depends on step c - 1, so the other pairs of step c are issued
while step c - 1 is in its pivot and root stages. A step is limited by
the loop from its last term through the pivot check, the roots and the
scaling to the write of its word, or by its own terms when c is large.
Each 16 steps the lanes load the next 16 covariance columns during one
step. The normalization of section 10 and the copy of one row of L^-1 per
cycle into the buffer follow the last step.

12.2 Remaining Cycles
---------------------

factor_remaining_o refers to the span counted next by linv_ready_o. It is
all ones while that span has not started an attempt. At the start of
every attempt it is loaded with F(N) below, and it then counts down by
one per cycle and stops at zero. It holds its value while a retry waits
for the lane window fill that the failed attempt started. The attempt's
buffer is valid at the latest when the count reaches zero.

.. table:: Attempt bound F(N)

   ======= =========
   N       F(N)
   ======= =========
   16      448
   32      864
   64      1,745
   ======= =========

12.3 Latency
------------

The latencies below were measured in a testbench from the last covariance
beat accepted to linv_valid_o, without retry, with an idle unit and a free
buffer. They do not depend on the covariance. A retry adds one attempt of
F(N) cycles at most. A span that fails publishes its failure without a
copy-out, after attempt 2 underflows or after the last step of a saturated
attempt.

.. table:: Latency from the last covariance beat

   ======= ==========
   N       Cycles
   ======= ==========
   16      448
   32      864
   64      1,745
   ======= ==========

A span that arrives while the unit is still busy with the span before it
waits for that span's copy-out, and a span whose buffer is still valid
waits for its release.

13. Storage
===========

The unit holds the storage listed below at the full size of 64 lanes. The
register files are 64 x 64 macros behind the RAM wrapper.

.. table:: Storage

   ==================== ========================================= ============
   Store                Organization                              Bits
   ==================== ========================================= ============
   R buffer             4 banks of 512-bit beats, 16 to 64 deep   81,920
   working store        2 banks of 32 words of 64 64-bit entries  262,144
   L^-1 buffers         2 buffers of 4 chunk banks, 576-bit rows  184,320
   lane windows         16 covariance words per lane, flops       32,768
   ==================== ========================================= ============

