=====================================
Matane-MIMO Code Coverage
=====================================

1. Scope
========

Line and branch coverage is measured on the shipped RTL (rtl/) with
Verilator's line coverage, which also places a point on every if, else,
elsif, case item and arm of a conditional operator. A line counts as covered
when a point on it was reached once. A branch is one of those decision
points, counted once per source point and parameter set, so that a module
built by several testbenches is counted once.

The testbenches, the reference model and the RAM macro stand-ins under dv/
are excluded by dv/coverage/coverage.vlt. The target is 90% of the lines and
90% of the branches, for the RTL as a whole.

2. Exclusions
=============

The exclusions are listed below. No line of the logic that synthesis sees is
excluded.

.. table:: Exclusions

   ================================ ==============================================
   Excluded                         Reason
   ================================ ==============================================
   everything under dv/             testbench code, not shipped
   lines between ```ifndef``        checks and the flags that they use, which
   ``SYNTHESIS`` and its ```else``  synthesis never sees and which hold by
   or ```endif``                    design, so their failing branch is never
                                    taken in a passing run
   ================================ ==============================================

3. Running
==========

``make coverage`` runs dv/coverage/run.sh. It builds each unit testbench of
the Makefile's unit table with its own file list and top, runs it on the
unit seeds, then builds the top-level testbench once and runs the smoke test
and the random test on seed 1. verilator_coverage merges the data into
build/cov/merged.dat, writes build/cov/merged.info and annotated sources in
build/cov/annotated, and the script prints the per-file and total figures to
build/cov/summary.txt. A test that fails, or a total below the target, makes
the target fail. The C++ is compiled at -O0, and the whole run takes about
eight to eleven minutes on eight cores.

4. Results
==========

The figures below come from the unit testbenches on seeds 1 and 2 and the
top-level tests smoke and random on seed 1, all of which passed. The other
top-level tests and use_case_1 are not part of the run. The top module
(rtl/top) holds no coverage point of its own. The exclusion of section 2
removed 72 lines and 35 branches, all of them in checks.

.. table:: Coverage by unit

   ============ ================= ================= ===========
   Folder       Lines             Branches          Target met
   ============ ================= ================= ===========
   apply        303/303   100.0%  106/106   100.0%  yes
   cholesky     327/345    94.8%  143/152    94.1%  yes
   common       43/43     100.0%  154/162    95.1%  yes
   demapper     638/641    99.5%  175/177    98.9%  yes
   dma          411/411   100.0%  161/162    99.4%  yes
   former       624/629    99.2%  192/197    97.5%  yes
   gram         285/288    99.0%  116/118    98.3%  yes
   registers    205/205   100.0%  106/107    99.1%  yes
   scheduler    183/183   100.0%  68/68     100.0%  yes
   Total        3019/3048  99.0%  1221/1249  97.8%  yes
   ============ ================= ================= ===========

The table was taken before the second timing attempt changed five units.
The run of ``make coverage`` after that change measured 3,087 of 3,116 lines
(99.1%) and 1,248 of 1,275 branches (97.9%) in total.

Every folder meets the target. Two files are below 90%: mtn_chol_root (85%
of lines, 82% of branches) and mtn_ram_1r1w (83% of branches). The largest
uncovered areas are listed below.

.. table:: Largest uncovered areas

   ================================ ===================================================
   Area                             Not reached
   ================================ ===================================================
   mtn_chol_root                    13 lines and 6 branches: the LUT padding function,
                                    the clamps of the root mantissas and the downward
                                    shift of the wide L_jj
   Saturation and clamp arms        mantissa and exponent clamps in mtn_cholesky,
                                    mtn_tri_stage, mtn_sinr_lane and mtn_gram_norm,
                                    18 lines and 11 branches, because no test drives
                                    values to those limits
   Default arms of state cases      mtn_cholesky and mtn_tri_stage, unreachable with
                                    the declared states
   mtn_ram_1r1w                     5 branches, the zero returned for a read past the
                                    last entry, in five parameter sets
   mtn_fifo                         3 branches, the clear, in three parameter sets
                                    whose instances are never cleared
   ================================ ===================================================
