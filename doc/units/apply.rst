=====================================
Filter Application (mtn_apply)
=====================================

1. Design
=========

The filter application multiplies every uplink resource element (RE) by the
filter of its subcarrier group. It holds three filter banks of 1,024 complex
16-bit coefficients in flops next to 256 complex multipliers, assembles REs
from the sample stream, tags each RE with its position in the job, and hands
one RE of 16 layer outputs at a time to the demapper. In a downlink job it
multiplies the layer symbols of each RE by the precoder in the bank and hands
one block of 16 antenna sums at a time to the precoder normalizer. The
arithmetic is exact and is given in the Filter Application Arithmetic
document.

The unit has four parts, each in its own file.

.. table:: Submodules

   ===================== =====================================================
   Module                Contents
   ===================== =====================================================
   mtn_filter_banks      bank states, commit queue, coefficient and constant
                         flops, per-MAC coefficient select
   mtn_re_assembly       job geometry, beat counters, RE tags, fill buffer and
                         issue register
   mtn_mac_array         operand, product and complex-sum stages, slice
                         metadata pipeline
   mtn_adder_tree        registered adder levels with taps at 16, 32 and 64
                         inputs
   ===================== =====================================================

The top module collects the layer outputs of each uplink RE, masks layers at
and beyond M, and writes the RE into a 10-entry output FIFO. A downlink block
goes into the same FIFO as it leaves the 16-input tap.

2. Ports
========

The ports are those used by the top level and are listed below.

.. table:: Ports

   ===================== ====== ============== ===============================
   Port                  Dir    Type           Description
   ===================== ====== ============== ===============================
   clk_i                 in     logic          clock
   rst_ni                in     logic          asynchronous reset, active low
   job_ctx_i             in     job_ctx_t      job context, read at job_start_i
   job_start_i           in     logic          job start pulse
   job_clear_i           in     logic          return to idle
   smp_valid_i           in     logic          sample beat valid
   smp_data_i            in     512 bits       16 antennas of one RE
   smp_ready_o           out    logic          sample beat accepted
   free_bank_valid_o     out    logic          a bank is free
   free_bank_o           out    2 bits         lowest-numbered free bank
   bank_claim_i          in     logic          the former takes free_bank_o
   coef_write_valid_i    in     logic          coefficient write
   coef_write_i          in     coef_write_t   bank, address, 8 coefficients
   commit_valid_i        in     logic          group constants committed
   commit_i              in     commit_t       bank and group constants
   bank_const_o          out    group_const_t  constants of each bank
   bank_release_valid_i  in     logic          demapper is done with a bank
   bank_release_i        in     2 bits         released bank
   re_valid_o            out    logic          RE output valid
   re_o                  out    re_out_t       tag and 16 layer outputs, or
                                               16 antenna sums in downlink
   re_block_o            out    2 bits         antenna block b, zero in uplink
   re_last_block_o       out    logic          last block of the RE, always
                                               high in uplink
   re_ready_i            in     logic          RE output accepted
   pace_o                out    pace_t         position for the DMA walkers
   ===================== ====== ============== ===============================

Every output is driven from flops through shallow logic. The ready of the
sample port depends only on internal state, never on smp_valid_i.

3. Parameters
=============

The parameters are listed below. The top level uses the defaults. The unit
also elaborates at MaxN = 4 and MaxM = 2, where an RE is a single beat of
four antennas and the array has two trees of four inputs.

.. table:: Parameters

   ============ ======== ====================================================
   Parameter    Default  Meaning
   ============ ======== ====================================================
   MaxN         64       largest antenna count, a power of two
   MaxM         16       largest layer count, a power of two
   OutDepth     10       output FIFO entries and RE credits
   ============ ======== ====================================================

4. Filter Banks
===============

4.1 Ownership
-------------

Each bank moves through the states below. Several banks can change state in
one cycle, but a single bank takes at most one transition, because each event
applies only to one state.

.. table:: Bank states

   ============ =========================================== ===================
   State        Entered on                                  Left on
   ============ =========================================== ===================
   free         reset, job_clear_i, bank_release_i          bank_claim_i
   claimed      bank_claim_i while the bank is published    commit_valid_i
   committed    commit_valid_i for the bank                 first RE admitted
   active       first RE of its group admitted              last RE admitted
   draining     last RE of its group admitted               bank_release_i
   ============ =========================================== ===================

The unit publishes the lowest-numbered free bank. Coefficient writes and
commits are accepted only for a claimed bank, and a release only for a
draining bank. Concurrent assertions check each of these rules, and the
invariant that a committed, active or draining bank is never written.

Committed banks enter a three-entry queue in commit order, which is group
order. Every RE takes the bank at the head of the queue, and the head is
popped when the group's last RE is admitted. The commit sequence number in
commit_i.consts.seq must equal the number of groups committed so far in the
job.

The rules are the same in both directions. In downlink the commit and the
release come from the precoder normalizer, which releases a bank once the
last block of the group's last RE has entered it.

4.2 Storage
-----------

Coefficient c of a bank is layer c / 64, antenna c mod 64. Each write is
registered once before it reaches the bank flops, because it fans out to all
of them. Writes to layers at or beyond MaxM, or antennas at or beyond MaxN,
are dropped. Group constants are stored at the commit and are driven on
bank_const_o until the bank is committed again.

5. RE Assembly
==============

At job_start_i the unit registers the geometry: N, S, T, the group count G
and the size of the last group. It then counts beats in job order (group,
symbol, subcarrier, N/16 beats per RE). Each RE carries the tag below.

.. table:: RE tag

   ============== =========================================================
   Field          Value
   ============== =========================================================
   symbol         t, 0 to T-1
   subcarrier     k = g S + s, job-relative
   seq            group g
   bank           bank at the head of the commit queue
   last_of_chunk  s is the last subcarrier of the group
   last_of_group  last_of_chunk and t = T-1
   last_of_job    last_of_group and g = G-1
   ============== =========================================================

In downlink an RE is a single beat of 16 layer symbols. Lanes of layers at
or above M are replaced by zero as the beat is taken, and the coefficient
select gives zero for those layers too. The memory may hold any words in
those lanes, and the former writes no coefficients for those layers, so the
bank keeps those of earlier groups or none at all after reset.

The first N/16 - 1 beats of an uplink RE go into a fill buffer and are always
accepted. The last beat goes straight into the issue register together with
the fill buffer, so it is accepted only when all of the following hold:

- the array is idle or in the last slice of the previous RE,
- the commit queue holds a bank,
- fewer than OutDepth REs are in the array or the output FIFO.

The ready therefore never waits on the beat itself, and an RE of group g
enters the array only after group g's bank is committed. After the job's last
RE the port stays not ready until the next job. A downlink beat needs no
credit to be taken, because its slices wait for theirs (section 7).

6. MAC Array
============

An RE occupies the array for N/16 cycles, called slices. In each slice the
256 MACs cover 256/N layer rows of N antennas. MAC p of slice c multiplies
antenna p mod N by the coefficient of layer c (256/N) + p / N. The trees are
tapped at the level whose sums span N inputs.

.. table:: Slice mapping

   ==== ================ ================ ============== =====================
   N    Slices per RE    Rows per slice   Tree tap        Layers of slice c
   ==== ================ ================ ============== =====================
   16   1                16               16 inputs      0 to 15
   32   2                8                32 inputs      8c to 8c + 7
   64   4                4                64 inputs      4c to 4c + 3
   ==== ================ ================ ============== =====================

A downlink RE also occupies the array for N/16 slices, one per block of 16
antennas. MAC p of slice b multiplies layer symbol p mod 16 by the coefficient
of layer p mod 16 and antenna 16b + p / 16, so each 16-input tree sums over
the layers of one antenna. The sample select and the tap are those of the
N = 16 uplink, and only the coefficient select differs.

The pipeline stages are listed below. The coefficient select is registered
inside the bank module in the same cycle as the sample select.

.. table:: Pipeline

   ======= =================================================================
   Stage   Work
   ======= =================================================================
   0       slice in the issue register
   1       coefficient and sample operands
   2       four 16 x 16 products
   3       products split into high and low halves, adder level 1
   4 to 8  adder levels 2 to 6 (taps after levels 4, 5 and 6), halves
           joined behind each tap
   ======= =================================================================

The layer collector writes each slice's rows into a holding register and
pushes the RE into the output FIFO on its last slice, combined with that
slice, so no stage is added.

7. Flow Control and Latency
===========================

The array never stalls. An uplink RE is admitted only when the output FIFO
can take it whatever re_ready_i does. The credit loop is ten cycles at
N = 16, where one RE enters every cycle, so the FIFO has ten entries.
Back-pressure on re_ready_i fills the FIFO and then holds the last beat of
the next RE at the sample port.

A downlink RE leaves one output per slice, so each slice takes its own
credit as it leaves the issue register and waits there while none is free.
The issue register holds the layer symbols for all slices of the RE, so a
held slice loses nothing. One block then leaves per cycle at full rate in
every antenna count.

The latency from the handshake of an RE's last sample beat to the cycle in
which the RE is taken, with re_ready_i high, is given below. For downlink it
is counted to the RE's last block. These are the values measured by the unit
testbench (make unit-apply).

.. table:: Latency

   ==== =============== ===============
   N    Uplink cycles   Downlink cycles
   ==== =============== ===============
   16   9               9
   32   11              10
   64   14              12
   ==== =============== ===============

In steady state the unit takes one RE every N/16 cycles with no idle cycle
at group boundaries, provided the next group is committed and its samples
are present.

8. Pacing
=========

pace_o holds three counters, each cleared at job start and at job_clear_i.

.. table:: Pacing counters

   ================== ========================================================
   Field              Counts
   ================== ========================================================
   beat_position      sample beats taken at the port in this job, a
                      downlink beat counting N/16
   committed_groups   commits received in this job
   finished_groups    last outputs of groups taken at the output
   ================== ========================================================

A downlink beat counts N/16 positions, one per cycle that it holds the
array, so the sample and estimate leads of the DMA keep their meaning in
cycles in both directions. At N = 32 and 64 the sample walker also cuts
downlink bursts to 16 positions (8 or 4 beats) and spends a position budget
that refills by one each cycle and holds at most 24. Bursts then land at
about the rate that the array takes their beats. Without the budget, the
bursts released together at job start land at one beat per cycle and wait
in the reorder buffer for up to the whole lead, far beyond the 64-cycle RE
latency bound.

9. Clear
========

job_clear_i returns every bank to free, empties the commit queue and the
output FIFO, drops every slice in the array, clears the credits and the
pacing counters, and sets the sample port not ready until the next job start.
Coefficients and constants are data and keep their values.

10. Verification
================

The unit testbench (dv/unit/apply) drives the unit with models of the
former, the DMA and the demapper or normalizer. It runs six full-rate jobs,
one for each N in each direction, followed by 60 random jobs with random
direction, N, M, S, T and K, random gaps on the sample port, random
coefficient-write and commit timing, random release delays and random
re_ready_i. Downlink beats carry random words in the lanes at and above M. A quarter of the random jobs get a clear at a
random cycle, which aborts those still running, and one in ten of the others
gets a three-cycle reset at a random cycle.

.. table:: Testbench checks

   ================================ ==========================================
   Check                            Method
   ================================ ==========================================
   z of every layer of every RE,    integer reference over the testbench's own
   and of every antenna of every    copy of the banks
   downlink block
   RE tag, block index, last block  recomputed from the beat order
   bank constants                   bank_const_o against the group's commit
   published bank                   lowest free bank of the testbench's model
   pacing counters                  counted at the ports every cycle
   throughput                       uplink RE spacing of exactly N/16 cycles
                                    and downlink block spacing of one cycle in
                                    the full-rate jobs, across group
                                    boundaries
   idle after clear or reset        free bank 0, no RE, zero pacing, not ready
   ================================ ==========================================

The RTL assertions run in every simulation. The full-rate jobs hold the
sample stream until three groups are committed, because the former model
needs more time per group than the application at group start.

11. Implementation
==================

The unit was synthesized alone for the ASAP7 slow corner at a 2,083 ps
clock, with port delays of 60% of the period. The results below are the
synthesis estimates, before placement.

.. table:: Synthesis estimates

   ====== ========= ========== ========== ======= ===============================
   MaxM   Goal      Cells      Registers  Slack   Worst path
   ====== ========= ========== ========== ======= ===============================
   16     balanced  992,496    197,621    -7 ps   adder level 1 to level 2
   16     speed     1,099,951  197,622    330 ps  beat counter to smp_ready_o
   4      balanced  270,302    56,531     8 ps    slice counter to smp_ready_o
   ====== ========= ========== ========== ======= ===============================

These figures were taken before the adder trees were split into high and
low halves. With the split, and with the port delays of a unit run, the
unit meets 2,083 ps with 7 ps to spare (Matane-MIMO Synthesis Results,
section 3). The downlink coefficient select added later was not
synthesized as a unit, and its paths are timed only by the whole block.

12. Limitations
===============

The downlink coefficient select adds a fourth set of inputs to the operand
multiplexer of every MAC, and its timing has not been synthesized. The bank
invariant is proved without bound at MaxN = 4 and MaxM = 2, in both
directions (Matane-MIMO Formal Proofs, section 2). The unit has not been
simulated at that size.
