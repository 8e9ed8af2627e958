================================================
Precoder Normalizer Arithmetic (mtn_normalizer)
================================================

1. Design
=========

The precoder normalizer takes the place of the demapper in a downlink job.
For every group it finds the power scale beta of the precoder held in the
group's filter bank and commits it with the bank. For every RE it scales the
16 antenna sums of each block handed over by the filter application, rounds
them to 16-bit complex samples and writes one 64-byte beat per block. It also
writes the downlink group report.

The precoder in the bank is P^T with P_true,nm = Wm_mn * 2^e, where Wm are
the 16-bit coefficients and e is the common layer exponent of the group
(Filter Former Arithmetic, section 7). The application sums over layers with
the raw coefficients and the raw layer-symbol words, so the sample of
antenna n is

.. code-block:: none

   x_n = beta * sum over m of P_nm s_m
       = sqrt(T / F) * acc_n * 2^-14

where acc_n = sum over m < M of Wm_mn * s_m is the exact sum of the
application, T is the power target and F is the sum of the layer norms of
the stored coefficients. The exponent e cancels, because
||P||_F^2 = F * 2^(2e) and beta = sqrt(T / ||P||_F^2). The factor 2^-14
is the scale of the Q2.14 layer symbols.

Every sum is an exact integer sum. Rounding, truncation and saturation
happen only where this document names them.

2. Notation
===========

The operators are those of the SINR and Demapper Arithmetic (rnd, msb,
clamp, nrm and recip, sections 1 to 3) and the Cholesky Array Arithmetic
(the root of section 5). In addition:

.. code-block:: none

   sat27(x)   clamp(x, -2^26 + 1, 2^26 - 1)
   sat16(x)   clamp(x, -2^15 + 1, 2^15 - 1)

Both saturations are symmetric. Shifts of signed values are arithmetic.

3. Inputs
=========

The inputs are listed below.

.. table:: Inputs

   ============ ===================================== =========================
   Input        Source                                Format
   ============ ===================================== =========================
   T            template power_target                 unsigned 32-bit
   M            template layers                       1 to 16
   w_norm_m     filter information, layer m < M       unsigned 40-bit
   e            filter information, w_exp of layer 0  signed 7-bit
   failed       filter information, flags.failed      1 bit
   acc_n        application output, antenna n         signed 40-bit, I and Q
   ============ ===================================== =========================

Every layer m < M of a downlink group carries the same w_exp, so e is that
of layer 0. Norms of layers m >= M are not read.

4. Group Scale
==============

4.1 Job Constant
----------------

At job start the reciprocal of the power target is formed once:

.. code-block:: none

   (tm, te) = nrm(T)
   R        = recip(tm)

so 1 / T ~= R * 2^(-te - 34), with R in [2^16, 2^17 + 1]. For T = 0 the
pair is zero and R is not used.

4.2 Precoder Power
------------------

.. code-block:: none

   F = sum over m < M of w_norm_m

F is exact and below 2^44. It is the squared Frobenius norm of the
stored coefficients, so beta normalizes exactly the precoder that is
applied.

4.3 Scale
---------

For a group that is not zero (section 6):

.. code-block:: none

   (fm, fe) = nrm(F)
   Z        = fm * R                       exact, 2^33 <= Z < 2^36
   d        = fe - te - 34
   S        = Z * 2^(d mod 2)              d mod 2 in {0, 1}
   h        = (d - (d mod 2)) / 2          floor(d / 2)

so that F / T ~= S * 2^(2h). S goes through the square-root unit of the
Cholesky Array Arithmetic, section 5, as the pivot sum S_j:

.. code-block:: none

   p  = msb(S)                             33 <= p <= 36
   k  = floor((p - 16) / 2)                8 <= k <= 10
   y  = S >> 2k
   rr = inverse square root of y, as there

with rr ~= 2^17 / sqrt(y * 2^-16), so 1 / sqrt(S) ~= rr * 2^(-25 - k).
The group constants are

.. code-block:: none

   beta_mant  = min(rr, 2^17 - 1)
   beta_shift = 12 + k + h

beta_shift lies in [-13, 26]. The true scale is

.. code-block:: none

   beta = sqrt(T / F) * 2^-e ~= beta_mant * 2^(-25 - k - h - e)

and x_n ~= acc_n * beta_mant * 2^(-beta_shift - 27).

5. Antenna Samples
==================

The I and Q parts of acc_n are handled alike and independently. For one
part a:

.. code-block:: none

   v = sat27( rnd(a, beta_shift) )
   x = sat16( rnd(v * beta_mant, 27) )

The first step keeps 27 bits, so it adds at most 2^-11 of an output unit
of rounding error. Its saturation changes no sample, because v at its limit
of 2^26 - 1 in magnitude saturates x for any beta_mant of at least
2^16 - 2. x is the part of the antenna sample, I in bits 15:0 and Q in bits
31:16 of the sample word.

The 16 samples of antennas 16b to 16b + 15 of RE (t, k) form one beat,
antenna 16b + j in bytes 4j to 4j + 3, written with every strobe set at

.. code-block:: none

   output_base + t * output_stride + k * 4N + 64b

6. Special Cases
================

A group is zero when its flags.failed is set, when F = 0, or when T = 0.
A zero group has beta_mant = 0 and beta_shift = 0, so every one of its
samples is exactly zero, and it still commits its bank and writes its
report. A group with F = 0 that was not failed is reported as failed (bit 6
of report byte 2 and the failed flag of its group event), because its
precoder carries no power. T = 0 sets no flag.

7. Group Report
===============

The downlink report words of the Matane-MIMO Interface, section 6, are
filled as follows:

.. code-block:: none

   word at bytes 8-11    beta_mant | (e & 0x7F) << 17 | (beta_shift & 0xFF) << 24
   word at bytes 12-15   pm | fs << 27
                         fs = max(0, msb(F) - 26),  pm = F >> fs,  both zero for F = 0

Bytes 0 to 7 are filled as for an uplink group. The erased-layer mask
has bit m set for every layer m < M with

.. code-block:: none

   erase_m = failed  or  w_norm_m = 0

where failed is the failed bit of byte 2 (flags.failed or F = 0), and
flags.erased of the group event is set when any erase_m is set. Bytes 16
to 63 are zero. Note that pm and fs come from F even
for a failed or zero group, so a report shows the power that was found.

8. Accuracy
===========

The relative error of beta_mant * 2^(-25 - k - h) against sqrt(T / F) is
the sum of the truncations of nrm(F), nrm(T) and y (at most 2^-17,
2^-17 and 2^-16 relative on F / T), the error of the reciprocal and of the
inverse square root after their Newton steps, and the clamp of rr. The
bound below holds for every F > 0 and T > 0, and the unit testbench's
check measures it against double precision over random and edge values of
F and T.

.. table:: Accuracy limit

   ================================================ ==========
   Quantity                                         Limit
   ================================================ ==========
   Relative error of beta                           2^-13
   Power of beta^2 ||P||_F^2 against T              0.001 dB
   ================================================ ==========

The written samples add the rounding of section 5, below one output unit
per part, and the saturation of section 5 when T leaves no headroom. The
precoder itself carries the 16-bit rounding of its coefficients.

9. Ports
========

The ports of mtn_normalizer are listed below. Each handshake port follows
the valid and ready rules of the matrix stream.

.. table:: Ports

   ===================== ====== ============== ================================
   Port                  Dir    Type           Description
   ===================== ====== ============== ================================
   clk_i                 in     logic          clock
   rst_ni                in     logic          asynchronous reset, active low
   job_ctx_i             in     job_ctx_t      job context, read at job_start_i
   job_start_i           in     logic          job start pulse
   job_clear_i           in     logic          return to idle
   info_*                in     filter_info_t  filter information of a group,
                                               with valid and ready
   commit_*              out    commit_t       bank and group constants, with
                                               valid
   re_*                  in     re_out_t       one block of 16 antenna sums,
                                               with valid and ready
   re_block_i            in     2 bits         antenna block b
   re_last_block_i       in     logic          last block of the RE
   bank_const_i          in     group_const_t  constants of each bank
   bank_release_*        out    2 bits         bank freed after the group's
                                               last block, with valid
   wr_smp_*              out    wr_beat_t      antenna sample beat to the
                                               write engine's LLR port, with
                                               valid and ready
   wr_rep_*              out    wr_beat_t      group report beat, with valid
                                               and ready
   output_done_o         out    logic          every beat and report taken
   group_event_*         out    group_flags_t  flags of each committed group,
                                               with valid
   ===================== ====== ============== ================================

10. Structure and Timing
========================

The group part takes the filter information of one group, sums its M layer
norms in M cycles, normalizes F, multiplies it by R in two partial products
and hands S to a square-root unit of the Cholesky array design. The sum is
split at bit 21, with the low part and the high part accumulated apart and
joined once, so no carry crosses the split inside the loop. Groups follow
each other through the later stages, so a new group is taken every M + 1
cycles. A group enters only when its report has a reserved place in the
four-entry report queue, so the commit never waits. The reciprocal of T is
formed during the first 12 cycles of the job, and no group enters before.

The RE part takes one block per cycle through seven stages: the block with
its bank constants, the shift, the rounding and sat27, three partial
products of at most 18 x 9 bits, the sum of the two upper ones, the carry
of the low product, and sat16 into the write beat. It
reads the bank constants once, as the block enters, and carries them with
the block, so the bank of a group is released the cycle after the last
block of the group's last RE has entered. The whole pipe stops while the
write port holds its beat.

The figures below were measured by the unit testbench (make
unit-normalizer).

.. table:: Measured timing

   ======================================================= ==============
   Interval                                                Cycles
   ======================================================= ==============
   filter information taken to commit                      M + 16
   block taken to its beat at the write port, port ready   7
   ======================================================= ==============

11. Verification
================

The unit testbench (dv/unit/normalizer) drives the normalizer with models
of the former, the filter application and the write engine. Its checks are
computed by a C reference written from this document
(dv/unit/normalizer/norm_check.c). It runs one full-rate job at N = 64,
M = 8, S = 6, T = 14 and 40 random jobs with random N, M, S, T, K, power
targets (zero in one job of twenty), report bases, failed groups, groups of
zero power, zero layer norms below and above M, random layer norms and
exponents above M, random gaps and random readiness of the write ports.
One job in seven is cleared at a random cycle. A seed fails unless some
group that is not failed has an erased layer.

.. table:: Testbench checks

   ================================ ==========================================
   Check                            Method
   ================================ ==========================================
   beta_mant, beta_shift, exponents C reference, at every commit
   group event flags                failed bit from the flags and F = 0,
                                    erased when the mask of section 7 is
                                    not zero
   every sample beat                address, 16 samples, strobes, flush and
                                    last against the C reference
   every report                     all 64 bytes and the address
   bank release                     once per group, in group order, after
                                    its last block
   output done                      one pulse after the last beat and report
   full rate                        one block taken every cycle
   beta accuracy                    200,048 random and edge values of F and
                                    T against double precision
   ================================ ==========================================

The largest relative error of beta found by the accuracy check is
2.2 x 10^-5 (2^-15.5), inside the limit of section 8.
