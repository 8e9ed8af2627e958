=============
Formal Proofs
=============

1. Design
=========

The filter application holds three filter banks. The former claims the bank
that the unit publishes as free, writes its coefficients and commits it with
the group constants. REs of that group then read the bank in the MAC array,
and the demapper reads its constants until it releases the bank, after the
last RE of the group has left the demapper. A bank must never be written
from its commit to its release, and every RE must read the bank committed
for its own group.

The proof runs on the RTL of mtn_apply elaborated at MaxN = 4 and MaxM = 2,
with every submodule as shipped. At that size an RE is one beat of four
antennas, the array has eight MACs and two four-input trees, and the output
FIFO keeps its ten entries. The harness (formal/mtn_apply_formal.sv) drives
every input freely within the interface contract of section 3 and asserts
the flags of section 2.

2. Properties
=============

Each property is a flag computed in the RTL under ```ifndef SYNTHESIS``. It
compares the unit's own state and pipeline with a record of the bank traffic
seen at the ports of the unit. Simulation checks every flag as a
concurrent assertion on every cycle, in the unit and top-level tests, with
the simulator and with Verilator. The proof asserts the same flags as
clocked single-expression assertions, because its front end reads no
sequence operators.

A bank is taken as claimed from the cycle after bank_claim_i until its
commit, and as held from the cycle after its commit until the cycle after
its release. The properties are listed below.

.. table:: Properties

   ===================== ================= ==========================================
   Property              Module            Statement
   ===================== ================= ==========================================
   write_into_claimed    mtn_filter_banks  every coefficient write that reaches the
                                           bank flops goes to a claimed bank, never
                                           to a free, committed or in-use one
   held_constants_kept   mtn_apply         the constants of a held bank are those
                                           of its own commit
   published_bank_free   mtn_filter_banks  the published bank is free, so a bank
                                           is claimed only when free
   free_bank_published   mtn_filter_banks  a bank is published whenever one is free
   slice_in_own_bank     mtn_apply         every slice in the array reads a held
                                           bank whose commit carried the slice's
                                           group, before that group's last RE has
                                           left, so commits are applied in order
   re_in_own_bank        mtn_apply         every RE at the output refers to such a
                                           bank, and the bank's constants belong to
                                           the RE's group
   pool_conserved        mtn_filter_banks  free, claimed and draining banks plus the
                                           entries of the commit queue add up to
                                           three
   states_match_ports    mtn_filter_banks  each bank's state is free, claimed or
                                           committed to draining exactly when the
                                           ports make it free, claimed or held
   ===================== ================= ==========================================

Together, write_into_claimed, held_constants_kept and slice_in_own_bank
state the invariant: a bank is written only between its claim and its
commit, and read only between its commit and its release.

3. Interface Contract
=====================

The harness constrains the inputs with the assumptions below and with
nothing else. Sample data, coefficient data, addresses, constants other than
the sequence number, re_ready_i and the job geometry within its valid range
are free on every cycle. The delay from the last RE of a group at the output
to its release is free and unbounded, which stands for the demapper's
pipeline. Releases may come in any order.

.. table:: Assumptions

   ===================== =====================================================
   Assumption            Rule
   ===================== =====================================================
   reset                 rst_ni is low in the first cycle and high afterwards
   start_when_idle       job_start_i only when no job has started since the
                         reset or the last job_clear_i, with a valid geometry
                         (S, T, G and the last group size nonzero, the last
                         group no larger than S)
   traffic_in_job        claims, writes, commits and releases only while a
                         job runs, its clear cycle included
   claim_published       bank_claim_i only with free_bank_valid_o
   write_owned           coef_write_valid_i only for a bank that the former
                         has claimed and not yet committed
   commit_owned          commit_valid_i only for such a bank, with
                         commit_i.consts.seq equal to the number of commits
                         since the job started
   commit_after_writes   no commit of a bank in the cycle of a write to it
   release_after_last    bank_release_valid_i only for a bank whose group's
                         last RE has been taken at the output and which has
                         not been released since
   ===================== =====================================================

A reset after the first cycle is not part of the proof. The unit testbench
covers it by resetting one job in ten at a random cycle, with every flag of
section 2 checked.

4. Method and Results
=====================

formal/apply_banks.sby holds one unbounded task per property, a bounded task
and a cover task. Each unbounded task keeps its own property alone and runs
abc pdr on it, which either finds an inductive invariant, and so proves the
property for every reachable state, or a counterexample. The bounded task
bmc checks every property on every cycle up to 20 cycles from reset, with
smtbmc and bitwuzla. In that depth a bank can be claimed, written,
committed, read by its group, released and claimed again for the fourth
group. The cover task reaches each of the situations below, so that the
contract is known not to exclude them.

.. table:: Cover points

   ===================== ================================================ =====
   Cover point           Situation                                        Step
   ===================== ================================================ =====
   all_banks_held        all three banks committed at once                7
   write_beside_read     a coefficient write lands while a slice reads     6
                         another bank
   clear_in_use          job_clear_i with a bank in use                   6
   bank_released         a release                                        13
   bank_reclaimed        a released bank claimed again for the fourth      14
                         group
   ===================== ================================================ =====

``make formal`` runs the two unbounded tasks that complete, the bounded
task, the cover task and the planted faults of section 5. The six other
unbounded tasks reach their 30-minute limit without a result. They are run
by ``make formal-prove``, which therefore fails, and until they return those
six properties are proved to a depth of 20 cycles only. The results are
listed below, with the wall time on an eight-core build machine.

.. table:: Results

   ================ ===================== ========================= ============
   Task             Property              Result                    Time
   ================ ===================== ========================= ============
   prove_write      write_into_claimed    proved, unbounded         40 s
   prove_constants  held_constants_kept   proved, unbounded         40 s
   prove_published  published_bank_free   time-out, no result       30 min
   prove_free       free_bank_published   time-out, no result       30 min
   prove_slice      slice_in_own_bank     time-out, no result       30 min
   prove_re         re_in_own_bank        time-out, no result       30 min
   prove_pool       pool_conserved        time-out, no result       30 min
   prove_states     states_match_ports    time-out, no result       30 min
   bmc              all eight             pass, depth 20            2.4 min
   cover            five cover points     all reached by step 14    43 s
   ================ ===================== ========================= ============

The bank is therefore proved never to be written outside its claim, for
every reachable state, and its constants never to change while it is held.
That every read falls between the commit and the release of its own group
is proved to a depth of 20 cycles.

5. Planted Faults
=================

A property that cannot fail proves nothing. formal/faults.sh copies the RTL
to build/formal/faults, plants one fault per property in the copy, keeps
only that property and runs the bmc task on it. Each row below passes only
if its property fails. The faults are never applied to the RTL in the
repository.

.. table:: Planted faults

   ===================== ================ ================================== ====
   Property              File             Fault                              Step
   ===================== ================ ================================== ====
   write_into_claimed    mtn_filter_banks a write in the cycle of a clear      5
                                          still reaches the bank flops
   held_constants_kept   mtn_filter_banks a commit writes the constants of     6
                                          every bank
   published_bank_free   mtn_filter_banks every bank that is not claimed is    5
                                          published
   free_bank_published   mtn_filter_banks bank 0 is never published            5
   slice_in_own_bank     mtn_re_assembly  every RE is tagged with bank 0       7
   re_in_own_bank        mtn_re_assembly  last_of_group is set at the end of   13
                                          the first chunk
   pool_conserved        mtn_filter_banks the commit queue pops on every RE    6
   states_match_ports    mtn_filter_banks a claim leaves the bank free         4
   ===================== ================ ================================== ====

6. Limits
=========

Six of the eight properties are proved to a depth of 20 cycles from reset
only, and their unbounded proofs are open. Every result holds at MaxN = 4
and MaxM = 2 only. At that size every RE is a single slice, so the slice
counter of larger N is not exercised. The bank states and the commit queue
do not depend on the size. The concurrent assertions of the RTL that use
sequence operators are left out of the proof and are checked in simulation
only.

7. Group Merge of the Former
============================

7.1 Design under Proof
----------------------

The former takes Cholesky groups from its triangular stage and Neumann or
matched-filter groups from its inverse input, and hands both to the product
stage and to the gain FIFO in sequence order (Filter Former Arithmetic,
section 6). The merge is held in mtn_group_slots alone, which keeps group s
in slot s mod 2 and admits it only when the slot expects s. The proof runs on
that module as shipped, with its two slots, its gain FIFO of four rows and
the full 12-bit sequence numbers. The harness (formal/mtn_group_slots_formal.sv)
ties Y, K, the diagonal, the exponents and the shifts to zero, because no
property reads them. The number of layers M is free from 1 to 16, so groups of one row and
uplink groups that the product stage starts after row 7 are both covered.

The two sources are modelled as listed below. The harness hands out the
sequence numbers from 0 after each clear, and the next one goes to whichever
source is free, by a free choice. A group s changes the slots only once group
s - 2 has left its slot, so a source that would hold a later number waits in
the same way as one that is idle. A retried Cholesky group reaches the slots
as a later commit, and a group that falls back from Neumann to Cholesky is
one handed to the triangular stage, so both are covered by the free timing
and the free choice of source.

.. table:: Source model

   ===================== =====================================================
   Source                Behaviour
   ===================== =====================================================
   triangular stage      requests the slot with the group's number until it is
                         granted, then writes rows, layer data and diagonal
                         entries at free times and commits the group once with
                         its number
   inverse input         presents rows 0 to M - 1 of its group in order, with
                         last on row M - 1, and holds each row until it is
                         taken
   product stage         releases only a group that read_valid_o shows, at a
                         free time
   gain FIFO reader      gain_ready_i is free
   clear                 clear_i is free in every cycle. M and the direction
                         change only in the cycle after a clear.
   ===================== =====================================================

7.2 Properties
--------------

The flags below are computed in mtn_group_slots under ``ifndef SYNTHESIS``
from the ports of the module and asserted there as concurrent assertions, so
every unit and top-level simulation checks them. A group is complete when
the triangular stage commits it or its last inverse row is taken. The flags
count the groups released by the product stage and the gain rows taken from
the FIFO since the last clear.

.. table:: Merge properties

   ========================= ================================================
   Property                  Statement
   ========================= ================================================
   merge_read_in_order       while the product stage is shown a group, head
                             or complete, its number equals the number of
                             groups released so far
   merge_read_complete       a group shown as complete is complete at its
                             source
   merge_complete_presented  the next group in sequence is shown in the cycle
                             after it completes, and in every cycle after
                             until it is released
   merge_gain_in_order       every gain row at the FIFO output carries as
                             its number the count of groups whose last gain
                             row has been taken, its row index counts up
                             from 0, and last is set on row M - 1 only
   ========================= ================================================

Together the first three state that the product stage takes every group
once, in sequence order, only after it is complete and without a stall once
it is. The fourth states the same order for the gain rows.

7.3 Method and Results
----------------------

The task induct proves the four properties together by k-induction at depth
4 with smtbmc and yices. Induction needs the strengthening invariants of the
harness, which are asserted in the same task and so are proved with the
properties. On the read side they relate the expected
numbers of the slots, the read pointer, the stored tags and the numbers
held by the sources to the release count. On the gain side they require the
FIFO entries, the pending K read and the next K read to follow each other
in sequence from the gain count, and the slot of the next group to hold it.

The cover task shows that the contract leaves the collisions in. Within 12
cycles it reaches an inverse group that completes while an earlier Cholesky
group is still open, an inverse row that meets a triangular row in the same
cycle, both slots complete, the release of the third group and the last gain
row of the fourth. The results are listed below, with the wall time on the
shared eight-core build machine under a load of about 25.

.. table:: Merge results

   ======== ========================= ======================= ========
   Task     Property                  Result                  Time
   ======== ========================= ======================= ========
   induct   the four merge properties proved, unbounded       72 s
   cover    five cover points         all reached, step 12    64 s
   ======== ========================= ======================= ========

Each PDR task of formal/group_merge.sby (prove_read_order,
prove_read_complete, prove_presented and prove_gain_order) keeps one
property without the invariants. None of them returns within its 15-minute
limit on the shipped RTL, so they are used only for the planted faults of
section 9, where PDR finds the counterexample within about a minute.

8. Abort Time of the Scheduler
==============================

8.1 Design under Proof
----------------------

The abort sequence and its time bound are given in the Matane-MIMO
Interface, sections 10.4 and 10.5. The bound is the sum of the scheduler's
own cycles and of the time the DMA takes to become quiet, during which the
scheduler waits in ABORT for abort_done_i. The proof covers the scheduler's
share. It runs on mtn_scheduler as shipped, with its queue, its descriptor
checks and its geometry unit, in the harness formal/mtn_sched_abort_formal.sv.

Every pushed job uses one template that passes the checks, a one-bit tag and
a deadline of zero, and its descriptor address is aligned or not by a free
bit. An expired deadline raises the same cause flag in the same cycle as an
ABORT write, a flush or a bus error, all of which stay free, so leaving out
deadlines loses no timing. Every other input is free, except that a
descriptor beat comes only for a request that was taken and that errors and
datapath events come only while a job runs.

8.2 Properties
--------------

An abort cycle here is a cycle in which the running job, in START or RUN,
meets its first cause at the ports of the scheduler. The cost of an abort
counts the cycles from the abort cycle, leaving out the cycles in ABORT in
which abort_done_i is low. The flags are computed in mtn_scheduler under
``ifndef SYNTHESIS`` and asserted there as concurrent assertions.

.. table:: Abort properties

   ================== ========================================================
   Property           Statement
   ================== ========================================================
   abort_start_bound  job_abort_o is high no later than three cycles after
                      the abort cycle
   abort_record_bound the record of the ended job is written at a cost of at
                      most 3 cycles
   abort_fetch_bound  when a job with an aligned descriptor address is
                      queued, QUIESCE is clear and no flush comes in the idle
                      cycle, the next descriptor request is presented at a
                      cost of at most 5 cycles
   ================== ========================================================

The cover task reaches a record at a cost of 3 and a request at a cost of 5,
so both bounds are exact.

8.3 Assumptions of the Bound
----------------------------

The proved bounds add up to the bound of the Matane-MIMO Interface, section
10.5, only under the conditions below, which are not proved here.

* The DMA raises abort_done_i no later than L + max(B_R, B_W) + 9 cycles
  after the start of the sequence, for a memory that keeps ARREADY, AWREADY
  and WREADY high and meets the latency rules of section 10.5. The DMA unit
  testbench checks this with its strict memory.
* The read engine presents the descriptor AR on read master 1 one cycle
  after desc_req_valid_o, because its AR register is free when abort_done_i
  has been seen.
* A cause reaches the scheduler in the abort cycle of section 10.

The next AR is then presented at most 5 + (L + max(B_R, B_W) + 9) + 1 =
L + max(B_R, B_W) + 15 cycles after the abort cycle, one cycle inside the
bound. A bus error pulse that reaches the scheduler one cycle after its R
beat or B response takes that cycle. A cause that arrives before the job
starts ends the job without an abort sequence (section 10), and the 16
cycles of the geometry unit are then not covered by these properties.

8.4 Results
-----------

The results are listed below, with the wall time on the same loaded machine.

.. table:: Abort results

   ============= ================== ===================== =========
   Task          Property           Result                Time
   ============= ================== ===================== =========
   prove_start   abort_start_bound  proved, unbounded     10 s
   prove_record  abort_record_bound proved, unbounded     18 s
   prove_fetch   abort_fetch_bound  proved, unbounded     18 s
   cover         two cover points   reached by step 29    9.5 min
   ============= ================== ===================== =========

9. Planted Faults of the Merge and Abort Proofs
===============================================

formal/faults_order.sh plants one fault per property of sections 7 and 8 in
a copy of the RTL under build/formal/faults_order, keeps only that property
and runs one task on it. The merge faults run the PDR task of their property,
and the abort faults the bmc task of formal/sched_abort.sby (abc bmc3, depth
32). Each row passes only if the property fails. These are deliberate test
bugs and are never applied to the RTL in the repository.

.. table:: Planted faults

   ========================= ================ ====================================== ======
   Property                  File             Fault                                  Time
   ========================= ================ ====================================== ======
   merge_read_in_order       mtn_group_slots  the triangular stage is granted a slot  25 s
                                              without comparing the expected number
   merge_read_complete       mtn_group_slots  an inverse group is marked complete at  16 s
                                              its first row
   merge_complete_presented  mtn_group_slots  a release does not move the read        16 s
                                              pointer
   merge_gain_in_order       mtn_group_slots  every gain row is marked last           99 s
   abort_start_bound         mtn_scheduler    RUN waits for dma_idle_i before ABORT   16 s
   abort_record_bound        mtn_scheduler    ABORT waits for dma_idle_i as well as   14 s
                                              abort_done_i
   abort_fetch_bound         mtn_scheduler    the pop waits for dma_idle_i            15 s
   ========================= ================ ====================================== ======

``make formal`` runs the tasks induct and cover of the merge, the three
abort proofs and the faults above. The abort cover task runs in ``make
formal-prove`` instead, because it takes about ten minutes, most of them
spent writing the traces of the scheduler.
