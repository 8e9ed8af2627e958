===========================
Matane-MIMO Verification
===========================

1. Testbench
============

The top-level testbench drives the block only through its ports. An APB
master writes templates and pushes jobs, an AXI slave memory serves both read
masters and the write master from the reference model's memory image, and a
tracker follows every burst and write beat at the ports. A scoreboard checks
each completion record as software pops it. Once no job is running, it runs
the bit-true C model over every job that ended OK and compares every output
byte with the image. The bytes written by a job that an abort, a flush or
its deadline ended are compared when its record is popped. The testbench
is plain SystemVerilog with classes and tasks. Verilator builds it from
dv/tb/tb.f, which includes rtl/mtn_mimo.f, with every RAM in registers,
and runs every test. The simulator builds it from dv/tb/tb_macros.f, which
adds MTN_RAM_MACROS and the register-file model, so that its runs take the
RAMs as they are synthesized, and runs the tests that section 8 names. The
model and the testbench's own C are linked in both.

The components are listed below.

.. table:: Testbench components

   ======================= =======================================================
   File                    Role
   ======================= =======================================================
   tb_top.sv               clock, resets, block, components, watchdog, reset checks
   mtn_ports_if.sv         block ports and filter commit, with the monitor modport
   mtn_apb_bfm.sv          APB4 master with reads, writes and refused accesses
   mtn_axi_mem.sv          AXI4 slave for rd0, rd1 and wr over the memory image
   mtn_axi_rd_port.sv      one read port of the memory
   mtn_tracker.sv          open bursts, byte ownership, abort watch, measurements
   mtn_coverage.sv         cover points of section 10
   mtn_tb_pkg.sv           model imports, register map, shared run state
   mtn_job.sv              template, descriptor, memory layout, covariance spans
                           and scenario of a job
   mtn_scoreboard.sv       completion records, group reports and model comparison
   mtn_tb_downlink.c       downlink leakage, power and precoder columns from the
                           written samples
   mtn_tb_covariance.c     pivot steps of a span's factor attempts in the model
   mtn_test_lib.svh        job tasks (template load, push, collect, abort, flush)
   mtn_tests.svh           detection and register tests, test selection
   mtn_tests_control.svh   abort, flush, drain, deadline, bus error and reset tests
   mtn_tests_inverse.svh   Neumann, matched filter and auto mode tests
   mtn_tests_downlink.svh  downlink tests
   mtn_abort_smoke.svh     abort_smoke
   mtn_abort_geometry.svh  abort_geometry
   mtn_tests_gaps.svh      gain above one, exact expiry, block reset, throughput
   mtn_tests_cover.svh     bus_errors_decerr and uplink_modes
   mtn_tests_weak.svh      erased_gain_column
   mtn_tests_irc.svh       interference-rejection combining tests
   mtn_tests_maxlog.svh    maxlog
   mtn_tests_limits.svh    lead_zero, bursts_in_flight and irc_factor_remaining
   ======================= =======================================================

A test is chosen with ``+TEST=name`` and its random choices with
``+SEED=n``. Stimulus that is drawn in SystemVerilog (geometry, layout,
memory timing, abort points) comes from a small generator of the
testbench's own, so a seed gives the same case in every simulator. Channels,
symbols and noise are drawn by the model from the job's seed, which is the
run seed times 1,000 plus the job's tag. Every run that reaches the end of
its test prints one line that starts with ``PASS:`` or ``FAIL:``, and a
failing run ends with ``$fatal`` and a non-zero exit. A run that an
assertion of the block stops before its end prints its ``FAIL:`` line from
a final block.

2. Memory Model
===============

The memory model runs in one of two modes. The fixed mode returns the first
beat of every read burst 200 cycles after its address handshake and every
write response 200 cycles after the last beat of its burst. It serves
bursts in order and never lowers a ready while it has room. Every run
starts in the fixed mode, and it is the mode of every measurement in
section 4.

The random mode draws a latency per burst from 20 cycles up to a bound
that the test draws (100 to 500 cycles in random and mixed_random, 100 to
400 cycles in the abort, deadline, bus error and auto mode tests). It
returns read bursts of different IDs in any order with their beats
interleaved, answers write bursts of different IDs in any order, and keeps
the order of bursts of one ID. It also drops ARREADY, AWREADY, WREADY and
every R and B valid at random, with a duty that the test draws between 40%
and 95%. In both modes each port accepts up to 64 outstanding bursts. A
test can also hold back every B response for as long as it needs, and raise
the number of outstanding bursts that the write port accepts.

Error responses (SLVERR) are injected on every read or write burst that
touches a chosen address range. A write burst that is answered with an
error is not written to the image. For the reset tests the model can hold
ARREADY, AWREADY and WREADY high through its reset and into the first cycle
after it, so that a valid raised in that cycle would be taken at once.

The model and the tracker check the following rules on every burst, and
any violation fails the test:

* AxLEN is at most 15, AxSIZE is 64 bytes and AxBURST is INCR.
* The address is beat aligned and the burst does not cross a 4 KB boundary.
* WLAST is set on the last beat of its burst and on no other.
* Strobes are known, and every strobed byte carries known data.
* An AR, AW or W that is not taken keeps its payload until the ready.
* Every R beat belongs to an open burst of its ID, and every B response to
  an outstanding write burst.

Write data may arrive ahead of its address. Data reaches the image through
the model's beat functions, so each byte written is counted.

3. Checks on Every Test
=======================

Each test runs the checks below on every job it pushes.

.. table:: Checks on every job

   ========================= =====================================================
   Check                     How it is made
   ========================= =====================================================
   Bit-exact outputs         the model compares every LLR, antenna sample and
                             report byte of each job that ends OK, or that runs
                             on under deadline_flag_only, with the image
   Written exactly once      the model finds every requested byte written once,
                             and the bytes of other jobs written since the counts
                             were cleared must account for every other mismatch
   Writes inside the job     every strobed byte of every W beat lies inside the
                             records or reports of the job whose descriptor was
                             fetched last
   No write on refusal       a job refused by its descriptor, or by a read error
                             on it, has no byte of its records or reports written
   Partial outputs           every byte that a job ended ABORTED, FLUSHED or
                             DEADLINE_MISS wrote into its records and reports
                             was written once and holds the model's value
   Completion record         tag known, status as expected, groups, retries,
                             failures and flags 0 to 4 as the model predicts,
                             flags 0 and 1 agreeing with the counts, flag 5 clear
                             except on a flag-only DEADLINE_MISS, flags 6 and 7
                             as the model's covariance spans give them
   Covariance spans          with reports on, byte 48 of every report equal to
                             the model's and bytes 49 to 63 zero, also in jobs
                             without IRC
   Group reports             with reports on, group index, retries and failed
                             groups adding up to the record, every output byte
                             of a failed group zero
   Deadline                  a record other than DEADLINE_MISS seen within the
                             job's deadline, DEADLINE_MISS seen after it
   Ports idle at a fetch     no read burst open, no write burst awaiting B and no
                             W beat unpaired when the next descriptor is fetched
   Abort sequence            no new AR (a descriptor AR excepted) or AW from 3
                             cycles after the abort cycle until the next
                             descriptor fetch, and WSTRB = 0 on every W beat
                             first presented from 4 cycles after it
   Every push completed      every pushed job has its record by the end of the
                             test, and at least one job's output was compared
   Watchdog                  the test fails when it runs past its own cycle
                             budget
   Ports in reset            pready, every AXI valid and every AXI ready low
                             while rst_ni is low, and no control output unknown
                             after it
   APB timing                every access completes after exactly one wait
                             state, and no read returns unknown bits
   ========================= =====================================================

A group without the failed flag has been inverted in the model without
failure, and the bit-exact comparison then shows that the block agrees.
A job that ends ABORTED, FLUSHED, or DEADLINE_MISS without running on is
compared byte by byte when its record is popped. The model runs only the
groups into which the job wrote a byte, and each written byte of a record
(LLRs or antenna samples) or report must have been written once and hold
the value that the model gives for its address. A byte that was not
written is accepted in any record or report, the last one included, as the
Matane-MIMO Interface, section 10.6, allows. The outputs of a BUS_ERROR job
are undefined and are not compared. The bytes of every job that ends early
are also counted, so the next comparison of a job that ended OK accounts
for them.

Record times come from polls of COMPLETION_COUNT, which see a record up to
about 20 cycles late, and a push is stamped when its APB write returns, a
few cycles after the block took it. A DEADLINE_MISS record is therefore an
error only when it is seen 4 or more cycles before the deadline ends.

Flags 6 and 7 and the covariance counters are taken from byte 48 of the
model's report of each group, which holds the retries of the group's span
and whether the span failed. A span whose first group shows retries r
owes r restarts to COV_RETRY_COUNT, and a failed span owes two, the
restarts with r = 1 and 2 before the third underflow (Matane-MIMO
Interface, section 11.5). Every group of a failed span owes one to
COV_FALLBACK_COUNT. The IRC tests read both counters after every job and
compare them with what the jobs that ended OK owe them. After a job that
ends early the counters are read again and taken as the new start,
because the model cannot say how far such a job got.

The abort watch starts at the abort cycle of the Matane-MIMO Interface,
section 10, which for an error response is the second cycle after a
failing R beat and the cycle after a failing B response. An ABORT write starts it
one cycle after its access phase when it names the job that the tracker
saw fetched, and a flush always starts it there. In
deadline_running it starts at the expiry of the running job, counted from
the push stamp.

4. Measurements
===============

Measurements are taken at the ports with the memory in the fixed mode. Each
is printed as ``MEASURE name value limit PASS|FAIL``, and a value outside
its limit fails the test. The measurements, their limits and the tests
that take them are listed below.

.. table:: Measurements

   ========================== ========================================= ============ =====================
   Name                       From, to                                  Limit        Tests
   ========================== ========================================= ============ =====================
   job_cycles                 descriptor AR handshake on rd1, rising    230,000      use_case_1,
                              edge of irq_o (JOB_DONE enabled)                       use_case_2,
                                                                                     use_case_2_k3,
                                                                                     use_case_2_matched,
                                                                                     neumann_fallback_slot,
                                                                                     downlink_slot, irc_slot,
                                                                                     irc_neumann
   filter_ready_max and _mean last estimate beat of a group on rd1,     250, 450,    as job_cycles,
                              the group's filter commit                 1,000 or     irc_retry_gating
                                                                        1,200
   re_latency_max and _mean   last sample or layer-symbol beat of the   64           use_case_1,
                              RE on rd0, W handshake of the beat with                use_case_2,
                              the last byte of its record                            use_case_2_k3,
                                                                                     use_case_2_matched,
                                                                                     m1_qpsk_s12,
                                                                                     downlink_slot, irc_slot,
                                                                                     irc_neumann, irc_m1
   cov_to_estimate_span0      last covariance beat of span 0 on rd1,    2,660        irc_slot,
                              first estimate beat of group 0 on rd1                  irc_neumann
   ..._started_in_restart     groups of a retried span whose first      0            irc_retry_gating
                              estimate AR lies between the restart and
                              the new attempt's due time
   ..._behind_restart         filter_ready_max over the groups from the 1,200 + F(N) irc_retry_gating
                              first one that started before a restart
   ..._llr_misses             LLRs of an IRC job at R = N0 I outside    0            irc_identity
                              the agreement with its plain twin
   ..._sinr_error_centi_db    worst SINR difference from the plain twin 10           irc_identity
                              where its SINR is above 0 dB, in 0.01 dB
   ..._failed_groups          groups of an IRC job that failed or were  0            irc_inr30,
                              not whitened                                           irc_inr40,
                                                                                     irc_inr50
   ..._whitening_error_milli  largest entry of L^-1 (R + load I) L^-H   62.5         irc_inr30,
                              - I over the spans, by the model, R as                 irc_inr40,
                              read, in thousandths                                   irc_inr50
   ..._sinr_accuracy_centi_db largest difference of a layer's mean      20           irc_inr30,
                              reported SINR from the double IRC path,                irc_inr40,
                              in 0.01 dB                                             irc_inr50
   ..._fallback_groups        groups of failed spans by byte 48         odd groups   irc_saturate
   abort_to_next_descriptor   abort cycle, AR handshake of the next     L + B + 16   abort_outstanding,
                              descriptor on rd1                                      seed 1
   abort_to_record            abort cycle, poll that finds the record   L + B + 16   abort_outstanding,
                              of a job aborted with none queued                      seed 1
   ..._to_next_descriptor     abort cycle in the geometry step, AR      L + B + 16   abort_geometry,
                              handshake of the next descriptor on rd1                irc_abort
   ..._leakage_db             worst ratio over users and groups of      at least     use_case_4,
                              signal to leakage through H^T P           35 dB        downlink_slot
   ..._power_error_db         worst deviation over groups of the        0.1 dB       use_case_4,
                              precoder power from power_target                       downlink_slot
   group_interval_mean        last sample beat of the first RE of       2% above the throughput
                              consecutive groups on rd0, mean over the  largest
                              middle three quarters of the slot         interval of
                                                                        Matane-MIMO
                                                                        Interface,
                                                                        section 7.4
   queued_expiry_to_record    expiry cycle P + d + 1 of a queued job,   19           deadline_exact
                              cycle in which its record is written
   ..._excess                 largest excess of an LLR's difference     0            maxlog
                              from the double path's max-log value
                              over 1.5 codes plus 2% of that value
   ..._least_region           fewest compared LLRs in one decision      at least 8   maxlog
                              region of one bit
   ..._job_cycles             descriptor AR handshake on rd1, rising    serial bound lead_zero
                              edge of irq_o (JOB_DONE enabled)          of section
                                                                        5.1
   rd0_in_flight_max,         AR handshakes less R beats with RLAST on  at least 16  bursts_in_flight
   rd1_in_flight_max          the master, the largest count over the
                              test's jobs
   ========================== ========================================= ============ =====================

The filter-ready limit is 250 cycles in use_case_2, 1,200 cycles in
irc_slot and irc_retry_gating, 450 cycles in irc_neumann and 1,000 cycles
in every other test. The throughput runs print job_cycles against the
230,000-cycle limit at S = 6 and as a reported figure at other group
sizes, and fail when group_interval_mean lies more than 1% below the
smallest interval of the Matane-MIMO Interface, section 7.4. The downlink
names start with the name of the measured job (uc4_job0, uc4_job1 or
downlink_slot). The abort_geometry names give the place of the abort in the
geometry step and its abort cycle counted from the descriptor beat on rd1
(for example abort_geometry_middle_beat14_to_next_descriptor). The IRC
names start with the name of the job or pair (irc_abort_mid,
identity_neumann_k2 or gating_lead_span1). The maxlog names start with the
modulation (maxlog_64qam_excess), and each modulation also reports its worst
difference with the double value at which it occurred and its count of
compared LLRs in every region.

The readiness of a span's L^-1 cannot be seen at the ports. Its target of
2,300 cycles from the last covariance beat (Matane-MIMO Interface,
section 11.7) is bounded instead by the first estimate beat of the span's
first group. The estimate walker issues that group once the L^-1 is ready
or due within FACTOR_LEAD, so the beat follows the L^-1 by at most the
memory latency of 200 cycles, and by the 160 covariance beats of span 1
that the in-order memory may return first. This gives 2,660 cycles at
N = 64. The bound holds only where nothing else holds the group back,
which is span 0 at job start, because the groups of later spans wait for
the estimate lead. The later spans are printed as information.

A restart of a span's factorization holds every group of the span that
has not started until the new attempt is due (Matane-MIMO Interface,
section 11.4). The model gives the fewest cycles from a span's last
covariance beat to its L^-1 under the factor unit's schedule, every
attempt counted, and the due time is the last covariance beat on rd1 plus
that figure, less FACTOR_LEAD. The restart itself is not seen at the
ports, and the model's figure for the failed attempts omits the loop of
each step through its pivot and roots, so it places the restart several
hundred cycles early. The restart is therefore bounded from the first
group of the span that starts ahead of the due time. That group started on
the first attempt's count, which had reached FACTOR_LEAD. The count also
covers the copy of N rows of L^-1 after the last step, and an underflow
ends the attempt in its steps, so the restart comes at most
FACTOR_LEAD - N cycles after that start. From then, plus 8 cycles for the
walker to see the restart, until the due time no group of the span may
send its first estimate AR. At FACTOR_LEAD of N or less no group may start
ahead of the due time at all. The groups that started before the restart
are printed with their filter-ready times. They and the groups behind them
in the job may exceed the filter-ready limit by one attempt (Matane-MIMO
Interface, section 11.4), so they are held to 1,200 cycles plus the
attempt bound F(N) of the Covariance Factor Arithmetic, 2,945 cycles at
N = 64, and the groups before them to 1,200 cycles.

The check proves at the ports that the walker stopped starting groups of
the span at the restart and held them for the new attempt. It does not
show the count itself, nor when the L^-1 became ready, and it relies on
the model's schedule for the due time. The bit-exact LLRs show that every
group used the L^-1 of the final attempt.

5. Tests
========

The tests below form the regression of make test-top. Each runs on seed 1,
except random and mixed_random (seeds 1 to 8 and 1 to 4), abort_random
(seeds 1 to 4), and abort_outstanding, deadline_queued, deadline_running,
bus_errors_outstanding, auto_mixed and irc_mixed (seeds 1 and 2). Unless a
row says otherwise, a job uses Cholesky mode, group reports are on and the
memory is in the fixed mode.

5.1 Detection and Registers
---------------------------

The detection and register tests are listed below.

.. table:: Detection and register tests

   ================= ==================================================== =========================================
   Test              Stimulus                                             Checks beyond section 3
   ================= ==================================================== =========================================
   smoke             N 16, M 2, S 6, T 2, K 24, QPSK                      job cycles against the job's deadline of
                                                                          200,000
   use_case_1        N 64, M 16, S 6, T 14, K 3,276, 256-QAM, SNR 30 dB   job_cycles, filter_ready (1,000) and
                                                                          re_latency
   random            three jobs queued back to back, random N, M, S,      none
                     per-layer modulation, T 1 to 3, first subcarrier,
                     K up to 3S with a short last group, SNR 10 to 35 dB,
                     skewed bases and padded strides, reports on or off,
                     random memory
   es_half           Es 0.5, noiseless, N 16, M 4, S 4, 64-QAM            no LLR sign error against the symbols
   m1_qpsk_s12       N 64, M 1, S 12, T 2, K 48, QPSK                     re_latency with 2-byte records
   collinear         layers 0 and 1 share a channel, SNR 60 dB            at least one retry or failed group
   zero_column       channel of layer 1 all zero                          erased-layer flag, mask bit 1 in every
                                                                          report, every LLR of layer 1 zero
   saturate_256qam   strong noiseless channel, N 32, M 4, 256-QAM         a quarter or more of the LLRs at +-127
   template_commit   template 0 rewritten and committed, and then staged  each queued job runs with its pushed
                     without commit, while jobs that use it are queued    snapshot, staging reads back, live copy
                                                                          and COMMIT not readable
   queue_full        16 jobs behind a running one, then 17 unread         17th push refused with PUSH_REFUSED and
                     records and 15 more pushes                           QUEUED unchanged, push refused at 32
                                                                          reservations, accepted after one pop
   desc_errors       each descriptor and template check failing alone,    DESC_ERROR or BUS_ERROR, the descriptor
                     an undefined inverse mode (4 to 7), a read error on  burst only, the IRQ bits, ERROR_COUNT
                     the descriptor                                       and JOB_COUNT, then a good job
   bus_errors        SLVERR on one sample beat, then on one LLR write     BUS_ERROR, READ_ERROR or WRITE_ERROR,
                                                                          ERROR_COUNT, then a good job
   bus_errors_decerr DECERR on the descriptor, on one sample beat, on one as bus_errors, and as desc_errors for
                     estimate row and on one LLR write                    the descriptor
   write_resp_hold   B held while a job of N 64, M 8, T 4, K 240 writes,  64 bursts awaiting B at the peak, no AW
                     with the memory open to 128 bursts, until 64 bursts  then, no record, BUSY and no error IRQ
                     await B and 4,000 cycles more. Then B held 4,000     while held, record after the last B,
                     cycles past the last W beat of a job of N 32, M 5    queued descriptor not read before it, one
                     with a job queued behind it                          B per burst, ERROR_COUNT 0
   reset_mid_traffic reset of block and memory while LLRs are written,    reset values, fresh job passes, no open
                     then QUIESCE with a job queued and a reset of the    burst at QUIESCED, queued job not
                     block alone                                          started
   apb_after_reset   APB access in the first cycle after each of three    read, write and refused access served
                     resets                                               normally
   random_init       smoke from a random initial state of the block       as smoke
   maxlog            N 32, M 2, S 6, T 2, K 96, Cholesky, SNR 28 dB,      every LLR whose double value lies within
                     llr_scale 1/256, one job each of 16-, 64- and        +-127 within 1.5 codes plus 2% of the
                     256-QAM on both layers                               max-log value of the double path of its
                                                                          RE, at least 8 such LLRs in every
                                                                          decision region of every bit
   lead_zero         one lead field at one and then at zero, each run     both runs bit exact with their records
                     after a reset, each field in turn: SAMPLE_LEAD and   within the serial bound below
                     both halves of ESTIMATE_LEAD and IRC_LEAD. N 64,     (_job_cycles), the same cycles from the
                     M 4, S 6, T 2, K 24, 16-QAM, no deadline,            push and from the descriptor request to
                     Cholesky, or Neumann k = 2 without fallback for the  the record and the same bursts on each
                     Neumann halves, spans of 2 for IRC_LEAD              read master in both, the register reads
                                                                          back as written
   bursts_in_flight  every lead at its largest value: Cholesky at M 1,    rd0_in_flight_max and rd1_in_flight_max
                     S 2, T 1, K 24, QPSK and N of 16, 32 and 64, an IRC  over the jobs, each job's largest counts
                     job of N 64, M 1, S 2, T 1, K 12 with one-group      printed as reported figures
                     spans, and a sample-bound job of N 64, M 2, S 12,
                     T 8, K 48, 16-QAM
   idle_random_init  300 idle cycles without APB access after the reset   no assertion fires from the first cycle
                     from a random initial state, then smoke              after the release, then as smoke
   ================= ==================================================== =========================================

A lead of zero acts as a lead of one beat, so a walker may wait for the
application to take every earlier beat before each sample burst or group.
The record bound of lead_zero therefore counts every step of the job one
after the other. These are the descriptor read (L + 16 cycles), for an IRC
job the fetch and factor of each span (L plus its beats plus 2,300), for
each group its spacing (16M, or 336 cycles for IRC at N = 64), L, the
estimate fetch at 0.64 beat per cycle and the filter-ready limit (1,000,
or 1,200 for IRC), every sample burst with L + 16 cycles at three bursts
per 24-beat chunk, and the RE latency of 64 cycles with the last write
response (L). Each wait gets 16 cycles more for the registers of the
walkers, the read engine and the application, which the interface does not
give. With L = 200 the bound is 11,584 cycles for the plain jobs and 18,824
for the IRC jobs. A job without its record by then is reported with its
bursts on each read master, and block and memory are reset for the next
run. The two runs of a field use the same job, memory image and register
writes after a reset of block and memory, with the memory in order at
200 cycles, so a zero lead that does not act exactly as a lead of one
shows as a difference in cycles or bursts. The other half of ESTIMATE_LEAD
or IRC_LEAD keeps its reset value in both runs.

bursts_in_flight holds the largest count on each read master over its jobs
to the target of the requirements. The estimate-bound jobs load read
master 1, the sample-bound job read master 0. Every lead is at its largest
value, because the SAMPLE_LEAD reset of 208 beats covers only 13 bursts of
16 beats.

5.2 Abort, Flush and Deadlines
------------------------------

The tests of the early-end rules of the Matane-MIMO Interface, section 10,
are listed below. Their long job has N 64, M 8, S 6, T 4, K 240 and
64-QAM. The job queued behind it has N 32, M 5, S 4, T 2, K 22 and mixed
modulation, so a filter or pipeline left over from the first would show in
the second's outputs.

.. table:: Abort, flush and deadline tests

   ====================== =============================================== =========================================
   Test                   Stimulus                                        Checks beyond section 3
   ====================== =============================================== =========================================
   abort_outstanding      an abort with no job running, then the long     ABORT_IGNORED only for the first abort,
                          job aborted with bursts open on every port and  ABORTED, next job bit exact, ports idle,
                          a job queued, with bits 31:16 of the tag set    ERROR_COUNT and JOB_COUNT, ABORT not
                          and a second abort of the same tag, then the    readable, abort_to_next_descriptor and
                          long job aborted with none queued. Random       abort_to_record on seed 1
                          memory on seed 2
   abort_random           six rounds on random memory, a random uplink    ABORTED, or OK with ABORT_IGNORED set
                          job aborted at its descriptor fetch, in its     exactly when the completion won, next
                          estimates, in mid-stream of its writes, or      job bit exact, ports idle after every
                          with every output written, each point once and  round
                          then at random
   abort_late             a job of N 16, M 4, K 16 timed alone, then      ABORTED or OK with ABORT_IGNORED to
                          aborted at 17 offsets from -8 to +8 cycles      match, the job behind always bit exact,
                          around its completion with a job queued, then   both outcomes seen, the queued job's
                          an abort that names a queued job                abort ignored
   abort_meets_error      abort written as the AR of a sample burst with  ABORTED and not BUS_ERROR, READ_ERROR
                          an SLVERR beat is taken                         set, next job bit exact, ports idle
   abort_smoke            six rounds of a job of N 64, M 16, K 96 and     ABORTED, next job bit exact, next
                          256-QAM aborted 1,500 to 4,900 cycles after its descriptor within 488 cycles of the
                          push, with a job of N 32, M 4 queued. The last  ABORT write in the fixed rounds
                          three rounds on random memory
   abort_geometry         a job of N 64, M 8 aborted at each cycle from   ABORTED and nothing moved or written
                          the descriptor beat on rd1 to 40 cycles after   for an abort up to the end of the
                          it, then in each candidate first and last cycle step, a run of 16 to 18 abort cycles
                          of the geometry step and in its middle cycle,   with one record time, the next job bit
                          each with a job of other N and M queued         exact, the abort bound of section 4
   flush_full             15 unread records, the long job running, 16     31 records within 20 cycles of the
                          queued and a 17th push refused, flush with      flush, every flushed job FLUSHED with
                          every port busy, then a push right after a      its tag, STATUS idle, ports idle,
                          second flush                                    ERROR_COUNT 17, FLUSH reads 0, the
                                                                          later push not flushed and bit exact
   drain_pushes           the long job and three queued, DRAIN set and    pushes refused with PUSH_REFUSED,
                          three pushes at random times, then a flush      DRAINED and its IRQ, STATUS idle, a job
                          written together with DRAIN                     after DRAIN is cleared, CTRL keeps
                                                                          DRAIN after the flush, job FLUSHED
   deadline_queued        the long job and a queued job without           each expired job retired within 20
                          deadline, then two queued jobs of deadline      cycles of its expiry, in expiry order,
                          2,000 and 1,200, with deadline_flag_only clear  DEADLINE_MISS, its IRQ bit,
                          and then set. Random memory on seed 2           DEADLINE_MISS_COUNT, the others bit exact
   deadline_running       the long job with a deadline of 2,000 to 3,000  DEADLINE_MISS, flag 5 only in the
                          cycles and a job queued, with                   flag-only run, all outputs bit exact in
                          deadline_flag_only clear and then set. Random   that run, IRQ bit, DEADLINE_MISS_COUNT,
                          memory on seed 2                                next job bit exact, ports idle
   bus_errors_outstanding SLVERR on one sample beat, one estimate beat    BUS_ERROR, READ_ERROR or WRITE_ERROR,
                          and one LLR write of the long job, random       another burst open when the error is
                          memory                                          seen, next job bit exact, ports idle,
                                                                          ERROR_COUNT 3
   reset_abort_flush      reset of block and memory 0 to 6 cycles into an no AR or AW handshake in the first
                          abort, and again during a flush, with every     cycles after the reset, reset values,
                          port busy and the memory readies held high      a fresh job bit exact after each
   deadline_exact         a job of N 16, M 4, K 16 timed alone, then      OK exactly when the record would be
                          pushed with deadlines 2 below to 1 above its    written by P + d, DEADLINE_MISS and its
                          record cycle, then three queued jobs behind     IRQ bit otherwise, same timeline up to
                          the long job with deadlines 1,500 to 1,502      the last B, queued record between
                                                                          P + d + 1 and P + d + 20 and at the
                                                                          same delay in every round
   reset_block_alone      reset of the block alone, memory untouched, 0   no open burst at the reset, APB read
                          to 3 cycles after QUIESCED in mid-traffic and   and memory readies in the first cycle,
                          after an abort with every port busy, 0 to 12    no AXI valid or response in it, reset
                          cycles into a flush of two queued jobs while    values, a fresh job bit exact after
                          quiesced, and after an ignored ABORT            each
   ====================== =============================================== =========================================

5.3 Inverse Modes
-----------------

The inverse-mode tests are listed below. Each checks the mode used, the
fallback bit and the divergent bit of every group report against the rule
of the Matane-MIMO Interface, section 4.4, applied to the phi that the
group reports, together with record flags 3 and 4 and FALLBACK_COUNT.

.. table:: Inverse-mode tests

   ===================== ================================================ =========================================
   Test                  Stimulus                                         Checks beyond section 3 and the rule
   ===================== ================================================ =========================================
   auto_rule             N 64, M 2, S 2, K 600, 16-QAM. A Cholesky probe  phi of every group equal to the probe's
                         run reads every group's phi, and auto runs       in the run on the bound, every group
                         follow with a at the smallest phi the bound      Cholesky below the bound, at least one
                         allows and tau on the bound, a one step lower,   run with both Neumann and Cholesky
                         and tau one step below the bound                 groups
   auto_mixed            as auto_rule with random modulation and SNR 15   Neumann and Cholesky groups in one job
                         to 35 dB, a at the lowest level the bound
                         allows, random memory
   auto_n16_m16          auto, N 16, M 16, S 6, K 36, 64-QAM, default tau bound not met, every group Cholesky
                         and a
   neumann_fallback_slot use case 1 slot in Neumann mode, k = 2, with     at least one fallback, job_cycles and
                         fallback                                         filter_ready (1,000)
   neumann_zero_diag     Neumann, noiseless zero channel column, N 16,    layer 1 alone erased in every group as
                         M 4 without fallback and N 32, M 3 with it       in zero_layer_uplink, no group failed,
                                                                          phi below 0xFFFF in every group, and
                                                                          with fallback at least one group kept
                                                                          on the series
   zero_layer_uplink     noiseless, fallback off, one zero channel column every LLR of a layer with a zero column
                         in every third group and two in the third after: zero and its mask bit set, some LLR of
                         k = 2 at N 64, M 4, S 4, K 24, 16-QAM (one       every other layer nonzero, failed bit
                         column only), k = 3 at N 32, M 3, S 6, K 36,     exactly when every column is zero, the
                         QPSK, and matched filter at N 64, M 2, S 4,      record's erased-layer flag and failure
                         K 36, 64-QAM                                     count. Zero columns are read from the
                                                                          estimates in memory
   erased_gain_column    a copy of layer 0's channel column at 2^-7 in    erased-layer mask of the block and of the
                         place of one other column in every odd group,    model equal to the layers whose diagonal
                         SNR 40 dB, fallback off: k = 2 at N 16, M 2,     of A, formed from the estimates in
                         S 4, K 24, 16-QAM and k = 3 at N 64, M 4, S 6,   memory, is at the series floor, a layer
                         K 36, 64-QAM, both with llr_scale 1/64, matched  with a column not zero erased in every
                         filter at N 32, M 2, S 4, K 24, QPSK, and a      odd group, LLRs zero in erased layers
                         downlink job of k = 2 at N 32, M 4, S 6, K 24    only, the SINR of layer 0 in the block's
                         with alpha 0                                     and the model's reports at most 0.5 dB
                                                                          above the leak bound, the power ratio of
                                                                          G_00 to G_0w, that bound 3 dB or more
                                                                          below the SINR of a zeroed K column in
                                                                          the M 2 jobs, record flag 2, failed
                                                                          groups and the six counters
   neumann_k3            Neumann k = 3, N 16, M 8, S 4, K 32, SNR 40 dB,  every group on the series
                         then terms 0 and 1 at N 32, M 4
   matched_filter        N 64, M 4, K 30, 64-QAM, and N 32, M 7, K 14     every group on the matched filter
                         from subcarrier 1,000
   gls_uplink            N 16, M 2, S 6, QPSK, a Cholesky job of K 24,    every group of each job in its own mode
                         T 2 and a Neumann job (k = 2) of K 12, T 1,
                         queued back to back, the gate-level test
                         (Matane-MIMO Synthesis Results, section 9)
   use_case_2            use case 1 slot in Neumann mode, k = 2, without  no fallback, job_cycles, filter_ready
                         fallback                                         (250) and re_latency
   use_case_2_k3         as use_case_2 with k = 3                         as use_case_2, filter_ready (1,000)
   use_case_2_matched    as use_case_2 in matched filter mode             as use_case_2, filter_ready (1,000)
   neumann_k3_mu         neumann_k3's first job with mu_min 1.03, then    layers left unerased at k = 3, so mu
                         the same channel in Cholesky mode and with       above 1, with nonzero LLRs, zero LLRs
                         k = 2                                            in erased layers, every layer erased
                                                                          in the other two jobs, flag 2
   uplink_modes          12 short jobs, each mode at N of 16, 32 and 64,  the inverse-mode rule
                         M 1 to 4, T 1, k 2 or 3, fallback in every
                         other job, a = 2.0
   ===================== ================================================ =========================================

5.4 Downlink
------------

The downlink tests are listed below. The power target of a downlink job is
N times 18,000,000 (an RMS of 3,000 per sample part) unless a row says
otherwise.
alpha is zero in use_case_4, downlink_slot, downlink_singular and
zero_layer_downlink, and in
the other tests it is the noise field of the job's SNR (25 dB unless
drawn). downlink_erased_report sets alpha to zero in its first and third
jobs.

.. table:: Downlink tests

   ====================== ==================================================== =========================================
   Test                   Stimulus                                             Checks beyond section 3
   ====================== ==================================================== =========================================
   use_case_4             two uplink jobs (N 64, M 8, K 48, 64-QAM) and two    leakage and power of each downlink job
                          downlink jobs (N 64, M 8, T 4, K 60) in one queue
   downlink_slot          N 64, M 8, S 6, T 14, K 3,276                        job_cycles, filter_ready (1,000),
                                                                               re_latency, leakage and power
   downlink_modes         12 jobs, each mode at N of 16, 32 and 64, M from 1   the inverse-mode rule of section 5.3
                          to 16, random S, T and K, k 2 or 3, fallback in
                          every other job, a = 2.0, skewed layouts
   downlink_singular      zero channel column (N 16, M 4) and collinear users  at least one retry or failed group in
                          (N 32, M 2)                                          each, zero samples in failed groups
   downlink_saturate      N 16, M 4, K 36 with power target 2^32 - 1, then     at least one sample part at full scale,
                          N 32, M 3 with a power target of zero                then every sample byte zero
   zero_layer_downlink    zero columns and fallback as in zero_layer_uplink,   precoder column fitted to the samples
                          T 3: k = 2 at N 64, M 4, S 6, K 36 (one or two       below 10^-6 of the group's power
                          columns), k = 3 at N 32, M 4, S 6, K 36 (one), and   exactly for the layers with a zero
                          matched filter at N 64, M 2, S 4, K 36 (one or both) column, failed bit exactly when every
                                                                               column is zero, leakage and power of
                                                                               the other layers within 0.05 dB of the
                                                                               bit-true model's, power within 0.1 dB
                                                                               of the target
   downlink_erased_report three jobs, T 2: k = 2 at N 64, M 8, S 6, K 24 with  every group report against the model
                          fallback off and Cholesky at N 64, M 6, S 6, K 24,   field by field, the model's mask equal to
                          each with a zero channel column of layer 1 in every  the zero columns or to all M layers of a
                          group, and Cholesky without diagonal loading at N    failed group, record flags 0 to 5,
                          16, M 5, S 4, K 20 with one zero column in groups 1  groups, retries and failed groups against
                          and 4, which fail                                    the model, flag 2 set exactly when a
                                                                               report has a nonzero mask, the increments
                                                                               of the six counters, and no antenna
                                                                               sample byte unlike the model
   mixed_random           four jobs, each uplink or downlink, random mode, N,  the inverse-mode rule for every job
                          M, S, T, K, first subcarrier, k, fallback, a and     with reports
                          tau, reports on or off, random memory
   ====================== ==================================================== =========================================

5.5 Throughput
--------------

make test-throughput runs one full slot (N 64, T 14, K 3,276, 256-QAM,
SNR 30 dB, fixed memory) for each inverse mode (Cholesky, Neumann with
k = 2 and 3, matched filter, and auto with the largest tau and a), each
group size of 2, 4, 6 and 12 and each M of 16 and 8, and one more slot in
matched filter mode at S = 2 and M = 10, 41 runs in all. Each run is
checked as any other job and measures job_cycles and group_interval_mean.
The expected interval of a run is derived as in the Matane-MIMO
Interface, section 7.4, including the bank turnover, which sets the
interval at S = 2 for M of 8 and 10.
The 41 runs took 24 minutes on three cores of a loaded machine, so they
stay outside make ci.

5.6 Interference-Rejection Combining
------------------------------------

The tests of the Matane-MIMO Interface, section 11, are listed below. An
IRC job has two interferers at an INR of 20 dB, a covariance that the
model estimates from the DMRS residuals with diagonal loading, and
cov_load_step 0x0040, unless a row says otherwise. A plain twin is a plain
uplink job built from the same seed, geometry and interference, so that
its samples and estimates equal those of its IRC job, and the test checks
this in the image before it compares the two. Every IRC test reads both
covariance counters after each job (section 3).

.. table:: Interference-rejection combining tests

   ==================== ==================================================== =========================================
   Test                 Stimulus                                             Checks beyond section 3
   ==================== ==================================================== =========================================
   irc_identity         four pairs of an IRC job with R = N0 I and no        the same inputs in both jobs, every group
                        interferer and its plain twin of the same seed, SNR  whitened, _llr_misses and
                        20 dB, T 2: Cholesky at N 64, M 8, S 6, K 48, spans  _sinr_error_centi_db, erased-layer mask
                        of 4, Neumann k = 2 at N 32, M 4, S 4, K 32, spans   and mode used equal in every group
                        of 3, Neumann k = 3 at N 64, M 4, S 6, K 36 and
                        matched filter at N 16, M 2, S 6, K 36, spans of 2
   irc_slot             N 64, M 16, S 6, T 14, K 3,276, 256-QAM, SNR 30 dB,  every group whitened, span 0 requested
                        spans of 8                                           before any estimate, every span read
                                                                             once, job_cycles, filter_ready (1,200),
                                                                             re_latency and cov_to_estimate_span0
   irc_neumann          irc_slot in Neumann mode, k = 2, without fallback    as irc_slot with filter_ready (450), no
                                                                             fallback
   irc_retry            a covariance that needs one retry at N 64, M 4, S 4, spans retried once in the first job and
                        T 2, K 32, then one that needs two in Neumann mode   twice in the second, none failed, flag 6
                        at N 32, M 4, S 4, T 2, K 24, spans of 2             set and flag 7 clear, COV_RETRY_COUNT up
                                                                             by the restarts the reports show,
                                                                             COV_FALLBACK_COUNT unchanged
   irc_fail             N 32, M 4, S 4, T 2, K 32, spans of 2, a covariance  a failed span, flags 6 and 7, both
                        that fails every retry, and its plain twin with the  counters, byte 48 of every failed group
                        same interference                                    not whitened and with retries 2, its LLRs
                                                                             and report bytes 0 to 47 equal to the
                                                                             twin's
   irc_bus_error        SLVERR on one covariance beat of span 0 and on the   BUS_ERROR and READ_ERROR, ports idle,
                        last beat of span 1, then a clean IRC job            ERROR_COUNT, the clean job bit exact
   irc_desc_errors      reset values of the IRC registers, IRC_LEAD and      word 9 and writes to the counters
                        FACTOR_LEAD written and read, template word 8 read   refused, DESC_ERROR with the descriptor
                        back, then each IRC check failing alone (downlink,   burst only, the plain job bit exact,
                        span_length 0 and 17, covariance_base and            ERROR_COUNT and JOB_COUNT
                        span_stride off by 32 bytes), a plain job with
                        span_length 31, cov_load_step 0xFFFF and unaligned
                        words 9 and 10, and a good IRC job
   irc_abort            an IRC job of N 64, M 8, S 6, T 4, K 240, spans of   ABORTED, the next job bit exact, ports
                        4, aborted with a covariance burst of span 0 open,   idle, _to_next_descriptor
                        and again with a later span's covariance open after
                        its first write beat, each with a plain job of other
                        N and M queued
   irc_retry_gating     N 64, M 8, S 6, T 4, K 96, spans of 4, a covariance  _started_in_restart of every retried
                        that needs one retry, at the reset FACTOR_LEAD and   span, filter_ready (1,200) before the
                        at FACTOR_LEAD 0                                     first group held by a restart and
                                                                             _behind_restart from it, every span read
                                                                             once
   irc_spans            spans of 16 at N 32, M 4, S 4, T 1, K 139 (16, 16    every group whitened, every span read
                        and 3 groups, the last group of 3 subcarriers), and  once
                        spans of 1 at N 16, M 2, S 5, T 2, K 32
   irc_n16              N 16, Cholesky at M 4, S 6, K 60, spans of 3, and    every group whitened, every span read
                        Neumann k = 2 at M 8, S 4, K 32, spans of 2          once
   irc_m1               M 1, N 64, S 12, K 48, QPSK, spans of 2, and matched every group whitened, re_latency
                        filter at N 32, S 4, K 24, 256-QAM, spans of 3
   irc_auto             auto, N 64, M 2, S 2, T 1, K 600, 16-QAM, spans of   the inverse-mode rule on the whitened
                        8, a at the lowest level the bound allows and tau on phi, Neumann and Cholesky groups in the
                        the bound                                            job
   irc_modes            13 jobs of T 1, M 1 to 4, S 4, K 9 to 24 and spans   the inverse-mode rule, every group
                        of 1 to 3: matched filter, Neumann, Cholesky and     whitened
                        auto at N of 16, 32 and 64, k = 3 at N 32 and both k
                        at N 64, fallback in every other job, a = 2.0
   irc_mixed            five jobs queued back to back, one IRC, one plain    the inverse-mode rule, byte 48 and flags
                        uplink and one downlink job and two more in an order 6 and 7 as the covariance kind gives
                        drawn per seed, of random N, M, S, T, K, first       them, JOB_COUNT, ERROR_COUNT, the
                        subcarrier, mode, k, fallback and layout, random     retry, failure, fallback and deadline
                        memory. An IRC job has 1, 2 or 4 interferers at 5    counters and both covariance counters
                        to 20 dB INR, a covariance estimated, true, N0 I or  after each record
                        built for one retry, two retries or failure, and
                        spans of 1 to its group count, and one in four has
                        6 to 17 groups at T 1. A plain uplink job has such
                        interference or none
   irc_inr30,           two interferers at 30, 40 or 50 dB INR, SNR 30 dB:   no group failed or unwhitened, flag 7
   irc_inr40,           Cholesky at N 64, M 4, S 6, K 48, 64-QAM, spans of   clear, flag 6 set exactly when a span
   irc_inr50            4, Neumann k = 3 with fallback at N 32, M 4, S 4,    retried, COV_FALLBACK_COUNT unchanged,
                        K 32, 16-QAM, spans of 3, and Cholesky at N 16,      COV_RETRY_COUNT up by the retries of
                        M 4, S 4, K 32, 256-QAM, spans of 2, T 2             byte 48, _failed_groups,
                                                                             _whitening_error_milli and
                                                                             _sinr_accuracy_centi_db
   irc_saturate         odd spans that saturate: the working L^-1 in         byte 48 of 0x08 (0x0A for the input
                        attempt 0 at N 16 (Cholesky, M 4, S 4, K 32) and     word) on odd spans and 0x01 on even
                        N 64 (Neumann k = 2, M 4, S 6, K 36), and an input   ones, flag 7, flag 6 only for the input
                        word above the largest diagonal at N 32 (Cholesky,   word, COV_FALLBACK_COUNT up by the odd
                        M 4, S 4, K 32, cov_load_step 0x4000), which         groups and COV_RETRY_COUNT by the
                        saturates in attempt 1. T 2, spans of 2, each with   retries, LLRs and report bytes 0 to 47
                        its plain twin                                       of the odd groups equal to the twin's
   gls_irc              Cholesky at N 16, M 2, S 6, T 1, K 24, QPSK, spans   span 1 retried once and none failed, flag
                        of 2, a covariance that needs one retry in span 1,   6, both counters, every group whitened
                        the gate-level IRC test (Matane-MIMO Synthesis
                        Results, section 9)
   irc_factor_remaining Cholesky at M 2, S 4, T 1, K 8, 16-QAM, one span,    the model's attempt 0 ends at step r and
                        cov_load_step 0x3467, and a covariance of 20,000 on  attempt 1 passes, byte 48 0x03, no
                        every diagonal word, (32767, -32768) at row r and    assertion of the block fails
                        column 3, zero elsewhere and e_R = 12: N 32 with
                        r = 14, then N 64 with r = 14, 30 and 46
   ==================== ==================================================== =========================================

In irc_factor_remaining the failing pivot lies late in attempt 0, and the
block's assertions on the factor unit's remaining count (Covariance Factor
Arithmetic, section 12.2) run through the copy-out of attempt 1.


6. Unit Testbenches
===================

Each unit testbench drives one unit, or two units that work together, at
their ports and checks them against a reference of its own. make test-units
builds each one in Verilator and runs seeds 1 and 2, and make
test-units-sim runs seed 1 of each in the simulator. The testbenches of
the DMA, the Gram array, the filter former, the Neumann unit, the
covariance factor unit and the whitening array build their RAMs from the
register-file model under MTN_RAM_MACROS. The Neumann unit,
the former and the Gram array also run at the reduced layer counts of the
layout and the lint, as unit-neumann_m8, unit-neumann_m4, unit-former_m8,
unit-gram_m8 and unit-gram_m4, with seed 1 in Verilator and in the
simulator. The build sets the testbench parameter MaxM, which is passed on
to the unit, and every sequence keeps M at or below MaxM, so a sequence
given below at M = 16 runs at M = MaxM against the same reference and
limits. The filter application runs in the same way at the 16 antennas and
4 layers of its layout, as unit-apply_n16m4, with N also kept at or below
MaxN and a downlink RE checked as N/MaxM blocks of MaxM antennas each. The
covariance factor unit and the whitening array also run at MaxN = 16 as
unit-cov_n16 and unit-whiten_n16, where every job has N = 16. The
testbenches are listed below.

.. table:: Unit testbenches

   ================== ======================= ============================================= ===========================
   Target             Units                   Reference and checks                          Described in
   ================== ======================= ============================================= ===========================
   unit-regs          registers and scheduler stubs of the descriptor port and datapath,    Registers, section 7
                                              records, counters, deadlines, abort, flush
   unit-dma           DMA                     AXI memory with reordering and errors, every  DMA, section 8
                                              byte written once, abort sequence and bound
   unit-gram          Gram array and H buffer C reference, A within 1 LSB of double         Gram Array Arithmetic,
                                              precision, H buffer writes and reads, clears  section 7
   unit-chol          Cholesky array          C reference, L against double precision,      Cholesky Array Arithmetic,
                                              retries, pivot underflow, interval 256        section 9
   unit-former        filter former           C reference and double precision, Cholesky    Filter Former Arithmetic,
                                              and inverse groups mixed, downlink groups     sections 10 and 11
   unit-apply         filter application      integer reference of every output, bank       Filter Application,
                                              constants, pacing, throughput                 section 10
   unit-demap         SINR and demapper       C reference of every record and report,       SINR and Demapper
                                              back-pressure, reset in mid-job               Arithmetic, section 9
   unit-neumann       conditioning monitor    C reference of every route and output row,    section 6.1
                      and Neumann unit        latency and interval
   unit-normalizer    precoder normalizer     C reference of beta, samples and reports,     Precoder Normalizer
                                              beta accuracy                                 Arithmetic, section 11
   unit-ram_macros    RAM wrapper on register reference array at 21 shapes, reads after     section 6.2
                      files                   writes, across rows, unknown output after a
                                              cycle without a read
   unit-ram_flops     RAM wrapper on          the same testbench without MTN_RAM_MACROS     section 6.2
                      registers
   unit-ram_collision RAM wrapper on register a read and a write of one word in one cycle,  section 6.2
                      files                   which the wrapper's assertion must stop
   unit-cov           covariance factor unit  C reference of every L^-1 word and buffer     section 6.3
                                              field, span counters, remaining count,
                                              latency, clears
   unit-whiten        whitening array         C reference of every H~ beat, slot write and  section 6.4
                                              slot message, buffer reads and releases
   ================== ======================= ============================================= ===========================

The DMA testbench also aborts eight jobs while ARREADY or AWREADY is held
low and the skid entry behind the AR or AW register is full, twice for each
engine alone and twice for all three at once, runs a short job after each
and fails when an engine has dropped no skid entry by the end of the run.

6.1 Conditioning Monitor and Neumann Unit
-----------------------------------------

The testbench (dv/unit/neumann) drives A and G rows into the monitor as the
Gram array sends them and takes the rows that the monitor routes to the
Cholesky array, to the former and through the Neumann unit. Its reference
(neumann_check.c) is written from the Conditioning Monitor Arithmetic and
the Neumann Unit Arithmetic. Every inverse row is compared bit for bit
(tag, flags, w_exp, shift and every entry of Y and K), and every row on the
Cholesky and former routes must carry its A or G row and its group's tag.
For groups that are not divergent, Y and K must be within 1/256 of double
precision. phi must be within M/512 plus phi/256 of its double-precision
value.

The sequences are listed below.

.. table:: Monitor and Neumann unit sequences

   ================ ==============================================================
   Sequence         Stimulus and checks
   ================ ==============================================================
   latency          N = 64, M = 16, k = 2, no fallback, one group per 64 cycles.
                    Fixed-route row latency at most 1 cycle, first A row to last
                    inverse row at most 70 cycles
   interval         M = 16 back to back in every mode. At most 256 cycles per
                    group on the series, last A row to last Cholesky row at most
                    17 cycles
   random           12 jobs of random N, M, mode, k and fallback with random
                    readiness and gaps on every port
   divergence       phi on both sides of 1, with and without fallback, k = 2 and
                    3, zero diagonal entries. Below M = 8 a group of nearly
                    collinear columns is added, because an i.i.d. channel at
                    N = 32 is seldom divergent there
   floored          one and two diagonals at or below the floor in k = 1, 2 and
                    3 without fallback, with and without noise, and a group
                    with every diagonal floored
   auto             C(N, M) on both sides of tau a and phi on both sides of a
   clear            clears during input, series and output, each followed by a
                    clean job, with no state left after the clear
   auto square      N = M = 16 in auto mode with the largest tau and a
   ================ ==============================================================

The run fails if no group was failed, fallen back, divergent, not divergent,
sent to the series by auto mode, sent to the Cholesky array by auto mode,
or above a with the bound met. It also fails if any of k = 1, 2 and 3 saw
no group with exactly one erased layer or no group with exactly two.

6.2 RAM Wrapper
---------------

The testbench (dv/unit/ram) builds the RAM wrapper at 21 shapes side by
side. Nine are the shapes of the block's RAMs. Seven are edge shapes that
map to register files, with part columns, two to seven rows of tiles and
depths of 48, 192 and 448. Five stay in registers, three because they hold
at most 4,096 bits and two because they are deeper than 64 words but not a
multiple of 64. unit-ram_macros compiles the testbench with MTN_RAM_MACROS
and the register-file model, and unit-ram_flops without, so both mappings
run the same sequences from the same seed.

Every RAM is compared with a reference array in the cycle after each read,
under the read rules of the Matane-MIMO Synthesis Results, section 4. No
sequence reads the word that it writes in the same cycle. The register-file
model in dv/macros, which the gate-level run also uses, drives X on its
output after a cycle without a read and on a read of the word being
written. Under MTN_RAM_MACROS the simulator run checks that the output is
unknown in every cycle after one without a read. Verilator has no X, so its
runs skip that check. The sequences are listed below.

.. table:: RAM wrapper sequences

   ========= ===================================================================
   Sequence  Stimulus
   ========= ===================================================================
   fill      every word written in order and read back in the next cycle
   random    6,000 cycles with a write in 60% and a read in 75% of them. A
             quarter of the reads are at the address written in the cycle
             before, and a quarter in another row of tiles than the read
             before
   sweep     back-to-back reads up and down the whole RAM, then to and fro
             across each row boundary
   gap       150 reads, each followed by 1 to 6 cycles with read_en low in
             which the word just read and others of its row are written, and
             then a read of the same word
   ========= ===================================================================

The run fails on any mismatch and when a RAM is built from registers where
register files were expected, or the other way round. Under MTN_RAM_MACROS
it also fails unless exactly 218 register files are built and each of them
is written and read. Every RAM must check at least 4,000 reads and 200
reads of a word written in the cycle before, a RAM of more than one row of
tiles at least 200 reads in another row than the read before, and a RAM of
register files in the simulator at least 500 cycles of unknown output.
Reads past the last word are not made, because the wrapper's assertions
forbid them.

unit-ram_collision and unit-sim-ram_collision run the same testbench with
``+collision``, which makes the first RAM read and write one word in one
cycle. The run passes only when it ends on the failure of
ram_no_collision.

6.3 Covariance Factor Unit
--------------------------

The testbench (dv/unit/covariance) sends covariance beats to the unit as
the DMA does, span s only once cov_taken_o has reached s, and reads and
releases the L^-1 buffers as the whitening array does. Its reference
(cov_check.c) is written from the Covariance Factor Arithmetic. Each
covariance is drawn in double precision, either as noise with interferers
or from a chosen eigenvalue spectrum, and stored as the words of the
Matane-MIMO Interface, section 11.3. The words that the unit must ignore
(above the diagonal, the imaginary part of the diagonal and the bits of
word 15 of row 0 above e_R) are random. The reference factors the stored
words. A covariance that must retry once, retry twice or fail is found by
scanning its smallest eigenvalue, from 64 down to 2^-26 of the others and
of either sign, through the reference.

Every word of every span is read once through the read port and compared
bit for bit, including the zeros above the diagonal and the all-zero
buffer of a failed span. Random reads of both held buffers, of chunks past
N and of buffers whose other buffer is being written are mixed in, so that
a buffer rewritten before its release is found. Reads of rows past N and
of a buffer that is not valid, and cannot become valid within a few
hundred cycles, must return zero. The other checks are listed below.

.. table:: Covariance factor unit checks

   ================== ==========================================================
   Port or figure     Check
   ================== ==========================================================
   linv_info_o        span, exponent, retries and failed of the reference when
                      the buffer becomes valid, unchanged until the release
   linv_valid_o       span s only in buffer s mod 2 and only after span s - 2
                      was released, cleared within a cycle of the release
   linv_ready_o       never decreases, counts a span in the cycle its buffer
                      becomes valid
   cov_taken_o        never decreases, at least linv_ready_o, counts a span
                      only after its last beat
   cov_retry_o        as many pulses for the span in the R buffer as the
                      reference has retries
   factor_remaining_o all ones until the span has all its beats and a free
                      buffer, then F(N) counted down by one per cycle to zero,
                      reloaded with F(N) at each attempt. After a retry it may
                      hold for at most 17 cycles per retry. The span must be
                      ready by the cycle that any reading gives
   latency            last beat, or the release that frees the buffer, to
                      linv_ready_o at most 2,300 cycles at N = 64 without
                      retry, and at most F(N) per attempt plus 4 from the
                      cycle in which the unit was also idle
   job_clear_i        no buffer valid, both counters zero and the remaining
                      count all ones after the clear
   reference          every L^-1 of the reference, and every L^-1 read from the
                      unit with the exponent it gives, within 1/32 +
                      kappa/1024 of whitening its loaded covariance in double
                      precision (kappa the product of the largest diagonals
                      of the matrix and its inverse), and every range that
                      the arithmetic states
   ================== ==========================================================

The sequences are listed below. Each job draws its span_length, which the
unit does not use.

.. table:: Covariance factor unit sequences

   ============ ================================================================
   Sequence     Stimulus
   ============ ================================================================
   latency      one span at N = MaxN on an idle unit, read at full rate and
                released at once
   stream       eight spans back to back through both buffers
   random       six spans at every N with 30% gaps on the beats, reads in 40%
                of the cycles, fetches up to 200 cycles late and releases up
                to 3,000 cycles late in random order
   illcond      five spans of two to eight strong, partly aligned interferers
                at every N
   retry        spans that retry once, retry twice and fail among spans that
                do not, at every N
   inr-growth   at every N, two spans each of 1, 2 or 4 interferers at 30, 40
                and 50 dB INR, and two spans whose L^-1 grows 2^9 to 2^10 over
                its diagonal without retry, none of which may saturate
   saturation   at every N and a load step of 65,535, spans whose L^-1 grows
                past the range of n_cj in attempt 0 and a span with a word
                beyond its largest diagonal, which must fail by saturation
                with retries 0 and below 2, among spans that do not
   large-load   load steps of 4,096 to 65,535, which scale the loaded matrix
                down, with a zero covariance
   no-load      load step 0, where every underflow fails the span
   edge         diagonal, zero and full-scale covariances with e_R over its
                whole range, words of -2^15 included
   clear        clears in the beat stream, in the factorization, during a
                retry and with both buffers held, each followed by a clean job
   window-wait  load step 0x3467 and span_length 4, spans with 20,000 on
                every diagonal word, (32767, -32768) at row 16b + 14 and
                column 3 and e_R = 12, whose attempt 0 underflows at step
                16b + 14 while the next lane window is being filled, and a
                well-conditioned span. N = 32 has b = 0, N = 64 has b = 0, 1
                and 2, and attempt 1 of each must pass
   plain        a job with irc_enable clear, after which the unit must stay
                idle for 3,000 cycles
   mixed        four random jobs
   ============ ================================================================

The spans of the growth and saturation sequences are built as L L^H with
an integer L, in which a chain of rows with a diagonal of 4 each leans on
the row before by about 110. The pivots of the chain stay at 2^-10 of the
largest diagonal and are exact, and every link grows the column by about
2^4.8. The run prints the latency of the first span, the worst latency at
N = 64 and the largest L^-1 growth of the INR spans as MEASURE lines, and
fails if no span retried, failed or saturated, no chain was built, no
buffer was released before the one of the previous span, no remaining
count was seen or no read of zeros was made.

6.4 Whitening Array
-------------------

The testbench (dv/unit/whiten) sends H beats to the array as the DMA does
and stands in for the L^-1 buffer ports of the covariance factor unit. Span
s appears in buffer s mod 2 after a random delay once span s - 2 has been
released, and its buffer is cleared by the release and by job_clear_i. Read
data follows the read by one cycle and is random in every other cycle and
for a failed span. Its reference (whiten_check.c) is written from the
Whitening Array Arithmetic and takes the L^-1 words as given. They are the
double-precision L^-1 of a drawn covariance in the format of the
Covariance Factor Arithmetic, arbitrary words of the 18-bit range with any
exponent the factor unit can give, or the identity. The words above the
diagonal are random, because the array must not use them. Channels are
drawn at an SNR of -5 to 35 dB against the span's noise, at full scale,
near zero and as zero, with random words in the layers at or above M.

The checks are listed below.

.. table:: Whitening array checks

   ================ ============================================================
   Port             Check
   ================ ============================================================
   h_o              every beat bit for bit (seq, row, last, irc and data), rows
                    in antenna order and groups in sequence order, held while
                    h_ready_i is low
   hbuf_write_*     every write bit for bit against b or H in the slot of the
                    oldest unfinished group, rows of b in the order 15 down to
                    0, then 31 down to 16, and so on, no write in a plain job
   bdone_o          one message per group in group order, with seq, slot,
                    exponent and norm_shift of the reference, only after every
                    row of the slot is written, held while bdone_ready_i is
                    low, none in a plain job
   linv_read_*      no read of a buffer that is not valid, no read in a plain
                    job, rows below N
   linv_release_o   one release per span, only of a valid buffer and only
                    after every beat of the span's groups has been taken
   job_clear_i      no output valid after the clear
   reference        in double precision at the fixed scale of H~, H~ within
                    1/2 of L^-1 H and b 2^exponent within half its LSB of
                    L^-H H~, and B within that rounding plus the propagated
                    rounding of H~ of R^-1 H where no entry of H~ was clamped
   ================ ============================================================

The sequences are listed below.

.. table:: Whitening array sequences

   ============ ================================================================
   Sequence     Stimulus
   ============ ================================================================
   plain        20 groups at every N without IRC, with gaps and back-pressure
   schedule     at N = MaxN and M of 1, 8 and 16, and at M = 16 for every
                smaller N: a span of six groups, each sent once the one
                before has its message, then six groups back to back in one
                span and in spans of one, L^-1 valid before the first beat,
                no back-pressure
   random       two jobs at every N with random M, span length and span kinds,
                gaps on the beats, back-pressure on both outputs and L^-1 up
                to 400 cycles late
   failed       every second span failed, at every N
   span-1       one group per span, every fifth span failed
   span-16      37 groups in spans of 16 with a short last span
   full-scale   arbitrary L^-1 words and full-scale channels at every N
   unit-factor  the identity with an exponent that gives H~ = H
   weak         channels of a few LSB
   late-factor  L^-1 up to 3,000 cycles after the first beats of its span
   clear        clears in the H~ stream, with the message port stalled and
                with a failed span, each followed by a clean job
   ============ ================================================================

The schedule sequence prints, as MEASURE lines, the latencies from the last
H beat to the last H~ beat and to the message of the first group of the
span and the worst of the later ones, their H~ and B issues, and the group
intervals back to back, which are the figures of the Whitening Array
Arithmetic, section 10.3. The run fails if no group arrived before its
L^-1, no buffer was released or no message carried a negative norm_shift.

7. Reference Model Tests
========================

make test-model builds the model on its own and runs its self-test, the
soft mapper's self-test, the check of its double path against NumPy, and
the accuracy test, which make test-accuracy also runs alone. Their parts
are listed below.

.. table:: Reference model tests

   ===================== =============================================================
   Part                  Checks
   ===================== =============================================================
   self-test             the image check finds wrong, stray and doubly written bytes
   (mtn_model_test.c)    in uplink and downlink jobs. Bit-true K and W follow the
                         double path within 10^-3, L L^H and the reciprocals match
                         within 10^-4, and the SINR at 20 dB (N = 64, M = 8) is
                         within 0.2 dB. Corner channels, refused descriptors and the
                         undefined inverse mode give their status. phi follows the
                         double path within 1% plus 2 LSB. The series for k = 1, 2
                         and 3 follows it within 10^-3 and keeps noiseless QPSK
                         signs. With one or two zero columns in some groups, in
                         uplink and downlink and for k = 1, 2 and 3, the other
                         layers match bit for bit the series run without the
                         erased layers and follow the double path within 10^-3,
                         the erased rows and the erased columns of Y are zero,
                         and only a group whose columns are all zero fails. A
                         weak column at the floor erases its row, and its column
                         of K in the other rows equals the product of their Y
                         rows with its G column, with at least one entry not
                         zero. A zero column leaves phi to the other rows (within
                         0.02 of the double path), and a group whose columns are
                         all zero reports phi 0xFFFF and divergent. Fallback
                         takes exactly
                         the divergent groups, and auto mode follows the bound and
                         phi. Downlink samples and beta follow the double path,
                         failed groups and a zero target write zeros, and the
                         downlink figures from the image match the bit-true path.
                         A downlink zero column in Neumann k = 2 and in Cholesky
                         sets bit 1 of every group's mask and flag 2, a failed
                         group sets the bits of all M layers, a full channel and
                         a zero target set none, and the double path gives the
                         same masks.
                         The bit-true max-log value of every bit equals a search
                         over the labelled NR points within 2^-12 over the whole
                         coordinate range of QPSK to 256-QAM, and the search
                         equals the nested form in the inner region of each
                         bit. At N = 32, M = 2, 28 dB and llr_scale 1/256 the
                         bit-true LLRs of 16-, 64- and 256-QAM follow the double
                         path within 1.5 codes plus 2% in every region.
                         80 random jobs in every mode and both directions, and a
                         full slot, check clean against the model's own expected
                         image
   soft mapper           the PIC soft mapper and the decoder priors. TanhTable,
   (mtn_soft_test.c)     CountRecip, K_q and R_q follow their definitions. recip
                         lies within 2^-15 of 2^34 / xm for every xm, and every t
                         of every prior_scale and code lies within
                         128 sech^2(x_low / 512) dx + 0.5 LSB of 2^16 tanh(L / 2),
                         with dx = 0.5 + 2^-15 x. At the same t as the expectation
                         over every point of the constellation, xb lies within
                         2^10 (d + (2^q - 1 + d) / 2R_q) / sqrt(N_q) + 0.5 LSB and
                         e within 2^16 (2v + 2^(2q - 18)) / N_q + 0.5 E / K_q + 0.5
                         LSB, where d = (2^q + q - 3) 2^-17 + 2^(q - 18) bounds
                         the mean, v = p + 2 (2^q - 1) d + d^2 the variance of a
                         coordinate and p the second moment (E = 173,478).
                         Zero priors and a zero scale give e = 2^16, xbar = 0 and
                         constants of exactly one. Saturated priors give the
                         point, e = 0 and the constants of RhoMin, and -128 maps
                         as -127. 256-QAM priors favouring the outer points give
                         e above 2^16 and constants of exactly one. Over every r
                         the constants keep their formats and the relative
                         errors of the Soft Mapper Arithmetic, section 7.1. In 16
                         jobs of decoder priors the bit-true xbar, e, rho and
                         constants follow the double path within these bounds
                         carried through the t errors. The double mean and
                         variance match the expectation over every point within
                         10^-12. Decoder priors are zero at sigma_A = 0, agree in
                         sign with the sent bits at the Gaussian rate within five
                         standard errors, and priors from an earlier job follow
                         the ratio of the two scales
   double path           A, the Cholesky factor and the inverse, the series inverses,
   (test_double.py)      the routes of every mode and the downlink precoder and beta
                         against NumPy, within a relative error of 10^-9
   accuracy, use case 3  bit-true SINR within 0.2 dB of the double path at SNR 0, 20
   (mtn_accuracy_test.c) and 35 dB for N of 16, 32 and 64 and M of 2 to 16 with
                         N >= 2M, in Cholesky mode and, over the groups with phi
                         below 1, for the matched filter and k = 2 and 3. A zero
                         column erases only its own layer
   accuracy, Neumann     4,000 random groups per N and M. The mean of phi matches
   tail                  M (M - 1) / (N - 1), and ||Theta_k A||_F^2 <= phi^k holds in
                         every group. The share of groups whose ||Theta_k A||_F^2
                         exceeds (C(N, M) / p)^k has a 99% upper limit below p, for p
                         of 0.5, 0.1 and 0.01
   accuracy, use case 4  downlink at N 64, M 8, S 6, T 14, K 120 with alpha 0, in the
                         double and the bit-true path. Leakage at least 35 dB, power
                         within 0.1 dB and user gains within 0.1 dB
   ===================== =============================================================

7.1 Interference-Rejection Combining
------------------------------------

The IRC tests build their jobs with the model's scenario builder. It adds
up to four interferers to the samples, at INR of 20, 15, 10 and 5 dB
unless a test names a stronger first one, each on a Rayleigh channel of its
own, and writes the covariance of every span
in the layout of the Matane-MIMO Interface, section 11.3. The covariance
is estimated from the DMRS residuals of the span with diagonal loading, or
is the true interference-plus-noise covariance, or N0 I from the
template's noise field. On the odd spans it can instead be built to need
one retry, to need two retries or to fail every attempt, or to saturate.
A working saturation comes from a tridiagonal R whose factorization is a
fixed point of the integer arithmetic: every pivot from the second on is
the same, and a column of L^-1 grows by 5.0 a row, past 2^14 at 7 rows
below its diagonal. The exact factor of such a matrix would lose the
growth to rounding, because a chain that grows by g a row multiplies the
error of its pivots by g^2, so the words were found by a search over the
integer arithmetic. An input saturation comes
from the estimated words shifted down by two bits with R_10 at full
scale, above twice the largest diagonal. The bit-true path
runs the covariance factor, the whitening array and the former chain as
their arithmetic documents give them. The double path whitens with the
same span covariance and the loading of the attempt that succeeded. The
parts of the IRC tests are listed below.

.. table:: IRC tests of the reference model

   ===================== =============================================================
   Part                  Checks
   ===================== =============================================================
   double path           five IRC jobs (N 16 to 64, M 2 to 16, zero to four
   (test_double.py)      interferers, estimated, true and N0 I covariances, three
                         routes). The covariance read back from memory matches the
                         true one or N0 I within 0.75 LSB, and X, K, W and the SINR
                         against the true covariance match NumPy within 10^-9
   fields and samples    a downlink IRC job, span_length 0 or 17 and an unaligned
   (mtn_irc_test.c)      covariance_base or span_stride are refused. With
                         irc_enable clear, word 8 and descriptor words 9 and 10
                         change no output byte, and irc_enable alone changes no
                         sample or estimate. A build without interferers has the
                         plain build's samples
   covariance            span rows at the addresses of the layout. At N 16, 32 and
                         64, L^-1 R L^-H lies within 1/16 of I without retry.
                         Ignored covariance bits change no output, and a used bit
                         does
   job                   every group whitened, report byte 48 reads 1, no flag 6
                         or 7, and a changed byte 48 is found by the image check
   retries and failure   one retry, two retries and failure on the odd spans give
                         byte 48 of 0x03, 0x05 and 0x0C, flags 6 and 7 and the
                         restart and fallback counts. A retried span's L^-1 whitens
                         its loaded covariance within 1/16 of I, its ready time
                         lies between that of a span without retry and F(N) per
                         attempt, and the groups of a failed span equal the plain
                         job's bit for bit
   saturation            odd spans that saturate the working L^-1 in attempt 0 at
                         N 16 and 64 give byte 48 of 0x08 and flag 7 without flag
                         6. Odd spans with a word above the largest diagonal give
                         0x0A and flags 6 and 7 at cov_load_step 16384, and fail
                         by underflow with 0x0C at cov_load_step 16. The model
                         records the cause (input or working saturation, or
                         none), and the groups of a saturated span equal the plain
                         job's bit for bit
   ===================== =============================================================

The figures below are printed as MEASURE lines. A case outside its bound
prints its own FAIL line, and the test fails.

.. table:: IRC figures of the reference model

   ================================= ============================================ ==========
   Name                              Measured over                                Bound
   ================================= ============================================ ==========
   irc_sinr_worst_db                 mean layer SINR, bit-true against the double at most
                                     IRC path, five routes, N of 16, 32 and 64,   0.2 dB
                                     M of 2 to 16 with N/M >= 2, one, two or
                                     four interferers, SNR 0, 15 and 30 dB,
                                     estimated covariance (series routes over the
                                     groups with phi below 1)
   irc_inr40_sinr_worst_db           as irc_sinr_worst_db with the strongest      at most
                                     interferer at 30 and 40 dB and the others    0.2 dB
                                     5, 10 and 15 dB below it, SNR 10, 15 and
                                     30 dB at 30 dB INR, 20 and 30 dB at 40 dB
   irc_inr40_failed_spans            spans of those jobs that failed, by          0
                                     underflow or saturation
   irc_inr40_whitening_error         largest entry of L^-1 (R + load I) L^-H - I  at most
                                     over the factored spans of those jobs, R as  1/16
                                     read and the loading of the attempt that
                                     succeeded
   irc_inr40_retried_spans           spans of those jobs factored after a retry   reported
   irc_inr50_failed_spans            as irc_inr40_failed_spans at 50 dB INR and   0
                                     SNR 30 dB
   irc_inr50_sinr_worst_db           as at 40 dB, 50 dB INR and SNR 30 dB         reported
   irc_inr50_whitening_error         as at 40 dB, 50 dB INR and SNR 30 dB         reported
   irc_inr50_retried_spans           as at 40 dB, 50 dB INR and SNR 30 dB         reported
   irc_rejection_margin_db           mean SINR of the applied bit-true filters    at least
                                     against the true covariance, IRC less plain  10 dB
                                     MMSE, N 64, M 4, two interferers at 20 dB,
                                     SNR 10 dB, 48 groups
   irc_identity_llr_excess           largest abs(LLR_irc - LLR_plain) less        at most 0
                                     2 + abs(LLR_plain) / 32, R = N0 I, five
                                     routes, every N with M of 1 to 16 and
                                     N/M >= 2, SNR 10 and 30 dB
   irc_identity_sinr_db              reported SINR where the plain SINR is above  at most
                                     0 dB, same jobs                              0.1 dB
   irc_identity_mode_mask_mismatches groups whose mode or erased-layer mask       0
                                     differs, same jobs
   ================================= ============================================ ==========

The bounds are the targets of the Matane-MIMO Interface, sections 11.1 and
11.7. The rejection figure cannot be read from the block's reports, so it
is taken from the model's applied filters, which the bit-exact LLR
comparison ties to the block.

The sweeps above 20 dB extend the accuracy target to strong interferers.
Their SNRs keep the strongest interferer within 20 dB of the signal, so
that the samples do not clip. A case of these sweeps prints its line
without a FAIL of its own, and the figures fail instead. No span of a
covariance with interferers up to 50 dB may fail (Covariance Factor
Arithmetic, section 8). Most of these spans retry, because their smallest
pivots lie below the underflow limit, and a retried span is whitened with
a loaded covariance that the double path shares. The sweeps also check
that every L^-1 they factor keeps its parts within 18 bits with the
largest at 2^16 or above (Covariance Factor Arithmetic, section 10). The
reported SINR does not show a saturated L^-1, because the block computes
it in the whitened domain as if the whitening were exact. A copy of the model whose
working L^-1 word was clamped at 20 bits moved that SINR by at most
0.19 dB at 30 dB INR, while L^-1 R L^-H - I reached 0.7 to 162 in the
spans where the clamp acted, so the whitening error is the figure that
finds a saturated column.

8. Running
==========

The targets that run the tests are listed below. A test is judged by its
exit code, because an assertion of the block can stop it before its verdict
line. The commands of the simulator are kept in tools/.

.. table:: Make targets

   ================================== ==============================================
   Target                             Runs
   ================================== ==============================================
   make test                          test-model, test-units, test-units-sim,
                                      test-top and test-top-sim side by side, the
                                      top-level build and the whole-slot tests
                                      first
   make test-top                      every test of section 5 in Verilator, one make
                                      target per test and seed, side by side
   make build/top/TEST.SEED.done      one test and seed in Verilator (for example
                                      abort_random.3), once its .done file is
                                      removed, and build/top-sim/TEST.SEED.done
                                      the same in the simulator
   make test-top-sim                  the tests of TOP_SIM_TESTS in the simulator
   make use-case-1                    use_case_1 alone in the simulator
   make test-units, unit-NAME         unit testbenches in Verilator
   make test-units-sim, unit-sim-NAME unit testbenches in the simulator
   make test-model, test-accuracy     reference model tests
   make test-throughput               the runs of section 5.5 in the simulator,
                                      three side by side (THROUGHPUT_JOBS)
   make coverage                      line and branch coverage and the cover points
                                      of section 10 from the data of the Verilator
                                      runs of make test
   ================================== ==============================================

Verilator builds the top level once, with line coverage, the cover points
and ``--x-initial unique``, and runs every test with
``+verilator+rand+reset+2``. Each run writes build/top/TEST.SEED.log and
its coverage data beside it, and make prints its verdict and its MEASURE
lines with the test's name in front. The simulator's runs write
build/top-sim/TEST.SEED.log. In the simulator, random_init and
idle_random_init alone start the block from a random state. JOBS sets how
many runs go side by side.

The simulator is four-state and builds the RAMs from the register-file
model, so it alone sees an unknown value reach a port, a checked output or
an assertion. It runs the tests of TOP_SIM_TESTS, which need this:

* random_init, idle_random_init and the reset tests (reset_mid_traffic,
  apb_after_reset, reset_abort_flush and reset_block_alone), which check
  the ports and the reset values in and after each reset
* gls_uplink and gls_irc, the tests of the gate-level run
* smoke and a whole slot of each path through the RAMs (use_case_1,
  use_case_2, downlink_slot and irc_slot)
* seed 1 of mixed_random, irc_mixed and abort_random, whose jobs follow
  each other on random memory or end in aborts

The other tests run in Verilator alone, where an unknown value is a random
one. A stale RAM word then shows only where it changes a checked byte, and
the known checks of the RTL (MTN_ASSERT_KNOWN) cannot fail.

9. Limitations
==============

The known gaps of the tests are listed below.

* A gain mu above 1 shows at the ports only as a layer that mu_min above
  1 leaves unerased, because the group report carries no mu. neumann_k3_mu
  sees it so, and cannot tell by how much mu exceeds mu_min.
* In neumann_fallback_slot every one of the 546 groups is divergent at
  N = 64 and M = 16, so the whole slot falls back and no Neumann group is
  timed there. use_case_2 times Neumann groups with fallback disabled.
* auto_rule and auto_mixed rely on the tail of phi at N = 64 and M = 2, in
  which about 1% of the groups lie above the lowest level the bound allows.
  Both fail outright if no group qualifies.
* Deadline and record times come from polls of COMPLETION_COUNT, so the
  check that an OK record lies within its deadline can only err on the
  strict side. For the same reason a DEADLINE_MISS record written a few
  cycles before its expiry would pass there. deadline_exact takes the
  record cycle as the cycle before irq_o rises (JOB_DONE enabled) and
  checks the expiry cycle of a running job exactly. A queued job shows its expiry only through its record, which
  the interface allows up to 20 cycles late, so its exact cycle is checked
  as a constant delay across deadlines one cycle apart.
* reset_abort_flush resets block and memory together, because bursts are
  open in an abort and the reset rules then require the bus to be reset
  too. reset_block_alone leaves the memory as it is, and so resets the
  block only where no burst is open: once QUIESCED shows after traffic or
  an abort, and during a flush while quiesced. A block-alone reset inside
  the abort sequence is outside the interface and is not run.
* The throughput runs cover M of 16 and 8 and one run at M = 10. Other M,
  N of 16 and 32 and the random memory are not run for throughput. The
  claim-to-commit time at M <= 8 in the derived interval is an estimate,
  and no run measures it.
* downlink_saturate requires only one clipped sample part.
* zero_layer_uplink and zero_layer_downlink use exact zero columns with N0
  or alpha of zero. erased_gain_column covers a weak column whose diagonal
  is above zero but at the floor of the series. Its SINR bound holds only
  for a weak column collinear with a kept layer. The test asserts that the
  bound separates keeping column w of K from zeroing it only at M = 2,
  where one layer is kept, so in its k = 3 job the bit-exact comparison
  with the model is the check that is sure to tell the two apart. Column
  w of K reaches no downlink output, so its downlink job checks the
  erasure alone.
* The abort time bound is measured with the fixed memory only.
* The geometry step is located at the ports by the record time of the
  aborted job. The run of abort cycles that end the job at the end of the
  step is 17 cycles long in abort_geometry, one more than the step, and the
  ports cannot tell whether the extra cycle is the CHECK cycle before it or
  the START cycle after it. Both candidates for the first and for the last
  cycle are therefore run.
* The L^-1 time of a span is bounded at the ports for span 0 only, and
  only from above, by cov_to_estimate_span0 (section 4). The factor
  target of the Matane-MIMO Interface, section 11.7, is held to its
  value by the unit testbench of the covariance factor unit.
* irc_identity and irc_fail rest on the model drawing the same samples
  and estimates for an IRC job and its plain twin. The tests check this
  in the image and fail when it does not hold.
* irc_retry_gating takes the due time of a retried span from the model's
  copy of the factor unit's schedule, and places the restart by a bound
  from the first group that started ahead of it (section 4). A walker
  that started that group too early would move the bound with it.
* irc_auto relies on the tail of the whitened phi at N = 64 and M = 2, as
  auto_rule does on the plain phi, and fails outright if no group
  qualifies for the Cholesky array.
* In irc_inr40 and irc_inr50 every span is factored after a retry, so
  these tests check the loaded factorization. An attempt 0 of strong
  interferers without loading is reached at 30 dB only, in irc_inr30 and
  in the model's sweep.
* The reported SINR of an IRC group does not show a saturated L^-1, so the
  strong-interferer tests take the whitening of each span from the model's
  L^-1, which the block matches only as far as the bit-exact LLRs and
  reports show.
* _sinr_accuracy_centi_db leaves out every layer whose SINR word is 0xFFFF,
  above the range of the word. In irc_inr30 the 16 group layers of span 0
  of the N = 64 job lie there, so that job's figure covers span 1 only.
* The working saturation of irc_saturate comes from covariance words that
  make the factorization repeat exactly in the integer arithmetic. A change
  of that arithmetic moves the fixed point, and the odd spans may then
  factor without saturating. The test then fails on byte 48 rather than
  passing without the case.
* abort_smoke writes ABORT without starting the abort watch, so the checks
  for new requests and strobed W beats after the abort do not run in that
  test. Its bound uses the largest owed count of 272 beats rather than the
  count measured.

10. Cover Points
================

The cover points are covergroups of the testbench (dv/tb/mtn_coverage.sv).
They are sampled from the APB and AXI ports and from the testbench's own
description of each pushed job, and nothing inside the block is read. A job
is followed from its push on PUSH_DESCRIPTOR to the pop of its record. Its
run is counted from the cycle its descriptor AR is presented on rd1, its
descriptor phase ends with the descriptor beat, and its output bytes are
counted from the strobes of its W beats. The job points are sampled when
software pops a record with status OK, and the group reports of such a job
are read from memory at that time. make coverage collects the points over
every test of the regression, and a bin that no test hits fails it. Every
point and bin is listed below.

.. table:: Cover points

   ======================= =============================================== =============================
   Point                   Bins                                            Sampled
   ======================= =============================================== =============================
   direction               uplink, downlink                                record OK
   inverse_mode            matched, neumann, cholesky, auto_mode           record OK
   antennas                n16, n32, n64                                   record OK
   direction_mode_antennas every direction, inverse mode and N (24)        record OK
   layer_count             m1 to m16 (M)                                   record OK
   group_size              s2 to s12 (S)                                   record OK
   layer_modulation        qpsk, qam16, qam64, qam256 for each layer below record OK, uplink
                           M, and mixed for a job with more than one
   group_report            retry, fallback, divergent, failed,             each group report of a job
                           downlink_erased                                 whose record is OK
   llr_saturated           positive (+127), negative (-127)                record OK, uplink, from the
                                                                           strobed record bytes of its W
                                                                           beats
   channel_case            zero_column, collinear                          record OK
   channel_direction       uplink, downlink                                record OK of a singular
                                                                           channel
   singular_channel        channel_case by channel_direction (4)           record OK
   error_port              rd0, rd1, wr                                    R beat or B response not OKAY
   error_kind              slverr, decerr                                  as error_port
   bus_error               error_port by error_kind (6)                    as error_port
   error_target            descriptor, samples, estimates, outputs,        as error_port
                           covariance
   abort_phase             no_job, queued, descriptor, inputs, outputs,    ABORT write
                           responses, ending
   abort_at_completion     completed, aborted                              record of a job aborted in
                                                                           the responses phase
   deadline_expiry         queued, running, ran_on                         record DEADLINE_MISS
   flush_queue             empty, partial (1 to 15), full (16)             CTRL write with FLUSH
   flush_completions       free (0 to 31), full (32 reserved)              CTRL write with FLUSH
   flush_both_full         full (16 queued and 32 reserved)                CTRL write with FLUSH
   axi_backpressure        rd0_ar, rd0_r, rd1_ar, rd1_r, wr_aw, wr_w, wr_b every cycle
   axi_reorder             rd0, rd1, wr                                    R beat or B response
   span_length             one (1), two_to_fifteen (2 to 15), sixteen (16) record OK, IRC
   short_last_span         short (the last span has fewer groups)          record OK, IRC
   irc_inverse_mode        matched, neumann, cholesky, auto_mode           record OK, IRC
   irc_antennas            n16, n32, n64                                   record OK, IRC
   irc_mode_antennas       irc_inverse_mode by irc_antennas (12)           record OK, IRC
   span_retries            none, once, twice, failed                       each span of an IRC job whose
                                                                           record is OK
   back_to_back_spans      within_job, across_jobs                         record OK, IRC, and the
                                                                           descriptor AR of an IRC job
   abort_cov_fetch         first_span, later_span                          ABORT write
   ======================= =============================================== =============================

The abort phases are those of the Matane-MIMO Interface, section 10, as
seen at the ports, for the job that the ABORT write names. no_job means
that no pushed job with the tag is waiting for its record pop, and queued
that its descriptor AR has not been presented. descriptor lasts until the
descriptor beat is taken, inputs until the first strobed W beat of the job,
outputs until every byte of its records and reports has been strobed, and
responses from then until its record. ending is an abort of a job that has
already met an abort, a flush or an error response.

A queued job of flush_queue is one whose descriptor AR has not been
presented, whose deadline has not passed, and whose descriptor address is
aligned. The reserved count is the number of accepted pushes less the
records popped since reset (Matane-MIMO Interface, section 4.2).
deadline_expiry counts a record with flag 5 as ran_on, and otherwise as
running when the descriptor AR of the job was presented.

Back-pressure on AR, AW and W is a cycle in which the memory holds its
ready low against a valid. On R it is a cycle with no beat presented while
a burst of the port is partly returned. On B it is a cycle with no response
presented while a burst has waited for its response longer than the
memory's largest latency plus four cycles. The readies of R and B are
driven by the block and are not cover points. A reordered response is an R
beat of a burst that is not the oldest open burst of its port, or a B
response of a burst that is not the oldest one waiting.

A saturated LLR is a strobed byte of 0x7F or 0x81 in an LLR record of an
uplink job. downlink_erased is a downlink group report with a nonzero
erased-layer mask and the failed bit clear. The singular channels are the model's channel kinds of the
zero_column, collinear and downlink_singular tests.

The IRC points are sampled for uplink jobs with irc_enable set. A span's
retries come from byte 48 of the report of its first group, and a covered
span has its failed bit set or shows retries 0, 1 or 2. within_job is a
job in which the last covariance beat of span s + 1 came before the last
estimate beat of span s, so that the next span's factor overlapped the
whitening of the current one. across_jobs is an IRC job whose descriptor
is fetched right after that of another IRC job. abort_cov_fetch counts an
ABORT write that names the running IRC job while a covariance burst of it
is open on rd1, as first_span when every such burst is of span 0. A read error
is counted as covariance when its beat lies in a covariance span of the
running job.
