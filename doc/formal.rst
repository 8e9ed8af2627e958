===========================
Matane-MIMO Formal Proofs
===========================

1. Design
=========

Several parts of the block are proved formally: the filter-bank ownership
of the filter application, the completion FIFO with its push reservation in
the register file, the beats and bursts of the DMA write engine, the group
merge of the former, the abort time of the scheduler and the ownership of
the L^-1 buffers of interference-rejection combining. Each
proof runs on the RTL as shipped, elaborated in its own harness under
formal/, which drives every input freely within the interface contract
listed with the proof and asserts the properties.

Every property is written for the proof as a clocked assertion of a single
expression, because the proof's front end reads no sequence operators. The
same rule is a concurrent assertion in the RTL, so the unit and top-level
tests check it in the simulator and in Verilator. An unbounded result comes
from k-induction. Where a property is not inductive on its own, the harness
adds helper invariants as further assertions, which the same induction
proves, so no helper is ever assumed.

2. Filter Banks
===============

2.1 Ownership
-------------

The filter application holds three filter banks. The former claims the bank
that the unit publishes as free, writes its coefficients and commits it with
the group constants. REs of that group then read the bank in the MAC array,
and the demapper reads its constants until it releases the bank, after the
last RE of the group has left the demapper. A bank must never be written
from its commit to its release, and every RE must read the bank committed
for its own group.

The proof runs on mtn_apply elaborated at MaxN = 4 and MaxM = 2, with every
submodule as shipped. At that size an RE is one beat of four antennas, the
array has eight MACs and two four-input trees, and the output FIFO keeps
its ten entries. A bank is taken as claimed from the cycle after
bank_claim_i until its commit, and as held from the cycle after its commit
until the cycle after its release.

2.2 Properties
--------------

Each property is a flag computed in the RTL under ```ifndef SYNTHESIS``. It
compares the unit's state and pipeline with a record of the bank traffic
seen at the ports of the unit. The properties are listed below.

.. table:: Filter-bank properties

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

2.3 Interface Contract
----------------------

The harness (formal/mtn_apply_formal.sv) constrains the inputs with the
assumptions below and with nothing else. Sample data, coefficient data,
addresses, constants other than the sequence number, re_ready_i and the job
geometry within its valid range are free on every cycle. The delay from the
last RE of a group at the output to its release is free and unbounded,
which stands for the demapper's pipeline. Releases may come in any order.

.. table:: Filter-bank assumptions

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
section 2.2 checked.

2.4 Helper Invariants
---------------------

The eight properties are proved together by one induction of depth 3, with
the helper invariants below. They see every slice in flight as one list,
oldest first: the head and the nine ring entries of the output FIFO, the
five stages of the MAC array from the tap back, and the issue register of
the RE assembly.

.. table:: Filter-bank helper invariants

   ============== ==========================================================
   Invariant      Statement
   ============== ==========================================================
   idle_empty     with no job running, every bank is free, nothing is in
                  flight, and the commit and group counts are zero
   geometry       the mode is zero, the last slice is 1 in downlink and 0 in
                  uplink, and every slice number in flight is in range
   out_fifo       the output FIFO's pointers and count agree, and a ring
                  entry implies a head entry
   commit_queue   the commit queue's pointers and count agree, and the
                  commits seen equal the groups issued plus the queue count
   bank_flags     the bank states agree with the former's ownership, with
                  the port records of both modules and with the pending
                  releases, and a held bank keeps the sequence number of its
                  commit
   queue_banks    the queue holds exactly the committed and active banks,
                  each once, in group order from the group being issued,
                  and only its head may be active
   flight_banks   every slice in flight refers to an active or draining
                  bank that is held, not yet done, committed for the
                  slice's group, and draining if the slice belongs to the
                  group's last RE
   flight_order   behind a slice of a group's last RE there is only the
                  rest of that RE, and nothing of its bank follows that
                  RE's last slice
   ============== ==========================================================

The induction frees the samples, the coefficients at the array and the
taps (Yosys cutpoint), because no property or invariant reads them and
their multipliers would dominate the solver's time. Freeing a signal only
adds behaviour, so a pass carries over to the unit as shipped.

3. Completion FIFO
==================

The register file holds the 32-entry completion FIFO and reserves an entry
for every accepted push (Matane-MIMO Interface, section 4.2). The proof runs
on mtn_registers as shipped, with the FIFO at its full depth of 32 because
the depth is a package constant. Requests collide there as in the block: a
push reaches the scheduler in the cycle a record is written, and a pop
meets a record in the same cycle.

The harness (formal/mtn_registers_formal.sv) drives APB4 freely, with an
access phase only after a setup phase and holding its address, direction
and data. It stands for the scheduler with a count of the jobs it has taken
and not yet ended. The assumptions are listed below.

.. table:: Completion FIFO assumptions

   ======================== =====================================================
   Assumption               Rule
   ======================== =====================================================
   reset                    rst_ni is low in the first cycle and high afterwards
   apb_access_follows_setup PENABLE exactly in the cycle after a setup phase or
                            a waited access
   apb_access_held          the access phase holds the setup phase's PADDR,
                            PWRITE and PWDATA
   push_taken               the scheduler takes every push it is offered
   jobs_counted             jobs_outstanding_i is the number of jobs taken and
                            not yet ended
   record_for_job           a record is written only while such a job exists
   ======================== =====================================================

Records are numbered modulo 64 as they are written and as software pops
them. A watched number is chosen freely at the start of the trace, and the
record written under it is kept by the harness. The properties are listed
below.

.. table:: Completion FIFO properties

   ========================== =================================================
   Property                   Statement
   ========================== =================================================
   fifo_never_overflows       a record is never written while the FIFO is full
   records_in_write_order     the record popped under the watched number is
                              the one written under it, so records leave in
                              the order written and each exactly once
   push_tag_forwarded         a push reaches the scheduler with the tag last
                              written to PUSH_CONFIG
   push_from_descriptor_write a push reaches the scheduler only in the cycle
                              after a PUSH_DESCRIPTOR write without PSLVERR
   ========================== =================================================

The induction (depth 3) adds five helper invariants: the FIFO's pointers
agree with its count, the record numbers differ by the count, the reserved
count (jobs, records and a push in flight) never exceeds 32, the setup-phase
decode and room flag still hold in the access phase, and the watched record
sits in the FIFO entry given by its number while it is unread.

Note that the scheduler's own rule of one record per accepted job is an
assumption here, not a result. Together with the properties it means that
every accepted tag gets exactly one record, read in the order the scheduler
writes it.

4. Write Engine
===============

The write engine takes LLR and report beats into a 64-entry staging RAM of
576 bits a word, forms bursts and writes them on AW and W. The proof runs on
mtn_write_engine at its package sizes, which cannot be made smaller, so it
proves a projection. It follows one watched beat, chosen freely by its
number among the beats taken into the staging buffer, instead of the whole
data. The staging RAM is replaced by a model (formal/mtn_ram_watch.sv) that
keeps only the word at the watched beat's staging address and returns a
free value for every other read. Only one data bit, also chosen freely, is
compared, while the beat's address and all 64 strobe bits are compared in
full. A free read value and a free choice only add behaviour, so a pass
carries over to the engine with its RAM.

The harness (formal/mtn_write_engine_formal.sv) takes AW handshakes into a
list of bursts owed W beats and computes the address of every W beat from
it. Its assumptions are listed below.

.. table:: Write engine assumptions

   ===================== =====================================================
   Assumption            Rule
   ===================== =====================================================
   reset                 rst_ni is low in the first cycle and high afterwards
   aligned               every beat address is aligned to 64 bytes
   abort_until_clear     abort_i stays high until job_clear_i
   clear_quiet           job_clear_i only while quiet_o is high
   b_after_w             a B response only for a burst whose last W beat has
                         been taken, with an ID below 4
   ===================== =====================================================

The properties are listed below. The rule for WSTRB is that of section
10.4 of Matane-MIMO Interface: a beat keeps its own strobes, and only a
beat loaded into the W register during the abort sequence has them all
zero.

.. table:: Write engine properties

   ===================== =====================================================
   Property              Statement
   ===================== =====================================================
   written_to_address    the W beat with the watched number goes to the
                         watched beat's address, in the burst of its AW, and
                         carries its data
   wstrb_zero_in_abort   that W beat carries the watched beat's strobes, or
                         zero strobes during an abort
   written_once          W beats never outnumber the beats taken
   idle_after_writes     when the engine reports idle, every beat taken has
                         been written
   wlast_on_length       WLAST is set exactly on the last beat that AWLEN
                         gives
   outstanding_bursts    no more than 64 bursts have an AW handshake without
                         a B response
   aw_queue_bound        no more than 16 bursts are owed W beats, which
                         keeps the harness's list of bursts in range
   ===================== =====================================================

outstanding_bursts is proved unbounded by induction (depth 3) with one
helper invariant (burst_counts): the bursts counted by the engine equal
those in the AW register or its skid entry plus those owed W beats plus
those owed a B response plus one answered in the previous cycle, which
the engine counts off a cycle late, and stay at or below 64. The other properties are checked by bmc to a depth
of 16 cycles in CI and of 20 cycles by ``make formal-prove``. A beat
reaches W no sooner than six cycles after it is taken into the staging
buffer, and the first beat is taken in cycle 2, so depth 16 covers the
beats taken in cycles 2 to 9.

5. Planted Faults
=================

A property that cannot fail proves nothing. formal/faults.sh copies the RTL
to build/formal/faults, plants one fault per property in the copy, keeps
only that property and runs the bmc task of its proof on it. Each row below
passes only if its property fails. These faults are deliberate test bugs
and are never applied to the RTL in the repository.

.. table:: Planted faults

   ========================== ================= ============================== ====
   Property                   File              Fault                          Step
   ========================== ================= ============================== ====
   write_into_claimed         mtn_filter_banks  a write in the cycle of a      5
                                                clear still reaches the bank
                                                flops
   held_constants_kept        mtn_filter_banks  a commit writes the constants  6
                                                of every bank
   published_bank_free        mtn_filter_banks  every bank that is not         5
                                                claimed is published
   free_bank_published        mtn_filter_banks  bank 0 is never published      5
   slice_in_own_bank          mtn_re_assembly   every RE is tagged with bank 0 7
   re_in_own_bank             mtn_re_assembly   last_of_group is set at the    13
                                                end of the first chunk
   pool_conserved             mtn_filter_banks  the commit queue pops on       6
                                                every RE
   states_match_ports         mtn_filter_banks  a claim leaves the bank free   4
   fifo_never_overflows       mtn_fifo          the FIFO reports full at two   12
                                                entries
   records_in_write_order     mtn_registers     the FIFO pops on every record  10
                                                written instead of on a pop
   push_tag_forwarded         mtn_registers     the push carries the low bits  5
                                                of the descriptor address as
                                                its tag
   push_from_descriptor_write mtn_registers     a refused push still reaches   5
                                                the scheduler
   written_to_address         mtn_write_engine  a beat joins the open burst    14
                                                at two beats past its end
   wstrb_zero_in_abort        mtn_write_engine  every last beat of a burst     10
                                                loses its strobes
   written_once               mtn_write_engine  every burst reads one beat     11
                                                more than its length
   idle_after_writes          mtn_write_engine  idle ignores the W FIFO, the   10
                                                W register and the bursts
                                                awaiting B
   wlast_on_length            mtn_write_engine  AWLEN is one more than the     10
                                                burst length
   ========================== ================= ============================== ====

No fault is planted for outstanding_bursts or aw_queue_bound. The smallest
fault of the 64-burst limit needs 65 bursts, about 130 cycles, beyond the
reach of the bmc task.

6. Results
==========

``make formal`` runs every task below and the planted faults of section 5,
and fails on any result other than the one listed. The bmc tasks of the
filter-bank and completion FIFO proofs (depths 20 and 16) serve only the
planted faults, since the unbounded proofs cover them. The wall times below
were measured by ``make formal`` with three jobs on an eight-core build
machine that other jobs shared, and the proofs of one file ran side by
side. The whole target took 8.0 minutes before the APB wait state, and the
other tasks were not timed again after it. A push now takes three cycles,
so a full completion FIFO is reached only at step 100. The cover task of
``make formal`` therefore covers a FIFO of four entries, and the full FIFO
is covered by the task cover_full of ``make formal-prove``, timed alone on
one job.

.. table:: Results

   ========================== ======================== ===================== ========
   Task                       Properties               Result                Time
   ========================== ======================== ===================== ========
   apply_banks prove          eight filter-bank,       proved, unbounded     81 s
                              eight helper
   apply_banks cover          five cover points        all reached by step   60 s
                                                       14
   registers_completion prove four, five helper        proved, unbounded     38 s
   registers_completion cover four cover points, four  all reached by step   5 s
                              entries                  16
   registers_completion       four cover points, full  all reached by step   32 min
   cover_full (formal-prove)  FIFO                     100
   write_engine prove_bursts  outstanding_bursts and   proved, unbounded     10 s
                              its helper
   write_engine bmc           all eight                pass, depth 16        1.9 min
   write_engine cover         three cover points       all reached by step   18 s
                                                       11
   faults                     seventeen faults         all caught            2.5 min
   ========================== ======================== ===================== ========

``make formal-prove`` runs the write engine's bmc to a depth of 20 cycles,
which is too slow for CI because each cycle past 16 costs minutes. It has
not been run to the end. A run that was stopped had checked steps 0 to 15
in 2 minutes and was still in step 16 a minute later.

7. Limits
=========

The filter-bank results hold at MaxN = 4 and MaxM = 2 only. At that size
every uplink RE is a single slice, so the slice counter of larger N is not
exercised, while the bank states and the commit queue do not depend on the
size. The write engine is proved on a projection (one beat, one data bit, a
one-word RAM model), and all its properties except outstanding_bursts only
to the bmc depth. The completion FIFO proof takes the scheduler's rule of
one record per accepted job as an assumption. The concurrent assertions of the RTL that use sequence
operators are left out of the proofs and are checked in simulation only.

8. Group Merge of the Former
============================

8.1 Design under Proof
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

8.2 Properties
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

8.3 Method and Results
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
section 10, where PDR finds the counterexample within about a minute.

9. Abort Time of the Scheduler
==============================

9.1 Design under Proof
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

9.2 Properties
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

9.3 Assumptions of the Bound
----------------------------

The proved bounds add up to the bound of the Matane-MIMO Interface, section
10.5, only under the conditions below, which are not proved here.

* The DMA raises abort_done_i no later than L + max(B_R, B_W) + 9 cycles
  after the start of the sequence, for a memory that keeps ARREADY, AWREADY
  and WREADY high and meets the latency rules of the Matane-MIMO Interface,
  section 10.5. The DMA unit testbench checks this with its strict memory.
* The read engine presents the descriptor AR on read master 1 one cycle
  after desc_req_valid_o, because its AR register is free when abort_done_i
  has been seen.
* A cause reaches the scheduler in the abort cycle of the Matane-MIMO
  Interface, section 10.

The next AR is then presented at most 5 + (L + max(B_R, B_W) + 9) + 1 =
L + max(B_R, B_W) + 15 cycles after the abort cycle, one cycle inside the
bound. A cause that arrives before the job starts ends the job without an
abort sequence (Matane-MIMO Interface, section 10), and the 16 cycles of
the geometry unit are then not covered by these properties.

9.4 Results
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

10. Planted Faults of the Merge and Abort Proofs
================================================

formal/faults_order.sh plants one fault per property of sections 8 and 9 in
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

11. L^-1 Buffer Ownership
=========================

11.1 Design under Proof
-----------------------

The covariance factor unit writes the L^-1 of span s into buffer s mod 2,
then shows the buffer valid with its span information. The whitening array
reads the buffer for every group of the span and releases it after the last
of them (Matane-MIMO Interface, section 11.4). A buffer must never be
overwritten while a group of its span is still being whitened.

The invariant is proved in two parts, one per unit, on mtn_covariance and
mtn_whiten as shipped, each elaborated at MaxN = 16 in its own harness
(formal/mtn_covariance_formal.sv and formal/mtn_whiten_formal.sv). A buffer
is taken as held from the cycle it shows valid until the cycle after a
release names it. The records of the buffer traffic and the flags of
section 11.2 are computed from the ports in two checker modules,
formal/mtn_linv_owner_check.sv for the factor side and
formal/mtn_linv_user_check.sv for the whitening side. The proofs assert the
flags. formal/mtn_linv_bind.sv binds the same checkers into both units,
where they assert the flags as concurrent assertions, and the top-level and
unit testbenches of both units read it through formal/linv_bind.f, so every
simulation also checks them at the block's own size.

11.2 Properties
---------------

The properties of the factor side are listed below. A write is one of the
copy-out writes into a buffer.

.. table:: Factor-side properties (mtn_linv_owner_check)

   ========================= ===================================================
   Property                  Statement
   ========================= ===================================================
   linv_write_free           no write goes into a buffer in a cycle in which it
                             is shown valid or held
   linv_write_in_span_buffer every write goes into buffer n mod 2, where n is
                             the number of spans published since the clear
   linv_held_kept            a held buffer stays valid and its linv_info_o does
                             not change
   linv_released_freed       a buffer is not valid in the cycle after its
                             release, nor is any in the cycle after a clear
   linv_published_in_order   publication n, counted from 0 after the clear,
                             carries span n and goes into buffer n mod 2
   linv_clear_empties        in the cycle after job_clear_i no buffer is valid,
                             linv_ready_o and cov_taken_o are zero and no write
                             is made
   ========================= ===================================================

The whitening side counts the releases since the clear, which gives the
span in use, and the H beats taken and the L^-1 reads of every group. At
MaxN = 16 the first whitened group of a span makes 2N reads, N for H~ and
N for B. The later groups of the span take rows 0 to 6 from the array's
kept copy and make N + 9. Its properties are listed below.

.. table:: Whitening-side properties (mtn_linv_user_check)

   ========================= ===================================================
   Property                  Statement
   ========================= ===================================================
   linv_read_in_span         every read names buffer s mod 2 of the span in use
                             s, while that buffer is valid for span s, has not
                             failed and is not released in the same cycle
   linv_release_in_order     every release names buffer s mod 2 of the span in
                             use while it is valid for span s, so each span is
                             released once and in order
   linv_release_after_last   at a release every H beat of the span's groups has
                             been taken and, unless the span failed, every group
                             of the span has made all its reads
   ========================= ===================================================

Together they state the invariant. Span s is read only from its publication
to its release, and its buffer is written only outside that window. A read
returns its data in the cycle after it, so the last read of a span returns
in the cycle of the release at the latest, and the factor unit writes the
buffer no earlier than the cycle after. Note that the array releases a span
with the data of its last read, before the last group's B rows reach its H
slot and before its bdone message (Whitening Array Arithmetic, section 6.4).
The cover point released_early reaches such a release.

11.3 Interface Contracts
------------------------

Each harness constrains the inputs of its unit with the assumptions below
and with nothing else. Beat data, read data, the handshake timing at every
port and the timing of publications and releases are free.

.. table:: Factor-side assumptions

   ===================== =====================================================
   Assumption            Rule
   ===================== =====================================================
   reset                 rst_ni is low in the first cycle and high afterwards
   start_when_idle       job_start_i only when no job has started since the
                         reset or the last clear, with 1 to 16 antennas
   context_held          the antenna count and irc_enable hold from the start
                         to the clear
   beats_in_order        covariance beats only while a job runs, spans in
                         order from 0, one beat per row and last on row N - 1
   release_valid         linv_release_i only for a valid buffer
   ===================== =====================================================

.. table:: Whitening-side assumptions

   ===================== =====================================================
   Assumption            Rule
   ===================== =====================================================
   reset                 rst_ni is low in the first cycle and high afterwards
   context_valid         1 to 16 antennas, spans of 1 to 16 groups and at least
                         one group
   context_held          the antenna, group and span counts and irc_enable
                         change only in the cycle after a clear
   beats_in_order        estimate beats of groups 0 to G - 1 in order, rows in
                         order, last on row N - 1, irc zero
   held_kept,            linv_valid_i and linv_info_i follow the factor-side
   released_freed,       flags of the same names, evaluated on the array's own
   published_in_order    releases
   ===================== =====================================================

Each proof assumes what the other proves. release_valid follows from
linv_release_in_order, and the last three assumptions of the whitening side
are the factor-side properties themselves. Every flag is a function of the
registers of the two units and the checkers in its cycle, so at the first
cycle in which any property failed,
both units would still have met their contracts in all earlier cycles, and
one of the two proofs would be contradicted. The covariance walker of the
DMA is not part of either proof, and its order of beats is assumed.

11.4 Method
-----------

The factor-side proof frees the pivot register and the span exponent with
the Yosys cutpoint command. The underflow decision of every pivot is then a
free input, so any attempt can retry or fail at any step, and the lanes, the
working store, the arithmetic of the root unit and the buffer contents
drive nothing that is checked and are removed. The whitening-side proof
needs no cutpoint, because no flag or invariant reads a datapath value and
Yosys removes the multipliers, trees and RAM contents that feed none.
Freeing a signal only adds behaviour, so a pass carries over to the units
as shipped.

Both sets of properties are proved unbounded by k-induction with smtbmc and
yices, the factor side at depth 3 and the whitening side at depth 4. The
helper invariants below are asserted and proved in the same induction.

.. table:: Helper invariants

   ================ =========== ================================================
   Invariant        Proof       Statement
   ================ =========== ================================================
   inactive         factor      with no IRC job running the sequencer is idle,
                                the kept covariance empty and no buffer valid
   kept_covariance  factor      the kept covariance's row count equals the
                                beats taken of the current span
   idle_spans       factor      between spans every span delivered is
                                published, except one kept whole
   factor_spans     factor      the span being factored is the next to publish
                                and its buffer is free, and the kept covariance
                                holds it until it is taken
   buffers          both        buffer states agree with the port record, and
                                the spans of the open group and of a pending
                                release are held
   steps            factor      at most one step closes at a time, from the
                                issue of its last pair to its written word
   pipeline         factor      every pair in the term pipeline belongs to an
                                issued step, with nothing newer than the last
                                pair of the last step
   copy             both        copy-out rows follow each other in order, and
                                the whitening copy holds the group the beats
                                taken give
   plain            whitening   with irc_enable clear the engine and the
                                records rest
   groups_spans     whitening   the engine's group and span agree with the
                                releases and the first group of the span in
                                use, with a release pending for two cycles
   issue            whitening   the issue in flight belongs to the span in use
                                and to the engine's state
   reads_counted    whitening   the reads recorded equal those the engine has
                                issued for its group and its span
   ================ =========== ================================================

The cover task of the factor side reaches a retry, a release and a clear
with a buffer held. Its deeper points, both buffers held, a failed span and
the rewrite of buffer 0 for span 2, lie past step 100, where the cover task
takes minutes a step. The tasks reach_both_held, reach_failed and
reach_reused therefore assert each point negated and expect abc bmc3 to find
the counterexample, which is the trace that reaches it.

11.5 Results
------------

The results are listed below. The wall times were measured by ``make
formal`` with two jobs on the shared eight-core build machine, with the
tasks of one file side by side, and the nine faults alone with two jobs.
The two files took 2.0 and 0.8 minutes, and the whole target 11.3 minutes.

.. table:: Buffer ownership results

   ========================= ========================= ==================== ======
   Task                      Properties                Result               Time
   ========================= ========================= ==================== ======
   cov_linv prove            six, eight helper         proved, unbounded    22 s
   cov_linv cover            three cover points        all reached by step  68 s
                                                       58
   cov_linv reach tasks      both held, failed span,   reached at steps     118 s
                             buffer 0 rewritten        111, 102 and 161
   whiten_linv prove         three, six helper         proved, unbounded    27 s
   whiten_linv cover         four cover points         all reached by step  48 s
                                                       32
   faults                    nine faults               all caught           76 s
   ========================= ========================= ==================== ======

11.6 Planted Faults
-------------------

formal/faults.sh also carries one fault per property of this section. Each
runs the bmc task of its proof with only that property kept, abc bmc3 to a
depth of 80 cycles on the factor side and btormc to 40 cycles on the
whitening side, whose witness abc cannot convert. Each row passes only if the
property fails.

.. table:: Planted faults of the buffer ownership

   ========================= ================ ================================ ====
   Property                  File             Fault                            Step
   ========================= ================ ================================ ====
   linv_write_free           mtn_covariance   the buffer is published at the   55
                                              start of the copy-out
   linv_write_in_span_buffer mtn_covariance   the copy-out writes the buffer   55
                                              of the span in the kept
                                              covariance
   linv_held_kept            mtn_cov_linv     a valid buffer keeps loading     58
                                              the publication's information
   linv_released_freed       mtn_cov_linv     a release clears the other       58
                                              buffer
   linv_published_in_order   mtn_covariance   the publication carries the span 57
                                              in the kept covariance
   linv_clear_empties        mtn_covariance   a clear keeps the count of spans 38
                                              taken
   linv_read_in_span         mtn_whiten       a group of a failed span reads   4
                                              its buffer
   linv_release_in_order     mtn_whiten       the release names the other      5
                                              buffer
   linv_release_after_last   mtn_whiten       the span is released after its   5
                                              last H~ read, before B
   ========================= ================ ================================ ====

11.7 Limits
-----------

The results hold at MaxN = 16 only, where a row of L^-1 is one chunk. The
chunk loops of larger N, the pair issues of the later groups of a span and
the read counts of 2 sum (N - 16c) for the first group and
(N / 16)(N + 9) for the later ones are exercised only by the simulations,
which check the same flags at the full size. The proofs cover ownership, not the values read, since the buffer
contents are free. The release is proved to follow the span's last read,
not its last bdone message. linv_read_in_span also requires that span s + 1
is read only after the release of span s, which the array meets but the
interface does not ask for. The beat order of the DMA is assumed, and a
reset after the first cycle is left to the clears and the simulations.
