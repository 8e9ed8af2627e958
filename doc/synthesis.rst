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
   Register files           fakeregfile_64x64
   Hierarchy                each unit a module of its own, built in place
   Threads                  1 for the whole block, to fit 24 GB, and
                            PNR_CORES for a unit run of ``make pnr``
   Defines                  SYNTHESIS, MTN_RAM_MACROS
   Constraints              syn/mtn_mimo.sdc
   Clock                    clk_i, 2,083 ps (480 MHz), 50 ps uncertainty
   Port delays, block       60% of the period on every data input and output
   Port delays, unit run    5% of the period on every data input and output
   Reset                    rst_ni, port delays, false path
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

Every output port of the block is driven straight by a register, with no
gate after it. The AXI payload fields other than the ID, address, length
and W word are constants. PRDATA and PSLVERR are formed in the APB wait
state and leave registers together with PREADY (Matane-MIMO Interface,
section 5). Note that the ASAP7 registers with an asynchronous reset have
only an inverted output, so synthesis places one inverter between such a
register and its port. In a run of the register unit alone at 20df252,
with the layout constraints (10% port delay), the worst of these output
paths arrives 215 ps after the clock.

The inputs reach registers through no more than their own handshake logic.
The AXI payloads, RRESP and BRESP are registered as they are taken. ARREADY
and AWREADY only move the address register and its skid entry, RVALID and
BVALID are counted from their registered handshakes, and WREADY loads the W
register and pops the four-entry FIFO behind it. PADDR is decoded into
registers in the setup phase, and PSEL and PENABLE qualify the phase
enables and the write strobe. PWDATA is written into the addressed register
under that strobe, and for IRQ_STATUS and IRQ_ENABLE also passes the
nine-bit interrupt mask into the irq_o register.

2. Whole Block
==============

The results of ``make synth`` are given below. The runs at 69a16e5 to
2905fa7 hold the Cholesky path only, before and during the changes of
section 5. The runs at df6a4c8 and c16f062 hold every unit, with the
conditioning monitor, the Neumann unit, the normalizer and the downlink
filter application, before and after the second round of changes. The run
at 9faea0e holds the timing changes of the third round (section 5), the
split Neumann unit and the smaller monitor output FIFO. The run at e50cf1d
builds every RAM from 64-word register files (section 4), and is the first to keep each unit as a module of its
own, which the equivalence check of section 8 and the gate-level run of
section 9 take unit by unit. The runs before it are flat. The run at
39a7729 adds the two units of interference-rejection combining.

.. table:: mtn_mimo at 2,083 ps by run

   ======= ========= ========= ============ ======= =====================
   Commit  Cells     Registers Area um^2    Slack   Run time and memory
   ======= ========= ========= ============ ======= =====================
   69a16e5 3,051,739 505,446   431,291      -87 ps  20 minutes, 11.7 GB
   56f2013 3,078,490 496,643   435,812      -103 ps 18 minutes, 12.0 GB
   2905fa7 3,057,781 502,787   435,465      -85 ps  24 minutes, 11.3 GB
   df6a4c8 4,639,692 687,378   636,250      -113 ps 30 minutes, 16.8 GB
   c16f062 4,406,138 611,288   609,145      -9 ps   24 minutes, 15 GB
   9faea0e 4,402,841 615,720   609,546      1 ps    30 minutes, 14.9 GB
   e50cf1d 4,403,869 619,192   621,816      -24 ps  19 minutes, 22.8 GB
   2a09c8b 4,418,716 619,280   623,358      61 ps   8 minutes, 16.9 GB
   39a7729 6,753,755 942,689   976,272      38 ps   15 minutes, 24.0 GB
   a283063 6,817,289 942,805   980,408      6 ps    24 minutes, 22.7 GB
   44f2a0b 7,673,801 1,033,189 1,098,332    12 ps   27 minutes, 21.5 GB
   054b1af 7,561,207 1,033,189 1,088,386    6 ps    26 minutes, 21.5 GB
   ======= ========= ========= ============ ======= =====================

The run at 39a7729 adds interference-rejection combining, with the
covariance factor unit and the whitening array kept as modules of their
own like the other units. It ran alone on the machine with four threads
and meets the clock with 38 ps to spare by the estimate of the layout. Its
peak memory of 24.0 GB is the whole memory of the machine. The first
attempt, at 4d2d141 with eight threads and the two new units flattened
into the top, was stopped by the operating system at 24.4 GB after seven
minutes. A larger block will not fit this machine. The worst paths of the
run at 39a7729 are listed below.

.. table:: Worst paths at 39a7729

   ================ ======== ==========================================================
   Kind             Slack    Path
   ================ ======== ==========================================================
   Register         38 ps    u_whiten/u_cells.b_q to rq_q (multiply)
   Register         40 ps    u_apply/u_filter_banks.coef_o to u_mac_array.real_imag_q
                             (multiply)
   Output           75 ps    u_dma/u_sample_engine.arvalid_port_q to rd0_arvalid_o
   Input            175 ps   wr_wready_i to u_dma/u_write_engine.u_w_fifo.count_q
   ================ ======== ==========================================================

By that estimate every path of the block meets the clock, the split add of
the covariance unit at 7db5c96 included, which no unit run had measured.

The run at a283063 holds the RTL of interference-rejection combining after
the layout changes of section 7.4, which give the DMA two-entry register
queues for its write inputs and register the job-context fields that the
Gram array and the former multiply by. It meets the clock with 6 ps to
spare, under the margin of 20 ps aimed at. A first run at that commit on
four threads was stopped by the operating system at 24.3 GB after ten
minutes, and the run of the table took two threads. Its worst paths are listed below. The worst lies in the
Neumann unit, whose RTL is that of release 1.0 and whose path had 40 ps at
39a7729, so the loss comes from how synthesis spent the slack of the
changed block rather than from a change of that path.

.. table:: Worst paths at a283063

   ================ ======== ==========================================================
   Kind             Slack    Path
   ================ ======== ==========================================================
   Register         6 ps     u_neumann/u_operands.square_u_q to u_array.product_rr_q
                             (multiply)
   Register         11 ps    u_covariance/g_lane[21].u_lane.conjugate_q to
                             high_pair_q (multiply)
   Output           71 ps    u_dma/u_sample_engine.arvalid_port_q to rd0_arvalid_o
   Input            166 ps   psel_i to u_registers/u_template_bank.staging_q
   ================ ======== ==========================================================

The run at 44f2a0b holds the RTL after the review at the ports (Design
Review, section 9), with the widened covariance factor unit, the paired
schedule of the whitening array, the max-log demapper and the 256-beat
reorder buffer of read master 1. It ran alone on the machine with one
thread, which ``make synth`` now takes, and meets the clock with 12 ps to spare by the
estimate of the layout, under the margin of 20 ps aimed at, on the term
sums of a covariance lane (u_covariance/g_lane[12].u_lane.pair_q to
term_q). A first run at that commit with two threads was stopped by the
operating system at 24.3 GB after 22 minutes, in technology mapping. Its
netlist is proved module by module in section 8.3.

The run at 054b1af holds the RTL of release 1.1, which differs from
44f2a0b only in the VERSION value. It meets the clock with 6 ps to spare,
under the margin of 20 ps aimed at, on the product of a filter
coefficient in the filter application (u_apply/u_filter_banks.coef_o to
u_mac_array.imag_imag_q). Every module of its netlist differs from the
netlist of 44f2a0b, the units whose RTL is the same included, and it has
112,594 cells fewer with the same registers.

The run at 2a09c8b holds the RTL of release 1.0. Every APB access
takes one wait state, so prdata_o, pslverr_o and pready_o leave registers
with no logic after them, as does every other output of the block (section
5). It ran alone on the machine and meets the clock with 61 ps to spare by
the estimate of the layout, above the margin of 20 ps aimed at for every
path. Its worst paths are listed below.

.. table:: Worst paths at 2a09c8b

   ================ ======== ==========================================================
   Kind             Slack    Path
   ================ ======== ==========================================================
   Register         61 ps    u_cholesky/owner_q to g_lane[3].acc_q
   Register         65 ps    u_former/u_tri_stage.u_x_rows.x_q to noise_scaled_q
   Output           166 ps   u_dma/u_estimate_engine.ar_q to rd1_ar_o
   Input            205 ps   psel_i to u_registers/u_template_bank.live_q
   ================ ======== ==========================================================

The worst paths of the run at e50cf1d are listed below. It
misses the clock by 24 ps on the APB read data, which the flat run at
9faea0e met by 1 ps, and which now ends at the port of the kept
mtn_registers module. Its first cell is template_read_q, a register with an
asynchronous reset and an inverted output (132 ps from the clock), followed
by four gates to the port. That register needs no reset, because
template_sel_q, which is reset, masks it, so a register without reset is
the intended mend. A further whole-block run to measure it did not fit the
machine: a run with mtn_registers flattened into the top was stopped by
the operating system at 23.5 GB. The APB wait state of release 1.0
removed the path instead, because PRDATA now leaves a register of its own
(section 1). The area is 12,270 um^2 above the flat run at
9faea0e, which also differs in its register files. The share of each
change was not measured.

.. table:: Worst paths at e50cf1d

   ================ ======== ==========================================================
   Kind             Slack    Path
   ================ ======== ==========================================================
   Output           -24 ps   u_registers/template_read_q to prdata_o
   Register         11 ps    u_apply/u_filter_banks.coef_o to u_mac_array.real_real_q
                             (multiply)
   Register         46 ps    u_former/u_tri_stage.u_engine.u_cmac.b_im_q to
                             partial_q (multiply)
   Input            98 ps    rd1_rvalid_i to u_dma/u_estimate_engine.beats_due_q
   ================ ======== ==========================================================

The worst paths of the flat run at 9faea0e are listed below for comparison.

.. table:: Worst paths at 9faea0e (flat)

   ================ ======== ==========================================================
   Kind             Slack    Path
   ================ ======== ==========================================================
   Register         1 ps     u_neumann.u_series.y2_y_q to u_array.product_qr_q
                             (multiply)
   Register         53 ps    u_neumann.u_operands.u_gain_q to u_array.product_qr_q
                             (multiply)
   Output           1 ps     u_registers.template_read_q to prdata_o
   Input            160 ps   paddr_i to u_registers.template_read_q
   ================ ======== ==========================================================

The paths that missed at c16f062 (normalizer scale product, Neumann operand
select, rd0_rready_o and the former's product multiply) are no longer among
the worst paths of the report. Every AXI valid and ready output is driven
by a register of its own (section 5). The margin of 20 ps that was aimed at
is not reached on the Neumann series operand y2_y_q, which feeds the 16
lanes of the product array, nor on prdata_o. Two earlier whole-block
runs, one at 0cccc28 and one at cc10cbd with most of the third round,
were stopped by the operating system for lack of memory while other runs
shared the machine, so this is the only whole-block result of the third
round.

The run at df6a4c8 missed by 113 ps on the APB read data, which was
decoded from sel_q after its last register. Reads are now completed in the
setup phase and prdata_o is driven from registers (Matane-MIMO Interface,
section 5), which removed every failing output path of the register file.
Its worst register path was the operand select of the Neumann array
(+18 ps), which is now copied once per term. The operand registers of the
complex multiply block of the former carry a keep attribute, because
synthesis had merged the 16 per-lane copies into one register whose
fan-out cost about 230 ps.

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

   ============== ======= ========= ========= ========== ======== ==========================================
   Unit           Commit  Cells     Registers Area um^2  Slack    Worst register path
   ============== ======= ========= ========= ========== ======== ==========================================
   mtn_apply      69a16e5 973,975   184,360   138,984    7        u_filter_banks.coef_o to
                                                                  u_mac_array.real_real_q (multiply)
   mtn_former     69a16e5 882,510   128,057   120,474    13       u_product_stage.y_q to partial_q
                                                                  (multiply)
   mtn_gram       2905fa7 540,209   74,994    79,173     -3       beat_q to g_pe.prod_ii_q (multiply)
   mtn_demapper   9931161 382,845   59,468    48,470     -209     RE pipeline behind the advance enable
   mtn_cholesky   938e6fb 171,587   35,148    24,010     28       g_lane.acc_q to acc_q (column sum)
   mtn_neumann    4cc26ca 1,084,984 98,205    141,074    22       u_series.y2_y_q to
                                                                  u_array.product_rq_q (operand and
                                                                  multiply)
   mtn_dma        69a16e5 47,289    14,738    15,945     9        u_sample_walker.burst_addr_q to
                                                                  burst_addr_q
   mtn_registers  69a16e5 18,927    6,913     3,441      35       error_count_q to error_count_q
   mtn_scheduler  69a16e5 14,927    5,294     2,435      148      state_q to failures_q
   mtn_whiten     cfafd78 1,106,213 149,472   148,343    8        u_cells.b_q to rr_q (multiply)
   mtn_covariance f489256 1,251,537 165,139   n/a        25       an 18 x 18 multiply of one lane
   ============== ======= ========= ========= ========== ======== ==========================================

The two units of interference-rejection combining were synthesized alone
at 64 antennas with the layout constraints (syn/layout.sdc) rather than
the port delays of section 1. The first run of mtn_covariance, at
2863a73, missed by 44 ps on the add of its split partial products and on
an operand that synthesis merged across lanes. Both were pipelined, and
f489256 met the clock. A further wide add was split in 7db5c96, which has
not been synthesized. Its area was not recorded.

After the paired schedule of the whitening array, mtn_whiten was
synthesized alone again at 16 antennas, the size of its layout, at
2b8349e (make build/pnr/mtn_whiten/synth.done). It has 1,100,440 cells,
131,104 registers and 144,022 um^2, and meets 2,083 ps by 14 ps by the
estimate, with its worst register path from u_cells.a_q to qr_q (multiply).

The demapper figure above is from a timing of the unit without buffers on
nets of 16 or more register pins, in which its single RE stall enable
(advance) reached every register of the 16 LLR units. The enable is now
copied 19 times, one copy per LLR unit and packer stage, and a unit run of
the demapper after that change gave -30 ps on a reciprocal path of the
SINR lanes. Neither miss appears in the whole-block runs of section 2.

The Neumann operand select missed by 5 ps in the whole block at c16f062,
when one select register per term drove all 16 lanes through the layer
mask. Three unit runs followed, which are listed below. The whole block was
not run again, and no unit run of the Neumann unit before the change was
completed for comparison.

.. table:: Unit runs of mtn_neumann after the operand select change

   ======= ============================================== ======== ==============================
   Commit  Operand selects                                Slack    Worst register path
   ======= ============================================== ======== ==============================
   53ab6d1 v per term and lane with the mask folded in,   41 ps    u_operands.u_gain_q to
           u per term and group of four lanes                      u_array.product_qq_q
   3240493 as 53ab6d1, with the control registers folded  3 ps     u_operands.u_gain_q to
           and the per-layer erasure                               u_array.product_rq_q
   4cc26ca v and u per term and lane                      22 ps    u_series.y2_y_q to
                                                                   u_array.product_rq_q
   ======= ============================================== ======== ==============================

At 3240493 the output of a u select shared by four lanes drove 64
multiplier pins. With a u select per lane, every multiplier input is an
AND-OR of two registers and the select is no longer on the worst path. The
run at 4cc26ca took 14 minutes of processor time and 4.0 GB.

The changes of the second round in section 5 were checked by the unit runs
below. Because synthesis spends any slack on area, a unit run at the
uncertainty of section 1 lands within a few picoseconds of zero whatever
the depth of its paths. Runs were therefore also made with 70 ps of
uncertainty, 20 ps over section 1, so that a met clock there leaves at
least 20 ps of margin. The DMA runs give the AXI ports of the unit the
block's delays of 60% of the period and its other ports the 5% of a unit
run.

.. table:: Unit runs of the second round

   ============== ======= =========== ======= ========= ========= ======= =========================================
   Unit           Commit  Uncertainty Cells   Registers Area um^2 Slack   Worst path
   ============== ======= =========== ======= ========= ========= ======= =========================================
   mtn_normalizer 0cccc28 50 ps       87,920  12,177    10,829    1 ps    u_samples.mant2_q to part_low3_q
   mtn_normalizer 0e7cb9d 50 ps       89,050  12,432    10,960    6 ps    u_samples.mant2_q to part_low3_q
   mtn_normalizer 0cccc28 70 ps       87,692  12,177    10,819    8 ps    u_samples.mant2_q to part_low3_q
   mtn_normalizer 0e7cb9d 70 ps       89,913  12,432    11,013    2 ps    u_samples.mant2_q to part_low3_q
   mtn_dma        0cccc28 70 ps       45,375  14,515    15,790    3 ps    rd1_arready_i to
                                                                          u_estimate_engine.slot_beats_q
   mtn_dma        c06185b 70 ps       46,486  14,522    15,823    1 ps    u_sample_walker.walk_q to walk_q
   mtn_gram       5d8930d 70 ps       529,147 74,930    77,957    12 ps   beat_q to g_pe.prod_qq_q (multiply)
   mtn_former     6e0de7b 70 ps       980,645 121,199   130,102   6 ps    u_tri_stage.u_engine.u_cmac.b_im_q to
                                                                          partial_q (multiply)
   ============== ======= =========== ======= ========= ========= ======= =========================================

Every unit run of the table meets the clock, the runs before the changes
included, and none of them reproduces the misses of the whole block in
section 2. The worst AXI output of the DMA run at c06185b (wr_aw_o) has
123 ps to spare at 70 ps, and its worst AXI input (rd0_arready_i) 11 ps.
In the former run the complex multiply of the product stage is no longer
among the four worst register paths. Whether the normalizer, read ready
and product stage paths have gained their margin in the block is known
only from the next whole-block run.

4. Memories
===========

Arrays of more than 4,096 bits sit behind the RAM wrapper, which builds
them from register-file macros under MTN_RAM_MACROS, apart from the arrays
of the second table below. Each RAM has one write port and one read port on
the block clock, and a read returns its word one cycle later. A RAM
shallower than a macro uses the low words of one row of macros, and a
deeper one takes rows of macros behind a registered row select. Every macro
is the 64-word register file. The kit's 128-word file has its M4 power bars
within 48 nm of its signal pins, where the router left spacing faults at
every pin edge (section 7.3). The RAMs of the run at e50cf1d are listed
below with the macros that the wrapper builds.

.. table:: RAMs and their macros

   ========================================= ============ ==================== ====== ===============================
   Instance                                  Words x bits Macro                Macros Use
   ========================================= ============ ==================== ====== ===============================
   u_hbuf.u_ram                              384 x 512    fakeregfile_64x64    48     H rows, written by the Gram
                                                                                      array, read by the former
   u_dma.u_sample_engine.u_rob_ram           256 x 512    fakeregfile_64x64    32     sample reorder buffer
   u_dma.u_estimate_engine.u_rob_ram         128 x 512    fakeregfile_64x64    16     estimate reorder buffer
   u_dma.u_write_engine.u_stage_ram          64 x 576     fakeregfile_64x64    9      write data and strobes
   u_gram.u_a_queue.u_ram                    64 x 1,212   fakeregfile_64x64    10     rows for the monitor (a field)
   u_gram.u_g_queue.u_ram                    64 x 1,212   fakeregfile_64x64    10     rows for the monitor (g field)
   u_monitor.u_rows                          32 x 636     fakeregfile_64x64    10     A rows held for the decision
   u_neumann.u_a_rows                        32 x 576     fakeregfile_64x64    9      A rows of two groups
   u_neumann.u_queue.u_rows                  32 x 1,228   fakeregfile_64x64    20     inverse rows for the former
   u_former.u_g_store.u_ram                  64 x 584     fakeregfile_64x64    10     G rows of Cholesky groups
   u_former.u_group_slots.u_k_store          64 x 576     fakeregfile_64x64    9      gain rows of two groups
   ========================================= ============ ==================== ====== ===============================

The estimate reorder buffer now has 256 words in 32 macros, as the sample
reorder buffer has, so the DMA holds 73 macros. Every result in this
document that includes the DMA was obtained with 128 words and 57 macros,
and neither the unit nor the block has been synthesized, laid out or
checked for equivalence since.

The Gram queues hold at most nine rows each, one per credit, but the macros
are 64 words deep, and only the field that its reader uses is kept, so
synthesis removes the unread half of each queue's macros.

The LEF and Liberty views of the register file state neither a hold of the
read data nor the result of a read of the word written in the same cycle.
The wrapper therefore gives its users only what both mappings give, which
is listed below. The register mapping holds its output while no read is
enabled and returns the old word on a collision, but no user may rely on
either.

.. table:: Read rules of the RAM wrapper

   ================================== ======================== ===========================
   Case                               read_data_o              Check in simulation
   ================================== ======================== ===========================
   cycle after read_en_i              word at read_addr_i      compared by the testbenches
   later cycle without read_en_i      undefined                X from the register-file
                                                               model
   read and write of one word in one  not allowed              assertion ram_no_collision
   cycle                                                       in the wrapper
   ================================== ======================== ===========================

A user that needs a word for more than one cycle must keep it in its own
register or read it again. The Gram queues read the head row again in
every cycle that it waits, and the head's word is not written until the row
leaves, so a queue holds one row fewer than its depth. The other users take
the read word in the cycle after the read.

The arrays below stay in registers.

.. table:: Arrays in registers over 4,096 bits

   ============================== ================= ========== ==============================================
   Array                          Words x bits      Bits       Reason
   ============================== ================= ========== ==============================================
   u_apply.u_filter_banks.coef_q  3 x 1,024 x 32    98,304     the application reads 256 coefficients a cycle
   u_former Y slots               2 x 16 x 576      18,432     the product stage reads eight rows a cycle
   u_former L and T rows          16 x 576          9,216      the triangular engine reads four T rows and an
                                                               L row a cycle
   u_neumann G and F operands     2 x 16 x 576      18,432     the product array reads every row a cycle
   ============================== ================= ========== ==============================================

The output FIFO of the monitor (u_monitor.u_out) holds only the fields that
the Cholesky array and the Neumann unit read, without the G field of the
Gram row, which the monitor never fills. Its four rows of 637 bits (2,548)
stay in registers at full rate.

5. Timing Changes
=================

The changes below were made to the units for the clock. None changes a
result bit. Only the APB wait state adds a cycle, to each register access.
The latencies of the Gram drain (22 cycles), the Cholesky array (392
cycles idle, 485 cycles with back-to-back input) and the demapper (commit
after 18 cycles, RE to LLR stage output in 13 cycles) are unchanged in the
unit testbenches.

.. table:: Changes for the clock

   ============== =================================================================
   Unit           Change
   ============== =================================================================
   mtn_gram       output rows held in RAM queues, nine credits per port for one
                  row per cycle, one operand copy per PE diagonal (16 in place of
                  4), products loaded on every edge without an enable
   mtn_cholesky   pair sums formed as a carry select at bit 19, column to scale
                  picked a cycle ahead of the multipliers
   mtn_demapper   LLR factor and grid scale constant picked a stage ahead of their
                  multipliers, LLR shift picked a stage ahead of its shifters,
                  mantissa copies of the two parts kept apart, next group start
                  formed ahead of the last RE of a group
   mtn_normalizer beta mantissa copied once per lane ahead of the scale products
                  (16 copies in place of one)
   mtn_former     H row operands of the product stage copied once per layer (8
                  copies in place of one)
   mtn_dma        ARVALID, RREADY, AWVALID, WVALID and BREADY driven by flops
                  that drive only the port, a skid entry behind the AR and AW
                  registers so that ARREADY and AWREADY reach no admission
                  logic, R beats and B responses counted off from registers
   mtn_registers  irq_o driven by a flop, loaded from the next IRQ_STATUS and
                  IRQ_ENABLE, and PREADY by a flop that drives only the port,
                  PRDATA and PSLVERR registered in one APB wait state
   ============== =================================================================

The Gram accumulator keeps its split at bit 20. The low half adds in the
pair stage and hands its carry to the high half one cycle later, and every
product has its own stage.

6. Missed Figures
=================

The clock of 2,083 ps is the target and is not relaxed. The whole block
meets it by the estimate of the run at 9faea0e. The paths below meet it
with less than the 20 ps of margin that was aimed at.

.. table:: Paths below 20 ps of margin

   ================================ ========= ============== ======================================
   Path                             Slack     Unit           Run
   ================================ ========= ============== ======================================
   series operand y2 to products    1 ps      mtn_neumann    whole block, 9faea0e
   template read data to prdata_o   1 ps      mtn_registers  whole block, 9faea0e
   ================================ ========= ============== ======================================

The layout of the units is given in section 7.

7. Layout
=========

7.1 Flow
--------

Each unit instance of mtn_mimo is laid out as a block of its own by
``make pnr``, smallest first, because the whole block of 4.4 million cells
does not fit a layout run on the machines of the project. The top level
holds only the wiring between units and is timed by the whole-block
synthesis of section 2. A unit is first synthesized alone with the layout
constraints, and the layout then starts at floorplan from that netlist with
the OpenROAD flow's scripts for ASAP7 (syn/config.mk and syn/layout.sdc).
The settings are listed below.

.. table:: Layout settings

   ======================== =================================================
   Setting                  Value
   ======================== =================================================
   Corners                  WC (SS, 0.63 V, 100 C) for setup, BC (FF,
                            0.77 V, 25 C) for hold
   Libraries                ASAP7 RVT NLDM of each corner, with the
                            register files of the platform
   Clock                    clk_i, 2,083 ps at both corners
   Clock uncertainty        50 ps for setup, none for hold
   Port delays              at most 10% of the period, at least 50 ps, on
                            every input but the clock and every output,
                            from the clock at a register of the unit
   Reset                    rst_ni, false path up to CTS, then recovery and
                            removal timed
   Core utilization         50%, with the exceptions of section 7.3
   Macro halo               2 um
   Hold repair margin       10 ps
   Hold repair buffers      at most 20% of the cells
   Slew and capacitance     repaired again after the last hold repair of
                            global routing (syn/slew_repair.tcl)
   ======================== =================================================

A port of a unit faces a register of a neighbouring unit. In the unit runs
of synthesis (section 1) the port delay is one register, but in layout the
wire from the port to the logic of the unit is real, so a tenth of the
period is given to the neighbour and the wire between the units. Hold takes
no clock uncertainty, because launch and capture share one edge and the
skew of the built tree is propagated. With the 50 ps of the synthesis
constraints on hold as well, every register-to-register path that was
shorter than about 60 ps missed hold at BC, and hold repair on
mtn_registers stopped at its buffer limit.

The port delays count from the clock at the neighbour's register, which
in the block hangs on the same clock tree as the registers of the unit.
The constraints therefore set them on a virtual clock of the same period,
clk_port. Before CTS both clocks are ideal and arrive together. After CTS
a script of the flow (syn/port_clock.tcl) reads the clock arrival at the
clock pin of every register and register file of the unit, takes the one
whose arrivals at WC and BC lie closest to the means, and sets every port
delay again on clk_i from the clock at that pin (``-reference_pin``). The
port delays then follow the built tree at each corner and in each later
stage, with the parasitics of that stage. The flow's timing repair of the
CTS step runs at the end of the same script, so that it works on the moved
delays. One source latency on the virtual clock would not serve, because
the latency of the tree at BC is about 55% of that at WC (174.0 against
316.6 ps on average on mtn_dma after CTS), and one value for both
corners would ease either hold at BC or setup at WC by the difference.
``make pnr`` fails a unit whose final constraints hold a port delay
without its reference pin. Synthesis of the unit reads the same
constraints and counts delays on a virtual clock from the clock at the
registers, so its estimate follows the same model.

The reset has the port delays of the other inputs. It is a false path in
synthesis, which leaves asynchronous reset nets to layout unbuffered, and in
placement, where the resizer buffers the net only after global placement.
syn/port_clock.tcl takes the exception back after CTS, before the timing
repair of that step, so recovery and removal of rst_ni at every register are
timed and repaired from there to the final report. The final report holds
the worst recovery and removal path from rst_ni at WC and at BC, and
``make pnr`` fails a unit where either is negative, where one is missing or
where the final constraints still name rst_ni in an exception.

A unit passes when every net is routed, the router leaves no DRC
violation, the setup slack at WC and the hold slack at BC are not negative,
no pin of the routed unit exceeds its maximum slew or capacitance, and the
equivalence check of section 8 passes. The slew and capacitance limits are
those of the Liberty files (320 ps of slew for the standard cells). The
counts are taken from the final metrics of the flow, and ``make pnr`` names
the worst pin of each from the final timing report. A missing count fails
the unit. Failing paths are listed in
section 7.4 with their start, end and slack, and the clock is never
relaxed to meet them.

7.2 Results
-----------

The results of ``make pnr`` are given below. Cells are the standard cells
and macros of the routed unit without fill cells, and area and
utilization are those of the same cells in the core. WNS and TNS are the
worst and total setup slack at WC, and hold is the worst hold slack of
both corners, which lies at BC unless the row names WC, in picoseconds.
Slew and Cap count the pins above their maximum slew and capacitance. The run time is the wall time of the layout from floorplan
to GDS, on a shared machine of eight cores with three threads for the
layout.

.. table:: Unit layouts at 2,083 ps

   ============== ======== ============ ========= ======= ========== ======= ========= ===== ===== ===== ======== =========== =======
   Unit           Size     Cells        Area um^2 Util    WNS WC     TNS WC  Hold      Slew  Cap   DRC   Unrouted Equivalence Minutes
   ============== ======== ============ ========= ======= ========== ======= ========= ===== ===== ===== ======== =========== =======
   mtn_registers  full     26,379       4,181     54%     +684.8     0.0     +28.6 WC  0     0     0     0        pass        1.4
   mtn_scheduler  full     25,352       3,616     55%     +484.9     0.0     +24.3     0     0     0     0        pass        1.7
   mtn_monitor    full     42,756       6,992     13%     +184.7     0.0     +18.5     0     0     0     0        pass        2.2
   mtn_normalizer full     105,520      12,071    21%     +268.1     0.0     +21.6     0     0     0     0        pass        5.2
   mtn_cholesky   full     188,974      25,359    53%     +210.3     0.0     +22.0     0     0     0     0        pass        7.2
   mtn_apply      N=16 M=4 214,340      28,381    53%     +194.9     0.0     +21.6     0     0     0     0        pass        10.8
   mtn_dma        full     81,405       26,668    32%     +192.5     0.0     +6.5      0     0     0     0        pass        2.7
   mtn_hbuf       full     10,942       11,881    52%     +1101.7    0.0     +27.1     0     0     0     0        pass        1.6
   mtn_demapper   full     496,379      60,751    53%     +177.7     0.0     +15.1     0     0     0     0        pass        15.2
   mtn_gram       M=8      187,785      31,794    42%     +203.1     0.0     +22.6     0     0     0     0        pass        4.8
   mtn_former     M=8      535,782      69,357    53%     +212.5     0.0     +16.4     0     0     0     0        pass        12.7
   mtn_neumann    M=8      349,165      48,053    53%     +123.2     0.0     +20.1     0     0     0     0        pass        10.9
   mtn_covariance N=16     528,443      77,895    53%     +184.3     0.0     +11.9     0     0     0     0        pass        17.6
   mtn_whiten     N=16     1,214,604    153,505   53%     +103.2     0.0     +18.0     0     0     0     0        pass        21.8
   ============== ======== ============ ========= ======= ========== ======= ========= ===== ===== ===== ======== =========== =======

Every unit passes. The rows come from layouts with the port delays counted from the clock at the unit's
registers (section 7.1) and with rst_ni timed from CTS on, at the commits
given in the README, whose RTL of each unit is that of 44f2a0b, but for
mtn_registers, which was laid out on one core at 054b1af, where VERSION
reads release 1.1. Its worst hold path runs from the input status_i to a
register, and is worse at WC because the clock reaches the register later
against the same input delay. The others ran
with two or three threads and up to three layouts at a time beside the
unit and top-level tests. The Gram array congested in global routing at
50% utilization with rst_ni timed, beside the register files of its A
queue, and is laid out at 40%. The worst recovery and removal slack of
rst_ni at each unit is listed below.

.. table:: Recovery and removal of rst_ni in the final reports

   ============== ============ ============ =========== ===========
   Unit           Recovery WC  Recovery BC  Removal WC  Removal BC
   ============== ============ ============ =========== ===========
   mtn_registers  +977.0       +1411.8      +81.1       +65.2
   mtn_scheduler  +1416.4      +1623.8      +89.4       +61.4
   mtn_monitor    +1229.8      +1514.5      +55.8       +46.8
   mtn_normalizer +1068.8      +1464.9      +76.0       +59.6
   mtn_cholesky   +1092.4      +1464.0      +67.1       +59.2
   mtn_apply      +1056.3      +1439.8      +91.1       +63.9
   mtn_dma        +995.0       +1420.8      +203.9      +117.0
   mtn_hbuf       +1664.3      +1737.0      +151.3      +104.0
   mtn_demapper   +684.9       +1271.5      +235.6      +138.4
   mtn_gram       +893.2       +1380.7      +37.7       +36.0
   mtn_former     +677.6       +1254.0      +210.3      +126.4
   mtn_neumann    +644.4       +1250.9      +202.9      +124.8
   mtn_covariance +661.5       +1272.6      +284.9      +153.2
   mtn_whiten     +1069.8      +1441.5      +74.9       +59.9
   ============== ============ ============ =========== ===========

The layout of mtn_whiten peaked at 13.5 GB. Its 256 complex MACs do not
shrink with the antenna count, so it has about as many cells at 16
antennas as at 64. Its first layout at 6c7e324 was stopped by the
operating system for lack of memory in detailed routing beside two other
layouts, and the run of the table ran beside the last stage of a CI run.

The mean clock latency at the registers after CTS, which the port delays
now follow, and the hold buffers of the two hold repairs (after CTS and
after global routing) are listed below for the layouts of fb008f0, the
round before rst_ni was timed.

.. table:: Clock latency and hold buffers

   ============== ========== ========== ============
   Unit           Latency WC Latency BC Hold buffers
   ============== ========== ========== ============
   mtn_registers  168.2 ps   91.8 ps    0
   mtn_scheduler  161.9 ps   87.1 ps    0
   mtn_hbuf       216.8 ps   121.3 ps   418
   mtn_dma        316.6 ps   174.0 ps   1,927
   mtn_monitor    341.6 ps   174.3 ps   9
   mtn_normalizer 296.0 ps   165.3 ps   12
   mtn_cholesky   316.8 ps   173.4 ps   20
   mtn_gram       448.0 ps   245.1 ps   963
   mtn_demapper   372.8 ps   212.1 ps   144
   mtn_former     570.1 ps   318.4 ps   3,720
   mtn_neumann    492.0 ps   273.2 ps   594
   mtn_apply      311.5 ps   173.0 ps   26
   ============== ========== ========== ============

The latency is the mean that syn/port_clock.tcl logs over every register
and register file clock pin, with the parasitics of placement.
After routing it is lower by some tens of picoseconds (285.6 ps at WC on
the reference pin of mtn_dma), and the port delays follow it.

7.3 Sizes and Floorplans
------------------------

Every unit that was laid out ran at full size but the filter application,
which was built with its own parameters at 16 antennas and 4 layers
(``PNR_PARAMS_mtn_apply``), 190,407 cells in synthesis against 973,975 at
full size.

The Neumann unit, the former and the Gram array take a layer count of
their own, MaxM, which defaults to MaxLayers of mtn_pkg. It sizes the
arrays, banks and RAMs inside the unit. The ports keep the full-size rows
of mtn_pkg, so lanes at and above MaxM are not read on the inputs and are
driven to zero on the outputs. The antenna count sizes no array in these
units, which therefore have no MaxN. The top level instantiates all three
with the default. The monitor, the Cholesky array, the demapper and the
normalizer have no size parameters.

The legal values and what MaxM sizes are listed below.

.. table:: Layer-count parameter MaxM

   ============ ========== =========================================================
   Unit         MaxM       Sized by MaxM
   ============ ========== =========================================================
   mtn_neumann  2, 4, 8,   product array (MaxM x MaxM complex products), F and G
                16         banks, A-row RAM, series and gain lanes, output queue
                           depth (2 MaxM rows)
   mtn_former   8, 16      Y slots, L and T row banks, triangular engine lanes,
                           X rows, product stage terms, G store and K store words,
                           row norms
   mtn_gram     2, 4, 8,   PE array (upper triangle of MaxM x MaxM), operand
                16         copies, scaling lanes
   ============ ========== =========================================================

The former needs at least 8 layers, because its triangular stage reads T
rows in chunks of four and its product stage forms eight layers per pass.
At a reduced size the adder trees of the Neumann unit and of the former
have fewer levels, so their latency is shorter than at full size. The
reduced builds of UNIT_SIZES in the Makefile are linted and elaborated as
tops of their own by ``make lint`` and ``make elab``, and the unit
testbenches run the Neumann unit and the Gram array at 8 and 4 layers, the
former at 8 and the filter application at 16 antennas and 4 layers
(Matane-MIMO Verification, section 6).

The Neumann unit and the former are laid out at 8 layers
(``PNR_PARAMS_mtn_neumann`` and ``PNR_PARAMS_mtn_former``). Their unit
synthesis at that size with the layout constraints is given below. The
slack is that of the layout estimate, and the peak memory and wall time are
those of the synthesis on four threads. The full-size unit runs of
section 3 gave 1,084,984 cells for the Neumann unit and 882,510 for the
former.

.. table:: Unit synthesis at 8 layers

   ============ ======= ========= ========= ========= ======= =========== =========
   Unit         Commit  Cells     Registers Area um^2 Slack   Peak memory Wall time
   ============ ======= ========= ========= ========= ======= =========== =========
   mtn_neumann  0e2d833 319,018   31,905    45,342    -2 ps   2.2 GB      98 s
   mtn_former   b9ab0ac 484,664   58,990    64,567    +5 ps   2.9 GB      238 s
   ============ ======= ========= ========= ========= ======= =========== =========

Both units are laid out at this size (section 7.2). The Gram array is
laid out at 8 layers as well (224,223 cells), because its full-size run
at release 1.0 left global routing congested (section 7.4).

Every RAM of a unit is built from fakeregfile_64x64. The 128-word register
file was dropped, because the router left DRC violations at its pin edges
on mtn_hbuf and mtn_dma. Its VDD and VSS bars on M4 run to within 48 nm of
its signal pins, against 96 nm in the 64-word file.

A few units take settings of their own, as listed below.

.. table:: Layout settings by unit

   ============== ======================= =====================================
   Unit           Setting                 Reason
   ============== ======================= =====================================
   mtn_monitor    core utilization 12%    7,825 port bits must fit the die edge
   mtn_normalizer core utilization 20%    7,632 port bits must fit the die edge
   mtn_dma        core utilization 30%    spreads 73 register files
   ============== ======================= =====================================

Every write bit of mtn_hbuf runs from its input port through one input
buffer to the wdata_in pins of six register files, whose hold time is
50 ps at both corners. While the port delays counted from the ideal clock
edge, the flow's hold repair after CTS stopped at its limit of 20% of the
cells on this unit, and a second repair with up to 100% of the cells added
4,637 buffers more. With the port delays counted from the clock at the
register files, the hold repair adds 15 buffers after CTS and 403 after
global routing (section 7.2), and the unit has no setting of its own.

The flow repairs slew and capacitance after global routing before its
hold repair of that step, and not after it. In a run without a further
repair, one of those hold buffers (BUFx2) drove waddr_in[0] of eight
register files at 457 ps after routing, against the limit of 320 ps. A
script at the end of global routing (syn/slew_repair.tcl) therefore
repairs slew and capacitance once more and reroutes the changed nets. It
was written for mtn_hbuf and then set for every unit. In the mtn_hbuf run
of release 1.0 it added one buffer. Hold is then repaired again
only if the worst hold slack has fallen below the margin, which it had not.
A repeated hold repair also pads endpoints that already meet hold, and in
a trial run it added 821 buffers.

7.4 Missed Figures
------------------

No layout of section 7.2 misses a figure. Before the port delays were
counted from the clock at the unit's registers, the former at 8 layers
missed setup at WC by 23.2 ps at 089efa5, on the path from the input port
free_bank_valid_i to the group register of its product stage. Its first
layout with the RTL of interference-rejection combining, at 676911b,
missed by 98.2 ps on the path from the symbol energy of job_ctx_i to the
scaled X rows. The layouts of that round at 676911b that did not pass are
listed below.

.. table:: Layouts at 676911b that did not pass

   =========== ========================================= ==========================
   Unit        Figure                                    Worst path
   =========== ========================================= ==========================
   mtn_dma     setup -47.3 ps at WC, 747 max-slew pins   rep_wait_q to the report
               (904.7 ps against 320 ps)                 skid's main_data_q
   mtn_gram    setup -33.9 ps at WC                      job_ctx_i (symbol energy)
                                                         to u_norm.mid1_q
   mtn_former  setup -98.2 ps at WC                      job_ctx_i (symbol energy)
                                                         to u_x_rows.scaled_q
   =========== ========================================= ==========================

Each of these paths ran through a chain of hold buffers. The constraints
then gave every input port a minimum delay of 50 ps from the ideal clock
edge, while the registers sit 160 to 570 ps down the built tree at WC
(section 7.2), so the hold repair padded every path from a port by about
that latency. Where such a path shared a register pin with a long register
path, or fed a multiply, the padding landed on the long path as well. The
DMA run placed twelve hold buffers (510 ps) after the report skid's data
select, whose select came late from the burst logic. The DMA then took
its LLR and report beats into two-entry register queues, and the Gram
array and the former registered the fields of the job context that they
multiply by, as the demapper already did. That kept the port bits off
those paths, but the path of the former that still missed at 089efa5
held about twenty hold buffers behind free_bank_valid_i. The same constraints gave every input path the
latency of the tree for setup, which it would not have in the block,
where the register that drives the port hangs on the same tree.

With the port delays counted from the clock at a register of the unit
(section 7.1), the former meets setup by 218.2 ps. The layouts of mtn_dma
before and after that change, from the same RTL with the same settings
otherwise, are compared below. Cells and slacks come from ``make
pnr-mtn_dma`` at 3375dc5 and at fb008f0. The hold buffers and the slacks
of the paths from the inputs were read from the routed unit of each run
with the router's timing and the final parasitics, by report_checks from
every data input at each corner.

.. table:: mtn_dma with port delays from the ideal edge and from the tree

   ============================================ ============ ============
   Figure                                       Ideal edge   Clock tree
   ============================================ ============ ============
   Cells                                        107,633      75,415
   Hold buffers in the routed unit              33,115       1,927
   Hold buffers on the worst input setup path   16           0
   Worst setup slack from an input, WC          +146.5 ps    +420.6 ps
   Worst hold slack from an input, BC           +38.0 ps     +40.6 ps
   Worst hold slack from an input, WC           +85.0 ps     +42.5 ps
   WNS at WC                                    +6.6 ps      +182.4 ps
   Hold at BC                                   +6.3 ps      +11.3 ps
   ============================================ ============ ============

The worst input path of the first run starts at pace_i[26], and that of
the second at desc_req_valid_i. The hold buffers of mtn_hbuf fell from
7,401 in three repairs to 418 (section 7.3). The layouts of mtn_covariance
and mtn_whiten in section 7.2 still count their port delays from the ideal
edge, because they were not run again.

The full-size runs that did not pass are listed below.

.. table:: Full-size runs that did not pass layout

   =========== ========================================= ==================
   Unit        Best figure                               Runs
   =========== ========================================= ==================
   mtn_former  hold -10.0 ps at WC on 14 endpoints, 71   two, 84 and 79
               max-slew violations (first run)           minutes, at e50cf1d
   mtn_neumann no layout                                 two, both stopped
                                                         for lack of memory
   mtn_gram    global routing congested                  one, 38 minutes,
                                                         with the RTL of
                                                         release 1.0
   =========== ========================================= ==================

The hold misses of the first mtn_former run lie between the read data of
the G store's register file (u_g_store) and the registers of the
triangular stage. Most of its 71 slew violations lie on hold buffers added
after global routing, which the slew repair of section 7.3 now covers. The
second run, with that repair, ended detailed routing with 270 DRC
violations, and extraction refused its layout because 60 nets touch metal
of another net.

The Neumann unit was laid out at full size twice, each time beside another
layout, before it had a size parameter. The first run was stopped at CTS
at 11.4 GB and the second during the resizing after placement at 7.4 GB,
both by the operating system for lack of memory.

The Gram array passed at full size at e50cf1d (644,009 cells, +23.3 ps at
WC, 23.8 minutes). With the RTL of release 1.0, whose queue reads its
head word again (section 4), its full-size run (527,915 cells in unit
synthesis) stopped in global routing, where 3,259 nets had to cross an edge of the
die beside the register files of u_a_queue that offers 2,824 tracks, and
1.5% of the die was above the routing capacity. It was then laid out at
8 layers. The queue reads its head word in every cycle that it waits,
across all 19 register-file tiles of its 1,212-bit row, and the ready
inputs select the read address of every tile. A one-entry output register
would keep the RAM contract with one read per row. Its effect on power and
on the congestion was not measured.

8. Equivalence
==============

8.1 Settings
------------

The equivalence checker proves each netlist equal to the RTL at the same
parameters. The reference is written from the RTL with the defines of
synthesis, the register files are library cells without a function in both
designs and are compared at their pins, and clk_i is the only clock.
Registers are not paired one to one, every power-up state of the netlist
must act as some power-up state of the reference, and where the reference
leaves a value unknown the netlist must agree for every value it can hold.
Only a proof passes. A difference, an undecided proof or a time-out after
one hour is a failure. With EQUIV_RESET set (rst_ni=0), both designs start from
that reset held for one tick, so a pass covers every state reached from
reset rather than every power-up state of the netlist.

8.2 Routed Units
----------------

``make pnr`` proves the routed netlist of each unit equal to the RTL of the
unit, with the stages of the unit's synthesis as hints. The results are in
the table of section 7.2.

8.3 Whole Block
---------------

``make equiv`` proves the whole-block netlist of ``make synth`` equal to
the RTL unit by unit. Synthesis keeps each unit as a module with the ports
of its text (section 2), so every module below the top of the netlist is
proved against the RTL of its unit at the sizes of mtn_pkg. The top module
is proved against the RTL of mtn_mimo with the units held as boxes in both
designs and compared at their pins, so logic that synthesis flattens into
the top is proved with the top. The proofs run one at a time, the top
first and then the units from the smallest, each with three threads and a
budget of one hour and 16 GB. A proof stopped by either budget has no
answer and fails.

Two deliberate faults were planted in copies of netlist modules to show
that the flow fails. A copy of the top module of the block with two bits
of the former's free_bank_i pin swapped, and a copy of the job queue of a
small scheduler netlist with one NAND gate turned into a NOR, were each
reported as differing (exit 1). A wall budget of 1 s and a memory budget
of 0.05 GB each ended a proof with no answer (exit 2).

The stages of the whole-block synthesis do not serve as hints, for two
reasons. The checker takes no hint file over 64 MiB, and the register
ladder of these stages is 72 MB, so a unit proof given them runs as if it
had none. The stages also hold the block as one flat module with the ports
of mtn_mimo, and the checker leaves out every stage whose ports or boxes
differ from those of the reference. On a small netlist of the scheduler
with its three submodules kept in the same way, it read none of the 22
stages in the proof of the job queue or of the top.

The stages of a separate synthesis of the unit at full size, with the
layout constraints, serve as hints for the units in EQUIV_UNIT_HINTS, and
``make equiv`` runs that synthesis first. They are given to the
normalizer, whose proof gave no answer within the hour without them in
five attempts, and to the filter application, which passed without them
only from reset. The checker reports that it took them as data only, and
that their stage ladder did not decide the proof. For a small unit they
cost time, and the proof of the monitor module given them took 256 s and
1.2 GB against 70 s and 0.6 GB without, so the other units run without
hints.

The results for the netlist of ``make synth`` at 44f2a0b (7,673,801
cells), the RTL after the mends of the Design Review, section 9, are
listed below. The proofs ran without a reset, with three threads and a
budget of one hour each, two or three at a time, and the memory budget
was 8 GB at first. The covariance factor unit and the whitening array ran
out of 8 GB in their first minute and passed with 12 GB. Time and peak
memory are those of the checker.

.. table:: Whole-block netlist at 44f2a0b by module (make equiv)

   ============== ========= ========= ======== =========== ==========================
   Module         Cells     Result    Time     Peak memory Note
   ============== ========= ========= ======== =========== ==========================
   mtn_mimo (top) 3,242     pass      1 s      0.2 GB      14 unit boxes compared at
                                                           their pins
   mtn_hbuf       2,152     pass      1 s      0.2 GB
   mtn_scheduler  21,329    pass      2 s      0.3 GB
   mtn_registers  22,082    pass      5 s      0.4 GB
   mtn_monitor    35,769    pass      9 s      0.6 GB
   mtn_dma        52,306    pass      12 s     0.5 GB
   mtn_normalizer 92,884    pass      202 s    2.3 GB      unit hints
   mtn_cholesky   173,332   pass      129 s    2.2 GB
   mtn_demapper   474,506   pass      982 s    4.5 GB
   mtn_gram       541,682   pass      744 s    4.3 GB
   mtn_former     998,369   no answer 3,601 s  7.6 GB      unit hints
   mtn_apply      1,061,332 pass      954 s    6.7 GB      unit hints
   mtn_neumann    1,078,805 no answer 3,593 s  7.5 GB      unit hints, 16,559 points
                                                           undecided
   mtn_whiten     1,237,202 pass      1,101 s  8.0 GB
   mtn_covariance 1,878,809 pass      1,827 s  10.5 GB
   ============== ========= ========= ======== =========== ==========================

Thirteen of the fifteen modules are proved, which hold 5,596,627 of the
7,673,801 cells. The former and the Neumann unit gave no answer within
the hour with the hints of their own synthesis, as in every earlier
attempt without them and from reset, which are listed for release 1.0
below, so EQUIV_UNIT_HINTS leaves them out. The checker left 16,559
compare points of the Neumann unit's inv_o undecided. Both are proved only through the routed netlists of their
unit layouts at 8 layers (section 7.2), so the whole-block netlist is not
proved equal to the RTL at full size.

The netlist of ``make synth`` at 054b1af, the RTL of release 1.1, was
proved in part before the release, one module at a time with two threads
and a memory budget of 6 to 12 GB, beside the CI run of the release. The
results are listed below. The filter application, the whitening array,
the covariance factor unit, the former and the Neumann unit were not run
on it.

.. table:: Whole-block netlist at 054b1af by module (make equiv)

   ============== ========= ========= ======== =========== ==========================
   Module         Cells     Result    Time     Peak memory Note
   ============== ========= ========= ======== =========== ==========================
   mtn_mimo (top) 2,937     pass      1 s      0.2 GB      14 unit boxes compared at
                                                           their pins
   mtn_hbuf       2,164     pass      1 s      0.2 GB
   mtn_scheduler  21,382    pass      2 s      0.3 GB
   mtn_registers  21,945    pass      5 s      0.4 GB
   mtn_monitor    35,563    pass      9 s      0.5 GB
   mtn_dma        52,194    pass      11 s     0.6 GB
   mtn_normalizer 92,562    pass      255 s    2.1 GB      unit hints
   mtn_cholesky   169,514   pass      125 s    2.0 GB
   mtn_demapper   474,107   pass      1,648 s  4.8 GB
   mtn_gram       534,561   pass      844 s    4.5 GB
   ============== ========= ========= ======== =========== ==========================

The results for the netlist of ``make synth`` at 2a09c8b (4,418,716 cells),
release 1.0, are listed below. The top and the units up to the Gram array
ran one at a time with two threads, beside unit layouts, the tests of CI
and the longer proofs. The normalizer and the former ran with three
threads and the filter application and the Neumann unit from reset with
two or three, as the notes say. Cells are the library cells and register
files of each module, and time and peak memory are those of the proof with
the writing of its reference.

.. table:: Whole-block netlist at 2a09c8b by module (make equiv)

   ============== ========= ========= ======== =========== ==========================
   Module         Cells     Result    Time     Peak memory Note
   ============== ========= ========= ======== =========== ==========================
   mtn_mimo (top) 2,457     pass      1 s      0.1 GB      12 unit boxes compared at
                                                           their pins
   mtn_hbuf       2,148     pass      1 s      0.1 GB
   mtn_scheduler  19,050    pass      3 s      0.1 GB
   mtn_registers  20,061    pass      9 s      0.3 GB
   mtn_monitor    35,214    pass      1,161 s  3.2 GB
   mtn_dma        48,293    pass      17 s     0.4 GB
   mtn_normalizer 93,038    no answer 3,589 s  2.9 GB      10,736 points undecided,
                                                           also from reset (1)
   mtn_cholesky   170,761   pass      166 s    1.6 GB
   mtn_demapper   384,745   pass      1,581 s  2.8 GB
   mtn_gram       543,824   pass      1,643 s  3.1 GB
   mtn_former     980,097   no answer 3,541 s  5.7 GB      no register relation
                                                           found, from reset the
                                                           memory ran out (1)
   mtn_neumann    1,053,353 no answer 3,601 s  5.5 GB      from reset (2), the hour
                                                           ran out (1)
   mtn_apply      1,065,675 pass      1,809 s  4.4 GB      from reset (2)
   ============== ========= ========= ======== =========== ==========================

(1) The second attempt is given in the text below.

(2) Both designs start from rst_ni held low for one tick (EQUIV_RESET,
section 8.1).

Ten of the thirteen modules are proved, which hold 2,292,228 of the
4,418,716 cells. The normalizer gave no answer in one hour without a
reset and again in one hour from reset (3,589 s, 3.1 GB), with the same
10,736 compare points undecided each time. Earlier attempts on a netlist
of the same RTL with the same cell count ended the same way three times,
so more time is not expected to decide it.

The former ran out of its hour without a reset, and the checker reported
that it had found no relation between the registers and asked for the
reset. From reset, with three threads and a budget of 14 GB, it ran out of
memory after 2,434 s at 12.0 GB. Earlier attempts on a netlist of the same
RTL ran out of 6 GB, and then of wall budgets of 1,200 s for the former
and 660 s for the Neumann unit. The Neumann unit ran out of its hour from
reset, with three threads, at 5.5 GB. The filter application passed from
reset after an attempt without a reset on that netlist ran out of 2,700 s.

The modules that are not proved are proved at reduced sizes instead,
where their routed netlists are proved equal to the RTL at the size of
their layout (section 7.2). The whole-block netlist is therefore not
proved equal to the RTL at full size.

9. Gate-Level Simulation
========================

``make gls`` runs tb_top on the whole-block netlist of ``make synth``
(build/syn/mtn_mimo.v, or the file that GLS_NETLIST names) with the ASAP7
RVT cell models, the empty models of the fill and tap cells, the
behavioural model of the 64-word register file and no timing (-nospecify).
Every RTL file that defines a module of the netlist is left out, and the
packages stay because the testbench imports them. The netlist keeps each of
the twelve units as a module with the ports of its RTL, so
u_dut.u_apply.commit_valid_i, the one internal signal that tb_top reads, is
a port of the netlist as well. Every register starts unknown.

The tests are gls_uplink and gls_irc (Matane-MIMO Verification, section
5.3). gls_uplink queues a Cholesky job and a Neumann job at 16 antennas and
2 layers back to back, so that every unit of the uplink path carries data.
gls_irc is an IRC job at 16 antennas and 2 layers in two spans of two
groups, whose second span fails its first pivot check and is factored
again, so that the covariance unit runs a retry and every group is
whitened. It checks the report byte of each span and the retry and
fallback counters as well. The written LLRs and group
reports are compared bit for bit with the model as in the RTL runs. In
every cycle after reset an assertion of the testbench requires the
interrupt, PREADY, PSLVERR and every AXI valid and ready output to be
known, and stops the run with an error otherwise. With +GLS the count of
such cycles is printed, and ``make gls`` requires it to be above zero. A
copy of a unit netlist with an unknown value on the input of the irq_o
driver was stopped by that assertion in the first cycle after reset.

The results are listed below. The first two runs took the netlist of
e50cf1d on a shared machine, the first beside a whole-block synthesis and
the second beside layouts and equivalence runs, which explains the spread
of the wall time. The third took the netlist of release 1.0, with the APB
wait state and the register-file model that drives X where its views leave
the output undefined, beside one layout and one equivalence proof. The
fourth and fifth took the netlist of 39a7729, with interference-rejection
combining, and the testbench at b03a3ef, and the last two the netlist and
testbench of a283063, each pair alone on the machine. Their peak memory is
that of the whole ``make gls`` run.

.. table:: Gate-level runs

   ============ ================== ============================ ========= ==========
   Test         Netlist            Result                       Wall time Peak RSS
   ============ ================== ============================ ========= ==========
   gls_uplink,  make synth at      2 jobs bit exact, control    128 s     8.6 GB
   seed 1       e50cf1d, 4.4 M     outputs known on all 2,472
                cells              cycles after reset
   gls_uplink,  the same           the same                     220 s     8.4 GB,
   seed 1                                                                 9.3 GB (1)
   gls_uplink,  make synth at      2 jobs bit exact, control    56 s      10.6 GB
   seed 1       2a09c8b, 4.4 M     outputs known on all 2,492
                cells              cycles after reset
   gls_uplink,  make synth at      2 jobs bit exact, control    50 s      14.3 GB
   seed 1       39a7729, 6.8 M     outputs known on all 2,517
                cells              cycles after reset
   gls_irc,     the same           1 job bit exact, span 1      74 s      14.3 GB
   seed 1                          retried once, control
                                   outputs known on all 2,728
                                   cycles after reset
   gls_uplink,  make synth at      2 jobs bit exact, control    36 s      13.8 GB
   seed 1       a283063, 6.8 M     outputs known on all 2,517
                cells              cycles after reset
   gls_irc,     the same           1 job bit exact, span 1      44 s      13.8 GB
   seed 1                          retried once, control
                                   outputs known on all 2,728
                                   cycles after reset
   ============ ================== ============================ ========= ==========

(1) Both processes of the simulator together, as proportional set size
sampled every 2 s.

The wall time is that of ``make gls`` with its file list and compile. The
test printed its first line 20 to 41 s after the start of the first run and
74 s after that of the second, so the 2,480 cycles took 1.5 to 2.5 minutes.
The simulator forks a second process for part of the run, and the peak
resident size is that of the larger process.

With GLS_UNITS set, ``make gls`` instead swaps only the listed units for
their routed netlists from ``make pnr`` (section 7.2) and keeps the rest in
RTL, which needs far less memory. The normalizer and the demapper cannot be
listed there, because their unit netlists flatten the unpacked
bank_const_i array into one vector that the RTL top level cannot connect.
The RTL of 44f2a0b ran in that form with the routed netlists of
mtn_registers, mtn_scheduler, mtn_hbuf, mtn_dma, mtn_monitor and
mtn_cholesky from the layouts of section 7.2. gls_uplink (2 jobs) and
gls_irc (1 job, span 1 retried once) were bit exact, with the control
outputs known on all 2,517 and 2,728 cycles after reset, in 11 and 10 s.
The other units are laid out only at reduced sizes or cannot be connected,
and ran in RTL. On the whole-block netlist of 44f2a0b (section 2) the two
tests were bit exact as well, with the same counts of known control
outputs, in 113 and 57 s.

The run checks function and reset only. Timing is left to the reports of
sections 2 and 7, and the downlink path and the other top-level tests run
in RTL only.
