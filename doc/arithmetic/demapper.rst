=================================================
SINR and Demapper Arithmetic (mtn_demapper)
=================================================

1. Design
=========

The demapper has a per-group part and a per-RE part. The per-group part
takes the gain rows K and the filter information of a group and derives,
for every layer, the constants that the per-RE part needs: a scale that
removes the bias mu_i and maps the filter output onto the unit-energy
grid, an LLR factor from the post-equalization SINR, and an erase flag.
It also writes the group report. The per-RE part turns the 16 filter
outputs z_i of one RE into 8-bit max-log LLRs and packs them into the
output records.

Every sum is an exact integer sum, so the order of accumulation is free.
Rounding, truncation and saturation happen only where this document names
them. The operators are listed in the table below.

.. code-block:: none

   rnd(x, s)      (x + 2^(s-1)) >> s for s >= 1, x for s = 0, x * 2^(-s) for s < 0
   msb(x)         position of the highest set bit of x > 0 (msb(1) = 0)
   clamp(x,lo,hi) x limited to [lo, hi]
   sat18(x)       clamp(x, -2^17, 2^17 - 1)
   sat127(x)      clamp(x, -127, 127)
   sgn(x)         -1, 0 or 1 for x < 0, x = 0 or x > 0

Shifts of signed values are arithmetic, so ">>" rounds toward minus
infinity.

2. Floating Values
==================

The per-group part carries positive quantities as a pair (m, e) with the
value m * 2^e. A nonzero value has m in [2^17, 2^18). A zero value is
marked as zero and its m and e are not used. A nonnegative integer x is
brought into this form by truncation:

.. code-block:: none

   nrm(x):  x = 0   ->  zero
            x > 0   ->  p = msb(x)
                        m = x >> (p - 17)   for p >= 17
                        m = x << (17 - p)   for p < 17
                        e = p - 17

The product of two floating values (m1, e1) and (m2, e2) is
nrm(m1 * m2) with e1 + e2 added to its exponent, and it is zero when
either factor is zero. This is written mul(a, b).

The sum of two floating values a = (ma, ea) and b = (mb, eb) is formed by
aligning the smaller exponent to the larger one with truncation:

.. code-block:: none

   add(a, b): both zero      ->  zero
              b zero         ->  a
              a zero         ->  b
              ea >= eb       ->  s = ma + (mb >> min(ea - eb, 18)),  E = ea
              ea <  eb       ->  s = mb + (ma >> min(eb - ea, 18)),  E = eb
              result         ->  nrm(s) with E added to its exponent

3. Reciprocal
=============

The reciprocal takes an unsigned Q1.17 argument xm in [2^17, 2^18), that
is x = xm / 2^17 in [1, 2), and returns y ~= 2^34 / xm as unsigned Q1.17.
It is seeded from the table RecipSeed of the LUT package and refined with
one Newton step. Each product is 18 x 18 bits.

.. code-block:: none

   y0 = RecipSeed[(xm >> 9) - 256]
   t  = rnd(xm * y0, 17)
   d  = 2^18 - t
   y  = rnd(y0 * d, 17)

The result lies in [2^16, 2^17 + 1]. For a floating value (m, e) the
reciprocal is recip(m) * 2^(-e - 34). The step d is formed as 2 - x y0,
which is the usual Newton form. No quantity of the SINR is formed by
subtracting from 1.

4. Group Inputs
===============

The inputs of the per-group part are listed in the table below.

.. code-block:: none

   Input        Source                       Format
   k_ij         gain row i, column j         signed 18-bit, 16 fraction bits (Re, Im)
   es           template                     unsigned Q1.15
   noise        template                     unsigned Q24.8
   llr_scale    template                     unsigned Q8.8
   mu_min       template                     unsigned Q1.15
   mod_i        template modulation[i]       0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM
   w_exp_i      filter information           signed 7-bit
   w_norm_i     filter information           unsigned 40-bit
   failed       filter information flags     1 bit
   noise_mant_i filter information           unsigned 18-bit, IRC only (section 10.1)
   noise_exp_i  filter information           signed 12-bit, IRC only (section 10.1)
   irc          filter information tag.irc   irc_status_t (section 10)

Only layers i < M are computed. Every constant of a layer i >= M is zero,
and its erase flag is clear.

5. Per-Layer Constants
======================

5.1 Modulation constants
------------------------

Two constants per modulation enter the computation as floating values:
4 d_m^2 and 1/d_m, with d_m the grid spacing of the unit-energy NR
constellation. Their mantissas are round(v * 2^(17 - e)) with
e = floor(log2 v).

.. code-block:: none

   Modulation   4 d_m^2 (mD4, eD4)     1/d_m (mSQ, eSQ)
   QPSK         131072,  1             185364, 0
   16-QAM       209715, -2             207243, 1
   64-QAM       199729, -4             212361, 2
   256-QAM      197379, -6             213621, 3

5.2 Gain sums
-------------

From row i of K (one gain row) the layer's signal and interference sums
are exact integers with 32 fraction bits:

.. code-block:: none

   p_ij = Re(k_ij)^2 + Im(k_ij)^2
   P_i  = p_ii
   I_i  = sum_{j < M, j != i} p_ij

5.3 SINR and LLR factor
-----------------------

In integer units the SINR of layer i is

.. code-block:: none

   SINR_i = es * P_i / ( es * I_i + noise * w_norm_i * 2^(2 w_exp_i + 39) )
          = Es |K_ii|^2 / ( Es sum_{j != i} |K_ij|^2 + N0 w_norm_i 2^(2 w_exp_i) )

It is evaluated with floating values in the order below.

.. code-block:: none

   NUM   = mul( nrm(P_i), nrm(es) )
   EI    = mul( nrm(I_i), nrm(es) )
   SCL   = mul( (mD4, eD4 - 17), nrm(llr_scale) ),  exponent then reduced by 8
   A     = mul( NUM, SCL )
   T     = mul( nrm(noise), nrm(w_norm_i) ),  exponent then raised by 2 w_exp_i + 39
   D     = add( EI, T )
   R     = recip(mD),  D = (mD, eD)
   SINR  = nrm(mNUM * R),  exponent raised by eNUM - eD - 34
   C     = nrm(mA * R),    exponent raised by eA - eD - 34

Note that nrm(es) and nrm(llr_scale) are exact for these 16-bit integers,
so NUM is nrm of the truncated mantissa of P_i times es. The 2^39 of T
holds the fraction bits of K (2^32), es (2^15) and noise (2^-8). SCL is
4 d_m^2 * llr_scale / 2^8. A whitened group takes T from section 10.1.

The zero cases are fixed as follows:

* NUM zero (P_i = 0 or es = 0): SINR and C are zero.
* NUM nonzero and D zero: SINR and C are infinite.
* A zero (llr_scale = 0) and NUM nonzero: C is zero, SINR as above.

The LLR factor C = (mC, eC) becomes the 16-bit mantissa and right shift
of the group constants:

.. code-block:: none

   llr_mant   = mC >> 2
   llr_shift  = clamp(10 - eC, -8, 40)

C zero gives llr_mant = 0 and llr_shift = 0. C infinite gives
llr_mant = 65535 and llr_shift = -8. The clamp changes no LLR, because a
product of section 6 below 2^36 in magnitude rounds to zero at any shift
of 37 or more, and a nonzero product shifted left by 8 always saturates.

5.4 Bias removal and grid scale
-------------------------------

mu_i is the real part of the diagonal gain, kr = Re(k_ii), in Q2.16. The
imaginary part of k_ii enters only the SINR. A layer is erased when the
group failed or mu_i is not above zero or below the template minimum:

.. code-block:: none

   erase_i = failed  or  kr <= 0  or  kr < 2 * mu_min

For the exact inverse and the matched filter mu_i lies below 1 up to the
rounding of K. The Neumann series with k = 3 overshoots and can give mu_i
well above 1. The group report does not carry mu_i, so a gain above 1 can
be seen at the ports only by setting mu_min above 1.0 (it reaches
2 - 2^-15), which erases every layer whose gain is below it.

For kr > 0 the grid scale 1 / (mu_i d_m) is

.. code-block:: none

   (mM, eM)   = nrm(kr)
   Rmu        = recip(mM)
   (mS, eq)   = nrm(Rmu * mSQ)
   es_i       = eq - eM - 18 + eSQ
   scale_mant = mS >> 1
   scale_shift = clamp( -(w_exp_i + es_i + 13), -18, 48 )

For kr <= 0 both scale_mant and scale_shift are zero. The clamp changes
no result, because a 40-bit z rounds to zero at any shift of 40 or more,
and any nonzero z shifted left by 18 saturates.

6. LLRs of One RE
=================

Each layer i < M of an RE is demapped with its bank's constants. The I and
Q parts of z_i (40-bit signed) are handled alike and independently. For
one part z:

.. code-block:: none

   zs  = sat18( rnd(z, scale_shift) )
   u   = rnd(zs * scale_mant, 17)

u is signed with 12 fraction bits (u / 2^12 is the coordinate in units of
d_m), and its magnitude stays below 2^17 without saturation. With q =
mod_i + 1 bits per axis, L_k below is the signed distance from u to the
nearest decision boundary of bit k, and the max-log LLR of the bit is a
function of L_k alone:

.. code-block:: none

   L_0   = u
   L_k   = 2^(q - k + 12) - |L_(k-1)|                      k = 1 .. q-1
   j_k   = min( floor(|L_k| / 2^13) + 1, 2^(q - k - 1) )
   W_k   = j_k * L_k - sgn(L_k) * j_k * (j_k - 1) * 2^12
   LLR_k = sat127( rnd(W_k * llr_mant, llr_shift) )

j_k is the number of constellation points from the hard decision to the
nearest boundary of bit k, counted on the side of the hard decision and
limited by the edge of the constellation. In units where the points are
odd integers, W_k equals ((u - s_c)^2 - (u - s_h)^2) / 4, with s_h the
nearest point and s_c the nearest point with the other value of bit k.
Both neighbouring forms give the same W_k where j_k steps
(|L_k| = 2^13 j), so a coordinate on such a step has one value. For the
last bit of an axis (k = q - 1), and therefore for QPSK, j_k is 1 and
W_k = L_k.

Every L_k fits 18 signed bits and every W_k fits 21 signed bits, because
|W_0| < 8 (2^17 - 7 * 2^12) = 819,200. With the 16-bit unsigned llr_mant,
every product W_k * llr_mant fits 37 signed bits. All LLRs of an erased
layer are zero. Positive values mean that the bit is more likely 0.

The examples below are given in coordinate units (u / 2^12).

.. code-block:: none

   Modulation  Bit  u       L_k     j_k  W_k
   16-QAM      0    -2.99   -2.99   2    -3.98
   256-QAM     0    15      15      8    64
   256-QAM     1    15      -7      4    -16

Layer i contributes Q_m = 2q bytes in NR bit order: byte 2k is LLR_k of
the I part and byte 2k + 1 is LLR_k of the Q part, for k = 0 .. q-1.

7. Output Records
=================

The record of an RE is R bytes: the bytes of layers 0 .. M-1 in that
order, one byte per LLR in two's complement. The record of subcarrier k
(job-relative) in symbol t is written at

.. code-block:: none

   output_base + t * output_stride + k * R

Records are written as 64-byte aligned beats with byte strobes. Every
byte of every record is written exactly once and no other byte is
written. The beats of one chunk (one group and symbol) leave in address
order. A beat may carry bytes of several records and may leave with
only part of its bytes, in which case a later beat at the same address
carries the rest.

The flags of an LLR beat are set as follows:

* flush is set on every beat with a clear strobe and on the last beat of
  every chunk.
* last is set on the beat that carries the final byte of the job, and on
  no other beat.

A partly filled beat is handed over once it has been open for five
cycles, whether or not more bytes have joined it. It therefore reaches
the write port within eight cycles of its first byte entering the
packer.

8. Group Report
===============

When report_base is nonzero, every group g writes one 64-byte beat at
report_base + 64 g with every strobe set. The fields are listed in the
table below (little-endian, unused bits zero).

.. code-block:: none

   Bytes    Bits   Field
   0-1             group index g (tag.seq)
   2        2:0    inverse mode used (flags.mode)
   2        3      fallback
   2        5:4    retries
   2        6      failed
   2        7      divergent
   3               A's block exponent (tag.exponent, signed)
   4-5             erase mask, bit i for layer i
   6-7             phi from the tag (tag.phi), unsigned Q8.8
   8-15            zero
   16-47           SINR of layers 0 .. 15, uint16 each
   48       3:0    IRC status (section 10.2)
   49-63           zero

The SINR of a layer is encoded as a 16-bit float with exponent E in bits
15:11 and fraction f in bits 10:0, value (1 + f/2048) * 2^(E-16) for
E >= 1. It is derived from SINR = (mS, eS) of section 5.3:

.. code-block:: none

   E = eS + 33
   f = (mS - 2^17 + 2^5) >> 6
   f = 2048      ->  f = 0, E = E + 1
   E > 31        ->  0xFFFF
   E < 1         ->  0x0000
   otherwise     ->  E * 2048 + f

A zero SINR encodes as 0x0000 and an infinite one as 0xFFFF. Layers
i >= M encode as zero. A report beat has flush set, and last set for the
last group of the job.

9. Timing
=========

Gain rows are taken one per cycle. Two groups of gain rows can be held,
one waiting for its filter information and one being received, so the
rows of group g + 1 may arrive before the filter information of group g.
The filter information of a group is taken once all of its rows have
been processed, and only one group is in the SINR lanes at a time.

REs are taken one per cycle. The packer hands up to two beats a cycle
to a four-beat queue and takes a record that needs three beats in two
cycles. Records of more than 64 bytes can therefore hold the RE stream
back, while records of up to 64 bytes at one RE per cycle caused no
stall in the testbench. The bank of a group is released the cycle after
its last RE leaves the last stage that reads the bank constants.

The whole RE pipeline stalls on the packer's advance enable. The packer
state that decides it is held in 19 copies that load the same next value,
one for each LLR unit with its input register, one for the stage tags and
one each for the packer's record and window stages. Each copy forms its own
enable, so no net carries the enable of the whole pipeline. An assertion
checks that every copy equals the packer's own state.

The latencies below were measured by the unit testbench with the write
ports always ready.

.. code-block:: none

   Path                                              Cycles
   filter information taken to commit_valid          18
   RE taken to the LLR stage output                  13
   RE taken to its last byte at the write port       16 (full beats)
   RE taken to its last byte, M = 1 QPSK records     22 (flushed beats)

10. Interference-Rejection Combining
====================================

10.1 SINR of Whitened Groups
----------------------------

A group whose tag.irc.irc is 1 is whitened. Its filter information carries
the noise term n_i ~= noise_mant_i * 2^noise_exp_i of every layer, the
noise and interference at the output of the layer in squared sample units
(Filter Former Arithmetic, section 12.3). In integer units its SINR is

.. code-block:: none

   SINR_i = es * P_i / ( es * I_i + noise_mant_i * 2^(noise_exp_i + 47) )

The evaluation of section 5.3 is kept, with T replaced as follows:

.. code-block:: none

   T = (noise_mant_i, noise_exp_i + 47)        zero when noise_mant_i = 0

The 2^47 holds the fraction bits of K squared (2^32) and of es (2^15).
noise_mant_i is already normalized, so T needs no product. The template
noise and w_norm_i are not used for such a group, while w_exp_i still sets
the grid shift of section 5.4. A group with tag.irc.irc = 0, which includes
every group of a failed span, follows section 5.3 with the template noise.

10.2 Report Byte 48
-------------------

Byte 48 of the group report holds the IRC status of the group from
tag.irc, as listed below. Its other bits are zero, and the whole byte is
zero in a job without IRC, whose tags carry irc_status_t = 0.

.. table:: Report byte 48

   ====== ============== =============================================
   Bits   Source         Meaning
   ====== ============== =============================================
   0      irc            group whitened
   2:1    cov_retries    restarts of the factorization of the span
   3      cov_failed     span failed, group detected as plain MMSE
   ====== ============== =============================================

10.3 Group Events
-----------------

The flags of a group event are those of the filter information with
erased set as in section 5.4 and, in addition:

.. code-block:: none

   cov_retried = (tag.irc.cov_retries != 0)
   cov_failed  = tag.irc.cov_failed

Both are zero for a group of a job without IRC.
