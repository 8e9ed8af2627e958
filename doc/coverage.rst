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

The cover points of the test plan (Matane-MIMO Verification, section 10)
are covergroups of the top-level testbench. They are collected over every
test and seed of the top-level regression, and the target is every bin of
every point hit at least once.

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

The exclusion of dv/ applies to line coverage only. The covergroups of the
testbench are counted.

3. Running
==========

The data comes from the Verilator runs of ``make test``, so no test runs
twice for it. The unit testbenches of the Makefile's unit table (UNITS) are
built once, with line coverage, and each seed writes its data beside its
log (build/unit/chol/seed1.dat). The top-level testbench is built once,
with line coverage and the covergroups, and each test and seed of the
regression (TOP_TESTS) writes build/top/TEST.SEED.dat. ``make coverage``
reruns a unit seed or a top-level test only where its data is missing or
older than its build, and then runs dv/coverage/run.sh over the data of
the unit seeds and of COVERAGE_TOP_TESTS, which is TOP_TESTS unless it is
set. Every one of them must pass and leave its data, also a run that
misses only a measurement of TOP_KNOWN_MISSES. The reduced-size unit runs
carry no coverage.

In the CI run of 440c009 on a clean clone pinned to two cores, beside other
work on the machine, the test stage, which makes every run that the
figures are taken from, took 2,793 s, of which 1,346 s went to the
top-level build, and ``make coverage`` then took 26 s. It measured 5,837
of 5,912 lines (98.7%) and 8,443 of 9,000 branches (93.8%), and hit 155 of
155 bins, with irc_neumann left out as a known failure.

verilator_coverage merges the data into build/cov/merged.dat, writes
build/cov/merged.info and annotated sources in build/cov/annotated, and
the script prints the per-file and total line and branch figures to
build/cov/summary.txt. The data of the top-level runs alone is merged into
build/cov/top.dat, and dv/coverage/points.py prints the hit count of every
bin to build/cov/points.txt. It takes the names of the points from the
cover point table of the test plan.

The target fails when a run fails or writes no data, when the line or
branch total is below 90%, when a bin of the plan is not hit, when a point
of the plan has no data or the data has a point that the plan does not
name, and when a line of the data cannot be parsed. The unit builds are
compiled at -O1 where their runs are long (UNITS_O1 in the Makefile) and
at -O0 otherwise. The top-level build is compiled at -O1, except the files
that hold the testbench's tests, which Verilator inlines into one function
of about 500,000 lines and which are compiled at -O0
(dv/coverage/top_build.mk).

4. Line and Branch Results
==========================

The figures below come from ``make coverage`` in the CI run of commit
23d5e57, which ran the unit testbenches on seeds 1 and 2 and every run of
the top-level regression of that commit. Every run passed. The 90% target
applies to the totals. The branches of common fall below it because the
RAM wrapper's testbench builds it at 21 shapes, and the branches that read
past the last word stay unreached in each of them, because the wrapper's
assertions forbid such addresses. The exclusion of section 2 removed 171
lines and 96 branches, all of them in checks. The top module's branches are the direction multiplexers of the
downlink, which the downlink tests now take.

.. table:: Coverage by unit

   ============ ================= ================= ===========
   Folder       Lines             Branches          Above 90%
   ============ ================= ================= ===========
   apply        354/356     99.4% 133/135     98.5% yes
   cholesky     345/362     95.3% 152/160     95.0% yes
   common       56/59       94.9% 330/386     85.5% branches no
   demapper     675/678     99.6% 188/190     98.9% yes
   dma          424/427     99.3% 206/211     97.6% yes
   former       711/734     96.9% 243/258     94.2% yes
   gram         309/312     99.0% 123/125     98.4% yes
   monitor      204/205     99.5% 75/76       98.7% yes
   neumann      421/421    100.0% 119/119    100.0% yes
   normalizer   344/347     99.1% 102/106     96.2% yes
   registers    240/241     99.6% 99/100      99.0% yes
   scheduler    319/324     98.5% 139/143     97.2% yes
   top          13/13      100.0% 26/26      100.0% yes
   Total        4415/4479   98.6% 1935/2035   95.1% yes
   ============ ================= ================= ===========

Every folder but common is above 90%. The files below 90% are
mtn_ram_1r1w (78% of branches), mtn_layer_shift (70% of lines, 60% of
branches), mtn_x_rows (77% of branches), mtn_cmac (87% of lines, 79% of
branches), mtn_chol_root (88% of lines and branches) and mtn_g_store (88%
of branches). The areas below were
found in an earlier run of the same target. They were not read again
against the annotation of this run.

.. table:: Largest uncovered areas

   ================================ ===================================================
   Area                             Not reached
   ================================ ===================================================
   mtn_chol_root                    the LUT padding function, the clamps of the root
                                    mantissas and the downward shift of the wide L_jj
   Saturation and clamp arms        mantissa and exponent clamps in mtn_cholesky,
                                    mtn_tri_stage, mtn_sinr_lane and mtn_gram_norm,
                                    because no test drives values to those limits
   Default arms of state cases      mtn_cholesky and mtn_tri_stage, unreachable with
                                    the declared states
   mtn_ram_1r1w                     the zero returned for a read past the last entry,
                                    in several parameter sets
   mtn_fifo                         the clear, in parameter sets whose instances are
                                    never cleared
   ================================ ===================================================

The run took 65 minutes of wall time on a machine shared with other jobs.
The unit testbenches took 11 minutes, the top-level build 3 and the
top-level runs 51. The top-level runs used 4,175 s of simulation CPU time
in total, and the longest (use_case_2) 424 s, so on eight free cores the
top-level runs take about 9 minutes when the whole-slot tests start first.

The CI run of 682f980, which adds the covariance factor unit, the
whitening array and the top-level tests of interference-rejection
combining, measured 5,823 of 5,914 lines (98.5%) and 8,433 of 9,003
branches (93.7%). The covariance unit's lanes hold most of the new branch
points, of which 5,531 of 5,952 (93%) were taken. irc_neumann, which fails
its filter-ready bound, is left out of that run.

The CI run of 978d941 on eight cores, with the max-log demapper and the
tests of the review at the ports, measured 6,802 of 6,886 lines (98.8%)
and 10,154 of 10,721 branches (94.7%), and hit 155 of 155 bins, with every
top-level test of TOP_TESTS in the data.

5. Cover Point Results
======================

At 682f980 the plan has 32 points with 155 bins, the 8 points of
interference-rejection combining among them. Every IRC bin is hit. The bin
axi_backpressure.wr_b was not hit by any run of 682f980, which passed over
it through COVER_KNOWN_MISSING. The directed test write_resp_hold was
added after that run to hold B responses past the latency bound, and hit
the bin 9,159 times when run alone through dv/coverage/run.sh. The counts
below are those of the earlier run.

The hit counts below come from the same run, with the hits of
uplink_modes (seed 1) added. That test was written after the run, because
the run left one bin unhit (matched filter mode on the uplink at N = 16).
It was run alone through dv/coverage/run.sh in the same build flow and
passed, and its data was merged with verilator_coverage. With it, every
one of the 122 bins of the 24 points is hit. A later full ``make
coverage`` at d08cdb5, which includes uplink_modes, hit 122 of 122 bins
and measured 98.6% of lines and 97.0% of branches. Its counts per bin were
not copied into the table.

Note that the error points count R beats, and an error burst of the memory
answers every one of its beats with the error. The back-pressure points
count cycles.

.. table:: Hits per cover point

   ======================= ==================================================================
   Point                   Hits per bin
   ======================= ==================================================================
   direction               downlink 29, uplink 222
   inverse_mode            auto_mode 16, cholesky 205, matched 11, neumann 19
   antennas                n16 101, n32 93, n64 57
   direction_mode_antennas every bin hit, see the table below
   layer_count             m1 55, m2 27, m3 12, m4 34, m5 50, m6 2, m7 7, m8 19, m9 7, m10 4,
                           m11 7, m12 6, m13 3, m14 6, m15 4, m16 8
   group_size              s2 60, s3 8, s4 71, s5 15, s6 47, s7 6, s8 8, s9 5, s10 11, s11
                           12, s12 8
   layer_modulation        mixed 94, qam16 380, qam256 261, qam64 216, qpsk 246
   group_report            divergent 3,158, failed 4, fallback 559, retry 19
   llr_saturated           negative 211, positive 210
   channel_case            collinear 2, zero_column 4
   channel_direction       downlink 2, uplink 4
   singular_channel        collinear_x_downlink 1, collinear_x_uplink 1,
                           zero_column_x_downlink 1, zero_column_x_uplink 3
   error_port              rd0 56, rd1 50, wr 8
   error_kind              decerr 24, slverr 90
   bus_error               rd0_x_decerr 4, rd0_x_slverr 52, rd1_x_decerr 17, rd1_x_slverr 33,
                           wr_x_decerr 3, wr_x_slverr 5
   error_target            descriptor 2, estimates 48, outputs 8, samples 56
   abort_phase             descriptor 6, ending 2, inputs 9, no_job 2, outputs 14, queued 1,
                           responses 24
   abort_at_completion     aborted 12, completed 12
   deadline_expiry         queued 8, ran_on 2, running 2
   flush_queue             empty 2, full 1, partial 1
   flush_completions       free 3, full 1
   flush_both_full         full 1
   axi_backpressure        rd0_ar 2,934, rd0_r 29,058, rd1_ar 4,825, rd1_r 74,226, wr_aw
                           7,058, wr_b 3, wr_w 8,446
   axi_reorder             rd0 24,770, rd1 69,810, wr 5,429
   ======================= ==================================================================

The cross of direction, inverse mode and N is given below, in records
with status OK.

.. table:: Hits of direction_mode_antennas

   ======================= ======= ======= =======
   Direction and mode      n16     n32     n64
   ======================= ======= ======= =======
   uplink matched          1       2       3
   uplink neumann          3       5       4
   uplink cholesky         85      76      31
   uplink auto_mode        3       2       7
   downlink matched        1       2       2
   downlink neumann        2       2       3
   downlink cholesky       5       3       5
   downlink auto_mode      1       1       2
   ======================= ======= ======= =======
