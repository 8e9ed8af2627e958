=============
Design Review
=============

1. Findings
===========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown by a concrete case.
The table gives the case, its severity, the fix now in the specification,
and the test or run that covers it.

.. list-table:: Review of the plan
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The estimate walker, held back only by free H slots, ran four groups ahead, so a filter committed 1,100 to 1,190 cycles after its last estimate beat (limit 1,000).
     - high
     - Both walkers are paced from the application's position with a per-mode estimate lead. H slots are only a cap, and a third filter bank lets a finished filter commit at once. Estimate groups are also spaced by the matrix stream's interval, because the lead alone released five groups together at job start (1,555 cycles measured).
     - use_case_1 (filter-ready latency of every group)
   * - 2
     - The sample walker issued whenever the reorder buffer had space, so every beat waited about 56 cycles and the RE latency reached about 102 cycles.
     - high
     - A burst is issued only when the application will reach it within SAMPLE_LEAD beats (reset 208).
     - use_case_1 (RE latency of every RE)
   * - 3
     - With two banks, group j+1 committed 150 cycles after group j-1 freed its bank, leaving 12,012 idle cycles a slot.
     - medium
     - Three filter banks.
     - use_case_1 (job cycles), apply unit test (one RE every N/16 cycles across groups)
   * - 4
     - A bank freed when its last RE passed the multipliers, while the demapper still read its constants, so up to 16 REs of group j took group j+2's constants.
     - high
     - A bank is freed when the group's last RE has left the last stage that reads the bank.
     - make formal (bank properties at N = 4, M = 2), apply unit test, smoke
   * - 5
     - SINR = mu/(1 - mu) is wrong for Neumann (mu > 1), for loaded retries and at 35 dB.
     - high
     - SINR of the applied filter, Es K_ii^2 / (Es sum K_ij^2 + N0 w_i^2), with K formed where X is formed.
     - demapper unit test, collinear, zero_column
   * - 6
     - W = X H^H has gain mu/Es, so with Es = 0.5 a noiseless 64-QAM symbol crossed a decision threshold.
     - medium
     - W = Es X H^H, and the demapper works on the unit-energy NR grid.
     - es_half
   * - 7
     - A job starting between two template writes ran with a mixed template.
     - high
     - Templates are staged and committed by one write, and a push snapshots the live copy.
     - template_commit, registers unit test
   * - 8
     - A deadline fetched with the descriptor gave a queued job no running counter.
     - medium
     - The deadline is pushed over APB and counts from the push.
     - deadline_queued, deadline_running, registers unit test
   * - 9
     - LLR records under 64 bytes waited for a full beat, about 98 cycles for M = 1 QPSK at group size 12.
     - medium
     - A partly filled beat is flushed within 8 cycles with byte strobes.
     - m1_qpsk_s12
   * - 10
     - The reorder buffer releases in issue order, so a late burst holds those behind it and the RE bound fails under reordering.
     - medium
     - No change. The RE bound is claimed with the memory in order at 200 cycles.
     - random (reordering on, latency reported and not judged)
   * - 11
     - Four H slots cannot sustain a 256-cycle interval, and group sizes 2 and 3 with 16 layers cannot meet real time.
     - medium
     - Six H slots. Group sizes 2 and 3 with 16 layers and Cholesky cannot carry a slot in real time, which the specification states.
     - not run yet (throughput at group sizes 2, 4 and 6)
   * - 12
     - phi is near 3.8 at N = 64, M = 16, so fallback sent every forced Neumann group to Cholesky.
     - medium
     - The redirect is decided before Neumann work, and the Neumann latency run has fallback disabled.
     - use_case_2 (fallback disabled), neumann_fallback_slot (fallback enabled)

2. Second Review
================

A second reading of the plan found the cases below. Each holds for the plan
as it was written.

.. list-table:: Second review
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - Forced Neumann with fallback enabled was paced with the Neumann lead, so every redirected group waited and the job took about 309,000 cycles.
     - high
     - The Cholesky lead applies to every job that can reach the Cholesky array, including Neumann or matched filter with fallback enabled.
     - neumann_fallback_slot (full slot within 230,000 cycles)
   * - 14
     - A reset of the block alone with a write burst half sent let the memory take the next job's beats as the rest of the old burst.
     - high
     - QUIESCE completes every open burst before a reset of the block alone. Any other reset must also reset the attached AXI ports.
     - reset_mid_traffic
   * - 15
     - A job retired from the queue had no tag for its completion record, because its descriptor was never read.
     - medium
     - The tag is pushed in PUSH_CONFIG and stored in the queue entry.
     - desc_errors, queue_full
   * - 16
     - A flush with one record unread and 16 jobs queued needed 17 places in a 16-entry completion FIFO.
     - medium
     - Each push reserves a completion entry, the FIFO has 32 entries, and a push without a free entry is refused.
     - queue_full, registers unit test
   * - 17
     - An abort written while its job completed ended the next job instead.
     - high
     - The abort names the job by its tag and is ignored if that job no longer runs.
     - abort_late, abort_random, registers unit test

3. Review of the Series, Downlink and Abort Design
==================================================

The design of the conditioning monitor, the Neumann unit, the in-order
merge in the former, the downlink and the abort sequence was reviewed in the
same way before it was merged. Each finding below was shown by a worked
case.

.. list-table:: Review of the series, downlink and abort design
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - At N = 64, M = 16, Neumann k = 2, the Gram drain, the Neumann unit (61 cycles), the product stage (148) and the commit (18) added up to 255 cycles against 250.
     - high
     - The product stage starts a Neumann group after its first eight rows, the Neumann array and energy trees add four terms per level, and the Neumann estimate lead was raised to 736 so filters commit before their first sample burst is due.
     - use_case_2 (237 cycles)
   * - 19
     - In downlink the normalizer replaced the demapper, so nothing read the gain rows that free the former's slots, and a job of three or more groups stalled.
     - high
     - The top level holds the gain-row ready high in downlink jobs.
     - downlink_slot, use_case_4, mixed_random
   * - 20
     - neumann_level is Q8.8, so with a above 1 auto mode sent divergent groups to Neumann, at N = M = 16 every group.
     - medium
     - Auto mode picks Neumann only for a group that is not divergent (phi below 1).
     - auto_rule, auto_n16_m16, neumann unit test
   * - 21
     - In Neumann mode without fallback, an all-zero channel column leaves a diagonal of only the noise term, and the unit fails the whole group. The Cholesky array has no erasure either. With N0 near zero the zero pivot fails the whole group unless a retry's loading lifts it.
     - medium
     - The Neumann Unit Arithmetic (sections 4, 7 and 8) and the reference model now erase that layer alone, and the group fails only when every layer is erased. A tiny row adds nothing to phi unless every row is tiny (Conditioning Monitor Arithmetic, sections 2.3 and 3), so fallback and auto mode no longer send such a group to Cholesky for its zero column alone. The column of K of an erased layer is kept, so the leak of a weak layer counts in the SINR of the others. The RTL follows both rules.
     - neumann_zero_diag, zero_layer_uplink, zero_layer_downlink, zero_column, Neumann unit test, model self-test
   * - 22
     - A power check on the sample power of a group's REs fails for an exact beta, because the sample power scatters by about 0.12 dB over 84 REs.
     - medium
     - The power of a group is that of its applied precoder (Matane-MIMO Interface, section 7.2), recovered from the written samples by least squares.
     - use_case_4
   * - 23
     - At alpha = 0, N = 64, M = 8 the series inverses leak about 20 dB below the signal, so the 35 dB leakage figure cannot hold in Neumann mode.
     - low
     - The leakage figure applies to Cholesky mode, and the interface specification says so.
     - use_case_4 (Cholesky)
   * - 24
     - ABORT and FLUSH reach the scheduler one cycle after the access phase, so an ABORT in the last cycle of a job was ignored where the specification said it ends the job.
     - low
     - The abort cycle is defined as the cycle after the access phase.
     - abort_late, registers unit test (flush swept across the end of a job)
   * - 25
     - No filter-ready bound was stated for auto jobs, jobs with fallback, or groups behind a retry.
     - low
     - The Matane-MIMO Interface, section 7.3, gives 250 cycles only for Neumann k = 2 without fallback and 1,000 cycles otherwise, with retried groups and those behind them exempt.
     - use_case_1, use_case_2, neumann_fallback_slot
   * - 26
     - The abort time bound assumed only a first-beat latency, so a memory that delays later beats of a burst broke it.
     - low
     - The bound assumes every R beat within L plus the beats ahead of it on its master.
     - DMA unit test (abort bound), abort_outstanding
   * - 27
     - The descriptor check still refused every mode but uplink Cholesky while the interface specification accepted them, so every new job would have ended UNSUPPORTED.
     - low
     - Every direction and mode runs, and UNSUPPORTED is not produced.
     - desc_errors, registers unit test

4. Review of the Per-Layer Erasure and the Throughput Terms
===========================================================

The per-layer erasure of the series, the completion flags, the throughput
statement of the Matane-MIMO Interface, section 7.4, and the statements
that the new top-level tests rely on were reviewed from the requirements
and the specification alone. Two faults were found earlier, while the
model and the tests were written, and are listed first.

.. list-table:: Review of the per-layer erasure and the throughput terms
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 28
     - An erased row with w_exp = 0 became the common exponent of a downlink group, whose other layers have w_exp near -26, so their shifts rose by about 26 and their precoder rounded to zero. Every downlink group with one zero column failed.
     - high
     - An erased row takes w_exp = -64, the bottom of the clamp (Neumann Unit Arithmetic, section 7).
     - zero_layer_downlink, Neumann unit test
   * - 29
     - A failed downlink group set completion flag 2 in the design but not in the model, and the specification did not say which was right.
     - low
     - Flag 2 is set by a group of either direction with an erased layer, and a failed group erases every layer (Matane-MIMO Interface, sections 5 and 7.2).
     - zero_layer_downlink (matched filter job, M = 2)
   * - 30
     - A group with one zero column and N0 = 0 had phi = 2^16 - 1, so auto mode and fallback sent it to the Cholesky array, whose zero pivot failed all its layers with a load step below 2. The divergence flag of such a group could not be told from real divergence.
     - medium
     - A tiny row adds nothing to phi unless every row is tiny (Conditioning Monitor Arithmetic, sections 2.3 and 3).
     - neumann_zero_diag, zero_layer_uplink, zero_column, Neumann unit test
   * - 31
     - With column j of K cleared for a weak erased layer, the SINR of the other layers left out its leak. At 35 dB with the weak user collinear with layer 0, SINR_0 was overstated by about 15 dB.
     - medium
     - Only the row of an erased layer is zero. Its column of K is formed as any other (Neumann Unit Arithmetic, section 6).
     - Neumann unit test (weak column case), model self-test, erased_gain_column
   * - 32
     - The Matane-MIMO Interface, section 7.4, left out the turnover of the three filter banks. At M = 10 and S = 2 a bank is held for about 495 cycles, so the interval is about 165 cycles where the section gave 160, which the run matched.s2.m10 (169.0 cycles) had shown.
     - medium
     - The bank turnover is a term of the interval (Matane-MIMO Interface, section 7.4). Its claim-to-commit time at M <= 8 is an estimate that no run measures.
     - make test-throughput
   * - 33
     - The application term T S N/16 ignored the write port, so at N = 16 with 128-byte records it gave half the time of the two write beats that each RE needs.
     - low
     - The term is T S max(N/16, B), with B write beats per record.
     - none at N = 16 (throughput runs are at N = 64)
   * - 34
     - The Matane-MIMO Interface, section 7.4, stated the 230,000-cycle slot bound at S = 6 and above only, while at M = 16 it holds from S = 4, and the application sets the rate from S = 5.
     - low
     - The statement was corrected.
     - make test-throughput (S = 4 and 6)
   * - 35
     - The Job Scheduler section read as if lateness were taken only up to the last RUN cycle, so a record written one cycle after its deadline would end OK.
     - low
     - None in the design, which ends such a job DEADLINE_MISS as the Matane-MIMO Interface, section 10.3, requires. The scheduler document now states the compare at the record cycle.
     - deadline_exact (deadline one cycle before the record)
   * - 36
     - The SINR and Demapper Arithmetic listed report bytes 6 and 7 as zero, while the interface carries phi there in every mode.
     - low
     - The demapper document now gives phi, as the model and the design write it.
     - every top-level test (report bytes compared with the model)
   * - 37
     - A layer that the series erases in a downlink group sets no bit of the report's erase mask and no completion flag, so it is seen only as a zero precoder column.
     - medium
     - The normalizer sets bit m of the mask for every layer m < M whose norm w_norm_m is zero, and for all M layers of a failed group, and sets flags.erased of the group event, which sets flag 2 (Matane-MIMO Interface, sections 5 and 7.2).
     - zero_layer_downlink, downlink_erased_report


5. Review of the Release Candidate
==================================

The release candidate was reviewed against the requirements for tape-out
readiness. The findings below were shown by a synthesis run, by a reading
of the kit's views of the register file and by cases worked through the
specification. Row 37 of section 4 was found again and is fixed there.

.. list-table:: Review of the release candidate
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 38
     - The whole-block synthesis at e50cf1d missed the clock by 24 ps from template_read_q through four gates to prdata_o, and pslverr_o was an OR of several terms after their registers.
     - high
     - Every APB access takes one wait state. The read word and the error are formed in the wait state and registered, so prdata_o, pslverr_o and pready_o leave flops (Matane-MIMO Interface, section 5). The AR and AW registers of the DMA take a skid entry each, so ARREADY and AWREADY reach no admission logic.
     - make synth, unit-regs, apb_after_reset, bus_errors
   * - 39
     - The Gram queue used the read word of its register file in cycles after one without a read enable, which the views of the macro leave undefined, and the simulation model returned the old word on a read of a word written in the same cycle.
     - high
     - The RAM wrapper gives data only in the cycle after a read and forbids a read and a write of one word in the same cycle (assertion ram_no_collision). The Gram queue reads its head word again while it waits. The model of the register file drives X in both cases, and the top-level tests of the simulator run on it.
     - make test-top-sim (macro build), unit-ram_macros, unit-ram_collision, unit-gram
   * - 40
     - The bytes written by a job that an abort ended were compared by address only, so a wrong value in the last record before an abort could not be seen.
     - medium
     - The scoreboard compares every byte that such a job writes with the model's value for its address. The Matane-MIMO Interface, section 10.6, states that a record or report may lack bytes but that no byte written may differ.
     - abort_smoke, abort_random, abort_outstanding
   * - 41
     - An abort that arrives in the 16 cycles of the job geometry step was checked by no test at the ports and lies outside the abort proof.
     - medium
     - None in the design. abort_geometry sends the abort in the first, a middle and the last cycle of the step and checks the bound and the next job bit for bit.
     - abort_geometry
   * - 42
     - The Neumann unit, the former and the Gram array had no size of their own, so a full-size layout that did not fit the machine had no fallback.
     - medium
     - Each takes a layer count MaxM that defaults to the block's size. Lint and elaboration check the units alone at reduced sizes, their unit testbenches run them at 8 and 4 layers (the former at 8), and make pnr lays out all three at 8 layers.
     - make lint, make elab, make test-units, make pnr
   * - 43
     - The DMA unit layout at the RTL of rows 38 and 39 missed setup by 38 ps from the job context port through the group-beat multiply of the estimate walker.
     - medium
     - The walker registers the two factors at job start and multiplies them in the next cycle, in which it takes no burst because the start clears its slot check.
     - make pnr-mtn_dma, unit-dma

6. Review of the Release Changes
================================

The RTL changes of section 5 were read again against the Matane-MIMO
Interface and the unit documents, and the newest testbench checks were
each shown to fail on a fault planted in a copy of the testbench, the model
or the port signals. The findings are listed below. None of them changes
the logic of the block at its release sizes.

.. list-table:: Review of the release changes
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 44
     - The former's product stage at MaxM = 4 forms no pass of eight layers, so every row norm stays zero. The triangular stage already refuses that size, so no build of the former reached it.
     - low
     - The product stage refuses a MaxM below eight layers itself.
     - make elab
   * - 45
     - At MaxN = 64 and MaxM below 16 a downlink RE of the filter application needs more than the four slices its slice field counts, and no check refused the size.
     - low
     - The unit refuses a MaxN / MaxM above four.
     - make elab, unit-apply_n16m4
   * - 46
     - Four assertions of the read engine, the write engine and the registers restated their own assignments and could not fail.
     - low
     - They are removed. The abort drop of the AR and AW skid entries, which CI's seeds reached once or never, has covers, and the DMA unit testbench aborts with each engine's skid entry full.
     - unit-dma
   * - 47
     - abort_geometry took the first request of the next job as an unsigned distance from its descriptor beat, so a read issued before the beat wrapped to a large distance and passed.
     - medium
     - The distance is signed. A read injected 20 cycles after the descriptor AR now fails the test.
     - abort_geometry
   * - 48
     - The APB master of the testbench did not check that PSLVERR is low outside the completing cycle.
     - low
     - The master flags PSLVERR in any other cycle. A copy of the registers that raised it in the setup phase failed smoke.
     - every top-level test
   * - 49
     - The Gram queue reads its head word again in every cycle that it waits, across all 19 tiles of its row, and its ready inputs select the read address of every tile.
     - low
     - Open. A one-entry output register would keep the RAM contract with one read per row. The power cost and any share in the congestion of the full-size layout were not measured (Matane-MIMO Synthesis Results, section 7.4).
     - none

7. Review of Interference-Rejection Combining
=============================================

The plan of interference-rejection combining (Matane-MIMO Interface,
section 11) was reviewed once before design work, by a reviewer with the
requirements and the whole plan, who hunted faults in ordinary operation,
at limits and errors, and against the budgets. The whitening algebra
(B = R^-1 H, W = Es X B^H, K = Es X G~), the ownership of the L^-1
buffers under abort and bus error, and the feeding of the whitening array
were worked through without a fault. The findings are below.

.. list-table:: Review of interference-rejection combining
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 50
     - The SINR logic ran unchanged with a noise level of one on the norm of the applied filter, whose input noise is R and not I. With R = N0 I and N0 = 0.01 the noise term was 100 times too large, so the SINR read about 17 dB instead of 37 dB and every LLR scale was 100 times low. With interferers the error was arbitrary.
     - high
     - For IRC groups the noise term is w_i R w_i^H = Es Re sum_j K_ij conj(X_ij), formed by the unit that forms K.
     - irc_identity, and the IRC accuracy sweep of make test-accuracy
   * - 51
     - The factor unit had no storage of its own. A retry restarts from R + delta I, but a factorization in place in the L^-1 buffer had overwritten R. The next covariance could land only when the span before it freed its buffer, so fetch (360 cycles) and factor (2,600) exceeded the span of 2,688 cycles and the lag grew by about 370 cycles a group. A one-port buffer gives at most 16 words a cycle, so 87,000 products took over 5,400 cycles.
     - high
     - A kept R buffer, a working store that gives one word per product per cycle, at least 128 complex MACs, a factor target of 2,300 cycles, and the span rule stated as fetch plus factor within the span time.
     - unit-cov (retries bit exact, L^-1 latency), irc_retry, irc_slot (job cycles with spans of 8 groups)
   * - 52
     - The estimate walker did not wait for a span's L^-1. At job start it issued groups 0 to 3 under the Cholesky lead before span 0's covariance arrived, so group 1's filter committed about 4,000 cycles after its last estimate beat against 1,200. A retry later in the slot did the same to the groups behind it.
     - medium
     - Span 0's covariance is requested before any estimate, covariance bursts go first until the next needed covariance is issued, and the estimate walker issues a group only when its span's L^-1 is ready or due within FACTOR_LEAD.
     - irc_slot (filter ready of every group), irc_retry_gating, unit-dma
   * - 53
     - The rejection target read the SINR from group reports. A plain report counts N0 alone, so it shows about 28 dB where the true SINR is about 5 dB, and a correct IRC design (about 27 dB) failed the 10 dB margin.
     - medium
     - The reference model computes the SINR of both jobs from the applied bit-true filters and the true interference-plus-noise covariance.
     - the IRC rejection test of make test-accuracy
   * - 54
     - The plan said that spans add about a tenth to the traffic of read master 1. A span's 160 beats against the 512 of its eight groups add 31%, from 19% to 25% of the port.
     - low
     - The figure is corrected.
     - irc_slot (job cycles)


8. Review of the Landed RTL
===========================

The RTL of interference-rejection combining and the layout constraints of
the units were reviewed after they landed. The findings on the covariance
factor unit, the whitening array and the layout constraints are below.
The two on the whitening array were reworked or probed, and their figures
come from the make targets named with them.

.. list-table:: Review of the landed RTL
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 55
     - The silent saturation. A column of the working L^-1 that grew more than 2^7 over its diagonal saturated its 24-bit word without a flag, and the copy-out clamped a part that its rounding carried to 2^17. A covariance whose pivots stay above the underflow limit while its L^-1 grows, such as a chain of nearly collinear rows that grows a column by 2^9, reaches it, and the span's groups were then whitened with a corrupted L^-1 that no report showed.
     - high
     - The working L^-1 has 32-bit parts with room for a column 2^14 times its diagonal, the entries of L 24 bits and the column sums 64 bits. A saturated working word or covariance word fails the span like a third underflow, so its groups are detected as plain MMSE, flagged in the group report and the completion record and counted in COV_FALLBACK_COUNT. The copy-out raises a column's bit position where rounding would carry, so it needs no clamp. Every clamp and its action are listed in the Covariance Factor Arithmetic, section 9.
     - unit-cov, unit-cov_n16 and unit-sim-cov (sequences inr-growth and saturation, bit exact against the checker)
   * - 56
     - At N = 64 the array took 160 issues for H~ and 160 for B whatever M, 333 cycles a group with its message 281 cycles after the last H beat, because the diagonal chunks of the triangle fill half the cells. The finding named this the cause of the IRC Neumann filter-ready miss (476 cycles against 450) and of the span-8 slot interval (348.4 against 336).
     - medium
     - The later groups of a span take the diagonal chunks of rows 0 to 6 of each block from kept L^-1 rows and pair rows p and 14 - p of a block in one issue (Whitening Array Arithmetic, section 10.2). A later group takes 146 H~ issues (139 back to back), its message comes 271 cycles after the last H beat and the interval is 317 cycles. B keeps 160 issues, because a cell adds one product per cycle, and no figure shortens with M, because the L^-1 buffer gives one row chunk per cycle. irc_neumann now reaches 457 cycles (mean 438.3) and the span-8 interval 347.3, so both stay known issues. A span-8 run with the estimate walker's waits printed showed it held about 190 cycles once per span behind the span's covariance bursts, and the group spacing of 336 cycles lets it make up none of them. With a spacing of 320 cycles, tried on a copy, the interval was 345.7 and irc_neumann rose to 473, because the first group of a span still takes 334 cycles.
     - unit-whiten, formal whiten_linv, irc_neumann, throughput.cholesky.s6.m16.span8 of make test-throughput
   * - 57
     - The bit-true IRC-against-plain agreement at R = N0 I misses its LLR figure at N = 16, M = 8 and 30 dB (an excess of 1.50), which the finding put down to the norm shift rounding a growth of 2^-0.52 up to zero.
     - low
     - Not the cause. Rounding the norm shift to the nearest bit, and joining its fraction to the row energy, were tried on a copy of the reference model and left the excess at 1.50. The IRC and plain paths round A~ and A differently, so their filters carry independent errors of the Gram array and the inverse, and those set the difference. The norm shift is unchanged (Whitening Array Arithmetic, section 9).
     - irc_identity_llr_excess of make test-accuracy (known issue)
   * - 58
     - Every port delay of a unit layout counted from the ideal clock edge, while the registers of the unit sit 170 to 570 ps down the built tree at WC. Hold repair padded every input path by about that latency (33,115 hold buffers in mtn_dma, 16 of them on its worst input path), and every input path had that much more time for setup than in the block, where the register that drives the port hangs on the same tree. The former missed setup by 23.2 ps on such a padded path from free_bank_valid_i.
     - medium
     - The port delays count from a virtual clock, which is ideal before CTS as the unit's clock is. After CTS the flow refers them to the clock pin of the unit's register nearest the mean latency at WC and BC, with the budgets of 10% of the period and 50 ps unchanged, and every unit but the two of interference-rejection combining was laid out again (Matane-MIMO Synthesis Results, sections 7.1 and 7.2).
     - make pnr, which fails a unit with a port delay left on the ideal edge

9. Review at the Ports
======================

The block was tested at its ports against the requirements and the
specification, and its constraints and CI flow were read, after the
sign-off of interference-rejection combining. The faults found are below,
each with the test that failed before its fix and passes after it.

.. list-table:: Review at the ports
   :header-rows: 1
   :widths: 4 34 8 34 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 59
     - SAMPLE_LEAD, a half of ESTIMATE_LEAD or a half of IRC_LEAD written as zero. Each walker issues while the beat index lies below the applied position plus the lead, and the position stays 0 until a beat is applied, so the first burst is never issued and the job hangs until an abort, a flush or its deadline.
     - high
     - A lead of zero acts as a lead of one beat and still reads as zero (Matane-MIMO Interface, sections 5 and 11.6).
     - lead_zero, and the lead_zero jobs of unit-dma
   * - 60
     - Uplink, N = 32, M = 2, 16- to 256-QAM, SNR 28 dB, llr_scale 1/256. The nested Gray form equals max-log only in the inner region of each bit, so 465 of 1,152 LLRs lay more than 1.5 codes plus 2% from max-log (the 16-QAM sign bit at -2.99 gave -93 against -124).
     - high
     - Each LLR is the max-log value j_k (abs(L_k) - j_k + 1) of the distance L_k to the nearest boundary, with j_k the points from the hard decision to that boundary (SINR and Demapper Arithmetic, section 6), in the RTL and both model paths.
     - maxlog, unit-demap, make test-model
   * - 61
     - Reset from a random state, 300 idle cycles with assertions on. noise_term_exp_range judged the unreset exponent flops of the Neumann unit's noise term and fired in 6 of 40 states.
     - medium
     - The noise term carries a reset valid beside its datapath, and the assertion judges valid rows only. No other assertion reads unqualified datapath flops.
     - idle_random_init in Verilator and the simulator
   * - 62
     - IRC job, N = 32, span 0 with attempt 0 failing at step 14. The covariance factor's remaining count ran down while the retry waited for the refill of the failed attempt, and reached zero about 8 cycles before the buffer was valid.
     - medium
     - The count holds while a retry waits for that refill (Covariance Factor Arithmetic, section 12.2).
     - irc_factor_remaining, the window-wait sequence of unit-cov
   * - 63
     - Soft mapper alone, job_clear_i in the cycle of the table fill's last write. table_fill_once required TabDone in the next cycle, while the clear returns the table to TabIdle.
     - low
     - The property excludes a clear in the cycle of the last write.
     - the clear sweep of unit-soft
   * - 64
     - Estimate-bound jobs against a 200-cycle memory. Read master 1 admitted a burst only with its beats reserved in a 128-beat reorder buffer, so at most eight 16-beat bursts were in flight against the 16 of the requirements.
     - medium
     - Read master 1 has a 256-beat reorder buffer as master 0, which also brings irc_neumann to 447 cycles against its 450 and the IRC slot of spans of 8 groups to 337.0 cycles a group against 336. At N = 16 and 32 the six H slots still hold it below 16 (known issue).
     - bursts_in_flight, the inflight jobs of unit-dma
   * - 65
     - The constraints gave rst_ni no input delay and a false path through the final report, so no run timed the release at any register.
     - medium
     - rst_ni has the port delays of the other inputs. The exception covers synthesis and placement only, before the reset net is buffered, and make pnr fails a unit whose recovery or removal from rst_ni is negative or missing after CTS.
     - make pnr
   * - 66
     - A known-failing top-level run passed whatever failed in it, bit mismatches and the watchdog included, and its coverage data was dropped.
     - medium
     - Only the named measurement of a run is waived (TOP_KNOWN_MISSES), any other failure fails the run, and the run keeps its coverage data.
     - make test-top
   * - 67
     - The model's IRC test passed the accuracy target when it printed a known FAIL line and then crashed.
     - low
     - A known failure is accepted only on the program's own failure exit after its final summary line.
     - make test-accuracy
   * - 68
     - A mutant row counted as killed whenever its run failed, so a failure of the unmodified design at a seed that only the mutant runs used counted as a kill of every row of that unit.
     - medium
     - Each mutant command first runs on the unmodified tree, the stage fails if that run fails, and only a failed check counts as a kill.
     - make mutants
