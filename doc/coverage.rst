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
top-level tests smoke and random on seed 1, all of which passed, at the RTL
of this release. The other top-level tests are not part of the run. The
exclusion of section 2 removed 85 lines and 42 branches, all of them in
checks. The branches of the top module are the direction multiplexers of
the downlink, whose downlink arms the two top-level tests of the run do not
take.

.. table:: Coverage by unit

   ============ ================= ================= ===========
   Folder       Lines             Branches          Target met
   ============ ================= ================= ===========
   apply        347/347   100.0%  126/126   100.0%  yes
   cholesky     350/366    95.6%  149/156    95.5%  yes
   common       43/43     100.0%  198/208    95.2%  yes
   demapper     671/674    99.6%  184/186    98.9%  yes
   dma          470/474    99.2%  195/197    99.0%  yes
   former       778/799    97.4%  231/242    95.5%  yes
   gram         317/320    99.1%  125/127    98.4%  yes
   monitor      222/222   100.0%  79/79     100.0%  yes
   neumann      466/469    99.4%  137/139    98.6%  yes
   normalizer   342/343    99.7%  101/103    98.1%  yes
   registers    232/232   100.0%  95/95     100.0%  yes
   scheduler    311/315    98.7%  131/134    97.8%  yes
   top          13/13     100.0%  13/26      50.0%  no
   Total        4562/4617  98.8%  1764/1818  97.0%  yes
   ============ ================= ================= ===========

Every folder but the top meets the target. The files below 90% are
mtn_chol_root (88% of lines and branches), mtn_cmac (87% of lines, 78% of
branches), mtn_x_rows (76% of branches), mtn_neumann_gain (82% of
branches) and mtn_ram_1r1w (83% of branches). The largest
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
