=========================
Seed Tables
=========================

1. Design
=========

Three constant tables seed the Newton steps of the root and reciprocal
units. One generator writes the SystemVerilog package mtn_lut_pkg and the C
header mtn_lut.h, so the RTL and the reference model use identical values.
Both outputs are committed and say in their banner that they are
generated. They are rebuilt from the repository root with

.. code-block:: none

   python3 rtl/pkg/mtn_lut_gen.py

Every entry is rounded half up, floor(v + 0.5). The rounding of Python's
round() (half to even) is not used.

2. Tables
=========

The tables are listed below. The index is taken from the top bits of the
argument, and each entry is the function value at the centre of its
interval.

.. table:: Seed tables

   ========== ======= ==================== ===================== ====================================== ===============
   Table      Entries Argument             Index i               Entry                                  Format
   ========== ======= ==================== ===================== ====================================== ===============
   RsqrtSeed  384     y in [1, 4), Q2.16   (ym >> 9) - 128       2^17 / sqrt((128 + i + 0.5) / 128)     unsigned Q1.17
   SqrtSeed   384     y in [1, 4), Q2.16   (ym >> 9) - 128       2^16 * sqrt((128 + i + 0.5) / 128)     unsigned Q2.16
   RecipSeed  256     x in [1, 2), Q1.17   (xm >> 9) - 256       2^17 / ((256 + i + 0.5) / 256)         unsigned Q1.17
   ========== ======= ==================== ===================== ====================================== ===============

The names in the C header are mtn_rsqrt_seed, mtn_sqrt_seed and
mtn_recip_seed (uint32_t). Every entry fits in 18 unsigned bits.
