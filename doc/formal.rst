=====================================
Formal Proof of the Filter Banks
=====================================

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
