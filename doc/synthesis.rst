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
   Port delays, block       60% of the period on every data input and output
   Port delays, unit run    5% of the period on every data input and output
   Reset                    rst_ni, false path
   Registers                kept at the polarity of the RTL
   ======================== =================================================

Slack is the synthesis estimate of the placed block, which counts wires,
the clock tree and port buffers. A positive slack meets the clock. The path
report in the same folder times the netlist before buffering, with ideal
clocks and wires by fan-out, and is far worse on wide nets that layout will
buffer, so it is not used here. The router's timing is the sign-off figure.

A unit synthesized alone has registers of its neighbours at its ports. The
constraints therefore give its ports the delay of one register (5% of the
period), as a register wrapper would. With the block's 60% at the ports of
a unit, paths from port to port could not meet the clock, synthesis relaxed
the whole clock and built ripple adders, and the register paths of the unit
runs were far worse than in the block. A unit run times the unit's own
register paths. Paths that cross units are timed only by the whole block.

2. Whole Block
==============

The results of ``make synth`` are given below, for the design before the
changes of section 5, part way through them and after them.

.. table:: mtn_mimo at 2,083 ps by run

   ======= ========= ========= ============ ======= =====================
   Commit  Cells     Registers Area um^2    Slack   Run time and memory
   ======= ========= ========= ============ ======= =====================
   69a16e5 3,051,739 505,446   431,291      -87 ps  20 minutes, 11.7 GB
   56f2013 3,078,490 496,643   435,812      -103 ps 18 minutes, 12.0 GB
   2905fa7 3,057,781 502,787   435,465      -85 ps  24 minutes, 11.3 GB
   ======= ========= ========= ============ ======= =====================

The worst paths of the last run, at 2905fa7, are listed below.

.. table:: Worst paths at 2905fa7

   ================ ======== ====================================================
   Kind             Slack    Path
   ================ ======== ====================================================
   Output           -85 ps   u_registers.sel_q to prdata_o
   Register         -75 ps   u_former.u_tri_stage.u_engine.coef_q to partial_q
   Input            125 ps   psel_i to u_registers.template_read_q
   ================ ======== ====================================================

The estimate reports the four worst paths of each kind. In every run the
output paths that fail are the APB read data of the register file
(prdata_o, -84 to -103 ps), which is decoded from sel_q without a register
and must settle within 40% of the period. The register paths that fail
are the pair sums of the triangular engine of the former in the runs at
69a16e5 (-28 to -59 ps) and 2905fa7 (-45 to -75 ps). In the run at 56f2013
they were the products of the Gram array (-20 to -46 ps), where each
operand register reached its multipliers through a fan-out tree of about
500 ps. The Gram operands were then copied 16 times (section 5), and no
Gram path is among the worst at 2905fa7. No input path fails.

Synthesis spends the slack of every path on area until the path just
meets the clock within its own module, for example by building ripple
adders. Register paths therefore land within a few tens of picoseconds of
zero in the whole block, and which unit shows the worst of them changes
from run to run.

3. Units
========

Each unit was also synthesized alone with the port delays of section 1,
at the commits named in the table. The table gives the unit's slack by the
estimate and its worst register path.

.. table:: Units at 2,083 ps

   ============= ======= ========= ========= ========== ======== ==========================================
   Unit          Commit  Cells     Registers Area um^2  Slack    Worst register path
   ============= ======= ========= ========= ========== ======== ==========================================
   mtn_apply     69a16e5 973,975   184,360   138,984    7        u_filter_banks.coef_o to
                                                                 u_mac_array.real_real_q (multiply)
   mtn_former    69a16e5 882,510   128,057   120,474    13       u_product_stage.y_q to partial_q
                                                                 (multiply)
   mtn_gram      2905fa7 540,209   74,994    79,173     -3       beat_q to g_pe.prod_ii_q (multiply)
   mtn_demapper  9931161 382,845   59,468    48,470     -209     RE pipeline behind the advance enable
   mtn_cholesky  938e6fb 171,587   35,148    24,010     28       g_lane.acc_q to acc_q (column sum)
   mtn_dma       69a16e5 47,289    14,738    15,945     9        u_sample_walker.burst_addr_q to
                                                                 burst_addr_q
   mtn_registers 69a16e5 18,927    6,913     3,441      35       error_count_q to error_count_q
   mtn_scheduler 69a16e5 14,927    5,294     2,435      148      state_q to failures_q
   ============= ======= ========= ========= ========== ======== ==========================================

The demapper builds its SINR lanes and reciprocal units apart and is then
timed again as a whole, with wires but without buffers on nets of 16 or
more register pins. Its RE pipeline stalls on one enable (advance) that
reaches every register of the 16 LLR units, so that timing misses by
209 ps on whichever of those registers it meets last. Layout buffers that
net. Within its modules the demapper meets the clock with 12 ps to spare
(u_sinr.u_gain_sums.num_q to llr_high_q, a multiply), and the whole block
does not show the miss.

4. Memories
===========

Arrays of more than 4,096 bits sit behind the RAM wrapper, which builds
them from register-file macros under MTN_RAM_MACROS, apart from the two
arrays of the second table below. Each RAM has one write port and one read
port on the block clock, and a read returns its word one cycle later. The
RAMs are listed below with the macros that the wrapper builds.

.. table:: RAMs and their macros

   ========================================= ============ ==================== ====== ===============================
   Instance                                  Words x bits Macro                Macros Use
   ========================================= ============ ==================== ====== ===============================
   u_hbuf.u_ram                              384 x 512    fakeregfile_128x64   24     H rows, written by the Gram
                                                                                      array, read by the former
   u_dma.u_sample_engine.u_rob_ram           256 x 512    fakeregfile_128x64   16     sample reorder buffer
   u_dma.u_estimate_engine.u_rob_ram         128 x 512    fakeregfile_128x64   8      estimate reorder buffer
   u_dma.u_write_engine.u_stage_ram          64 x 576     fakeregfile_64x64    9      write data and strobes
   u_former.u_g_store.u_ram                  64 x 584     fakeregfile_64x64    10     G rows of the former
   u_gram.u_a_queue.u_ram                    64 x 1,212   fakeregfile_64x64    19     rows for the Cholesky array
   u_gram.u_g_queue.u_ram                    64 x 1,212   fakeregfile_64x64    19     rows for the former
   ========================================= ============ ==================== ====== ===============================

The two Gram queues hold at most nine rows each, one per credit, but the
macros are 64 words deep. The read register of the macro is the head of
the queue, and the rounded rows are written without a register of their
own, so the queues keep the Gram drain at 22 cycles and one row per cycle.
The Cholesky array reads only the a field of its rows and the former only
the g field, so synthesis removes the unread macros and 10 of the 19 remain
in each queue.

The arrays below stay in registers.

.. table:: Arrays in registers over 4,096 bits

   ============================== ================= ========== ==============================================
   Array                          Words x bits      Bits       Reason
   ============================== ================= ========== ==============================================
   u_apply.u_filter_banks.coef_q  3 x 1,024 x 32    98,304     the application reads 256 coefficients a cycle
   u_former.u_gain_fifo.storage_q 16 x 637          10,192     not yet moved behind the RAM wrapper
   ============================== ================= ========== ==============================================

5. Timing Changes
=================

The changes below were made to the units of the Gram array, the Cholesky
array and the demapper. None changes a result bit. The latencies of the
Gram drain (22 cycles), the Cholesky array (392 cycles idle, 485 cycles
with back-to-back input) and the demapper (commit after 18 cycles, RE to
LLR stage output in 13 cycles) are unchanged in the unit testbenches.

.. table:: Changes for the clock

   ============= =================================================================
   Unit          Change
   ============= =================================================================
   mtn_gram      output rows held in RAM queues, nine credits per port for one
                 row per cycle, one operand copy per PE diagonal (16 in place of
                 4)
   mtn_cholesky  pair sums formed as a carry select at bit 19, column to scale
                 picked a cycle ahead of the multipliers
   mtn_demapper  LLR factor and grid scale constant picked a stage ahead of their
                 multipliers, LLR shift picked a stage ahead of its shifters,
                 mantissa copies of the two parts kept apart, next group start
                 formed ahead of the last RE of a group
   ============= =================================================================

The Gram accumulator keeps its split at bit 20. The low half adds in the
pair stage and hands its carry to the high half one cycle later, and every
product has its own stage.

6. Missed Figures
=================

The clock of 2,083 ps is the target and is not relaxed. The paths below
miss it in the last whole-block run, at 2905fa7, or in a unit run since.

.. table:: Missed figures

   ================================ ========= ============== ======================================
   Path                             Slack     Unit           Run
   ================================ ========= ============== ======================================
   APB read data to prdata_o        -85 ps    mtn_registers  whole block, 2905fa7
   triangular engine pair sums      -75 ps    mtn_former     whole block, 2905fa7
   Gram operands to the products    -3 ps     mtn_gram       unit, 2905fa7
   RE pipeline behind advance       -209 ps   mtn_demapper   unit, 9931161, nets left unbuffered
   ================================ ========= ============== ======================================

The read data of the register file is decoded after its last register
and must be registered before prdata_o to meet the port budget. The gain
FIFO of the former (10,192 bits) must move behind the RAM wrapper before
layout.
