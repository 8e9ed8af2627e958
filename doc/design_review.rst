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
     - not built (deadlines are stored but not enforced in this release)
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
     - not built (Neumann and the conditioning monitor)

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
     - not built (Neumann); the lead rule is in the DMA and in the interface specification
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
     - not built (abort); the rule is in the interface specification
