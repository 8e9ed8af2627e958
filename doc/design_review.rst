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
     - The Neumann Unit Arithmetic (sections 4, 7 and 8) and the reference model now erase that layer alone, and the group fails only when every layer is erased. A tiny row adds nothing to phi unless every row is tiny (Conditioning Monitor Arithmetic, sections 2.3 and 3), so fallback and auto mode no longer send such a group to Cholesky for its zero column alone. The column of K of an erased layer is kept, so the leak of a weak layer counts in the SINR of the others. The RTL does not follow yet, so the tests below fail and are listed in the README's known issues.
     - neumann_zero_diag, zero_layer_uplink, zero_layer_downlink, model self-test
   * - 22
     - A power check on the sample power of a group's REs fails for an exact beta, because the sample power scatters by about 0.12 dB over 84 REs.
     - medium
     - The power of a group is that of its applied precoder (interface specification, section 7.2), recovered from the written samples by least squares.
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
     - The interface specification, section 7.3, gives 250 cycles only for Neumann k = 2 without fallback and 1,000 cycles otherwise, with retried groups and those behind them exempt.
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
