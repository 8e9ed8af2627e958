=============
Design Review
=============

1. Findings
===========

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown by a concrete case.
The table gives the case, its severity, the fix now in the specification,
and the test or run that covers it.

.. table:: Review of the plan

   ==== ========================================== ======== ============================================ ===============================
   No.  Failing case                               Severity Fix                                          Covered by
   ==== ========================================== ======== ============================================ ===============================
   1    The estimate walker, held back only by     high     Both walkers are paced from the application's use_case_1 (filter-ready
        free H slots, ran four groups ahead, so                position with a per-mode estimate lead. H     latency per group)
        a filter committed 1,100 to 1,190 cycles               slots are only a cap, and a third filter
        after its last estimate beat (limit                    bank lets a finished filter commit at once.
        1,000).
   2    The sample walker issued whenever the      high     A burst is issued only when the application   use_case_1 (RE latency per RE)
        reorder buffer had space, so every beat                will reach it within SAMPLE_LEAD beats
        waited about 56 cycles and the RE                      (reset 208).
        latency reached about 102 cycles.
   3    With two banks, group j+1 committed 150    medium   Three filter banks.                           use_case_1 (job cycles)
        cycles after group j-1 freed its bank,
        leaving 12,012 idle cycles a slot.
   4    A bank freed when its last RE passed the   high     A bank is freed when the group's last RE     apply unit test, the bank
        multipliers, while the demapper still                  has left the last stage that reads the bank.  assertions in every top test
        read its constants, so up to 16 REs of
        group j took group j+2's constants.
   5    SINR = mu/(1 - mu) is wrong for Neumann    high     SINR of the applied filter,                   demapper unit test, collinear,
        (mu > 1), for loaded retries and at                    Es K_ii^2 / (Es sum K_ij^2 + N0 w_i^2),       zero_column
        35 dB.                                                 with K formed where X is formed.
   6    W = X H^H has gain mu/Es, so with Es =     medium   W = Es X H^H, and the demapper works on the   es_half
        0.5 a noiseless 64-QAM symbol crossed a                unit-energy NR grid.
        decision threshold.
   7    A job starting between two template        high     Templates are staged and committed by one    template_commit, registers unit
        writes ran with a mixed template.                      write, and a push snapshots the live copy.   test
   8    A deadline fetched with the descriptor     medium   The deadline is pushed over APB and counts    not built (deadlines are not
        gave a queued job no running counter.                  from the push.                                enforced in this release)
   9    LLR records under 64 bytes waited for a    medium   A partly filled beat is flushed within 8     m1_qpsk_s12
        full beat, about 98 cycles for M = 1                   cycles with byte strobes.
        QPSK at group size 12.
   10   The reorder buffer releases in issue       medium   No change. The RE bound is claimed with the  random (reordering on, latency
        order, so a late burst holds those                     memory in order at 200 cycles.                reported, not judged)
        behind it and the RE bound fails under
        reordering.
   11   Four H slots cannot sustain a 256-cycle    medium   Six H slots. Group sizes 2 and 3 with 16     not run yet (throughput at
        interval, and group sizes 2 and 3 with                 layers and Cholesky cannot carry a slot in    group sizes 2, 4 and 6)
        16 layers cannot meet real time.                       real time, which the specification states.
   12   phi is near 3.8 at N = 64, M = 16, so      medium   The redirect is decided before Neumann work,  not built (Neumann and the
        fallback sent every forced Neumann group               and the Neumann latency run has fallback      conditioning monitor)
        to Cholesky.                                           disabled.
   ==== ========================================== ======== ============================================ ===============================

2. Second Review
================

A second reading of the plan found the cases below. Each holds for the plan
as it was written.

.. table:: Second review

   ==== ========================================== ======== ============================================ ===============================
   No.  Failing case                               Severity Fix                                          Covered by
   ==== ========================================== ======== ============================================ ===============================
   13   Forced Neumann with fallback enabled was   high     The Cholesky lead applies to every job that   not built (Neumann); the lead
        paced with the Neumann lead, so every                  can reach the Cholesky array, including       rule is in the DMA and the
        redirected group waited and the job took               Neumann or matched filter with fallback.      interface specification
        about 309,000 cycles.
   14   A reset of the block alone with a write    high     QUIESCE completes every open burst before a   reset_mid_traffic
        burst half sent let the memory take the                reset of the block alone. Any other reset
        next job's beats as the rest of the old                must also reset the attached AXI ports.
        burst.
   15   A job retired from the queue had no tag    medium   The tag is pushed in PUSH_CONFIG and stored   queue_full, desc_errors
        for its completion record, because its                 in the queue entry.
        descriptor was never read.
   16   A flush with one record unread and 16      medium   Each push reserves a completion entry, the    queue_full
        jobs queued needed 17 places in a                      FIFO has 32 entries, and a push without a
        16-entry completion FIFO.                              free entry is refused.
   17   An abort written while its job completed   high     The abort names the job by its tag and is     not built (abort); the rule is
        ended the next job instead.                            ignored if that job no longer runs.           in the interface specification
   ==== ========================================== ======== ============================================ ===============================
