=====================================
Matane-MIMO Synthesis Results
=====================================

1. Setup
========

The block is synthesized whole at the ASAP7 slow corner by ``make synth``,
which writes the netlist, the log and the timing and area reports to
build/syn/. The same script takes a unit's module name and then builds that
unit alone, with the same sources and constraints, into build/syn/<unit>/.
The settings are listed below.

.. table:: Synthesis settings

   ======================== =================================================
   Setting                  Value
   ======================== =================================================
   Standard cells           ASAP7 RVT, SS corner, NLDM (AO, INVBUF, OA, SEQ,
                            SIMPLE)
   Register files           fakeregfile_128x64 and fakeregfile_64x64
   Defines                  SYNTHESIS, MTN_RAM_MACROS
   Constraints              syn/mtn_mimo.sdc
   Clock                    clk_i, 2,083 ps (480 MHz), 50 ps uncertainty
   Port delays              60% of the period on every data input and output
   Reset                    rst_ni, false path
   Registers                kept at the polarity of the RTL
   ======================== =================================================

Slack is the synthesis estimate of the placed block, which counts wires,
the clock tree and port buffers. A positive slack meets the clock. The path
report in the same folder times the netlist before buffering, with ideal
clocks and wires by fan-out, and is far worse on wide nets that layout will
buffer, so it is not used here. The router's timing is the sign-off figure.

2. Whole Block
==============

The result of ``make synth`` is given below.

.. table:: mtn_mimo at 2,083 ps

   ======================== =================================================
   Figure                   Value
   ======================== =================================================
   Cells                    3,000,305
   Registers                492,793
   Area                     425,427 um^2
   Worst setup slack        -248 ps
   Worst path               u_dma.u_write_engine.u_w_fifo.read_ptr_q to
                            wr_w_o (output port)
   Worst register path      -56 ps, u_former.u_tri_stage.u_engine.partial_q to
                            u_former.u_tri_stage.u_engine.pair_q
   Worst input path         -0.1 ps, rd0_r_i to
                            u_dma.u_sample_engine.r_write_addr_q
   Clock met                no
   Run time                 16 minutes on 8 threads, 11.6 GB
   ======================== =================================================

The whole block misses the clock. The worst path leaves the W channel FIFO
of the DMA write engine through its read multiplexer to wr_w_o, which must
settle within 40% of the period.

3. Units
========

Each unit was also synthesized alone, to separate its own paths from those
of its neighbours. At a unit's ports the top-level port delays apply, so a
path from an input to a register keeps 40% of the period and a path from one
port to another cannot meet the clock. These paths lie inside the block in
the whole run. The table gives the whole-unit slack and, as the unit's own
figure, the worst path from register to register.

.. table:: Units at 2,083 ps

   ============= ========= ========= ========== ======== ======== =====================================
   Unit          Cells     Registers Area um^2  Slack    Reg-reg  Worst register path
   ============= ========= ========= ========== ======== ======== =====================================
   mtn_apply     979,099   184,360   139,449    12       12       u_filter_banks.coef_o to
                                                                  u_mac_array.real_real_q (multiply)
   mtn_former    888,308   127,025   120,241    -372     -187     u_tri_stage.scaled_q to
                                                                  u_tri_stage.energy_tree_q
   mtn_gram      635,238   83,973    80,178     -138     -120     pair_bank_q to g_pe.acc_q
   mtn_demapper  390,690   54,057    47,981     -501     -129     u_llr.level_q[2] to u_llr.level_q[3]
   mtn_cholesky  167,129   32,926    23,178     -52      -26      g_lane.opnd_a_q to g_lane.prod_ii_q
                                                                  (multiply)
   mtn_dma       45,466    14,124    15,794     -504     56       u_estimate_walker.burst_addr_q
   mtn_registers 19,509    6,913     3,468      -646     67       job_count_q
   mtn_scheduler 14,875    5,291     2,431      -500     633      state_q to u_job_geometry.remainder_q
   mtn_hbuf      564       2         6,689      120      none     no register-to-register path
   ============= ========= ========= ========== ======== ======== =====================================

4. Filter Application Trees
===========================

With full-width words at every level (34 to 39 bits), the 64-input complex
adder trees of the filter application missed the clock by 7 ps from level 1
to level 2. Each complex term is therefore split into a signed high part and
an unsigned low part of 16 bits, and each half is summed in a tree of its
own, so no level carries across more than 23 bits. The halves are joined in
one register behind each tap (16, 32 and 64 inputs), and z stays exact. The
split terms are not registered but enter the first tree level in pairs,
because the output credits of the unit cover no further stage at one RE per
cycle. The latency stays at 9, 11 and 14 cycles for N = 16, 32 and 64.

The unit's worst path is now the 16 x 16 multiply from the coefficient
select to the product register, with 12 ps to spare.

5. Arrays Built From Registers
==============================

The layout flow takes arrays of at most 4,096 bits as registers and needs
larger ones behind the RAM wrapper. The arrays below are larger and were
built from registers in this run.

.. table:: Arrays over 4,096 bits

   ============= =============================== ============= ==========
   Unit          Array                           Words x bits  Bits
   ============= =============================== ============= ==========
   mtn_former    u_gain_fifo.storage_q           16 x 619      9,904
   mtn_former    u_tri_stage.lt_q, since banked  16 x 576      9,216
   mtn_former    u_tri_stage.g_q, since banked   16 x 576      9,216
   mtn_gram      u_g_fifo.storage_q              8 x 1,194     9,552
   mtn_gram      u_a_fifo.storage_q              8 x 1,194     9,552
   ============= =============================== ============= ==========

6. Missed Figures
=================

The clock of 2,083 ps is the target. The figures below miss it, each with
its best value from these runs.

.. table:: Missed figures

   ================================ =========== ================================
   Path                             Best slack  Where
   ================================ =========== ================================
   W channel data to wr_w_o         -248 ps     mtn_dma, whole block
   energy tree of the scaled rows   -187 ps     mtn_former, unit run
   LLR level tree                   -129 ps     mtn_demapper, unit run
   Gram PE accumulator              -120 ps     mtn_gram, unit run
   triangular engine pair sums      -56 ps      mtn_former, whole block
   Cholesky lane product            -26 ps      mtn_cholesky, unit run
   read data to the sample engine   -0.1 ps     mtn_dma, whole block
   ================================ =========== ================================

Every one of these must be mended in the RTL. The clock is not relaxed.

7. Second Attempt
=================

After the whole-block run each failing path above was changed in the RTL
and the unit was synthesized alone again with the same script. The
whole block was not synthesized again, so its figure in section 2 predates
these changes. The results of the unit runs are below, as register to
register slack.

.. table:: Unit runs after the second attempt

   ============= ============================================== ========= ===========================================
   Unit          Change                                         Reg-reg   Worst register path now
   ============= ============================================== ========= ===========================================
   mtn_dma       every AXI output and the read data registered  38 ps     none failing, W data path gone
   mtn_former    wide adds split at bit 20, K row registered,   -138 ps   u_engine.rows_q to partial_q (multiply)
                 L and G stores banked
   mtn_demapper  last LLR tree level in two stages              -59 ps    u_llr.u_q to partial_low_q (multiply)
   mtn_cholesky  own operand registers for every multiplier     -49 ps    prod_qi_q to pair_q
   mtn_gram      accumulator split at bit 20                    -210 ps   prod_ii_q to pair_i_q (pair add)
   ============= ============================================== ========= ===========================================

The Gram array is worse than before its change. In the unit runs the paths
from and to the unit's ports miss by far, so synthesis relaxes the whole
clock and builds the remaining adders as ripple chains. The register figures
of the unit runs are therefore pessimistic, but none of the five units is
shown to meet the clock, and the block misses 2,083 ps after two attempts.
