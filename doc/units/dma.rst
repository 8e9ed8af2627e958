===============
DMA (mtn_dma)
===============

1. Design
=========

The DMA moves every byte between the block and shared memory. Two read
engines fetch samples (master 0) and channel estimates, covariances and
descriptors (master 1), and one write engine stores LLR beats and group
reports. Three walkers turn the job context into bursts for the read
engines. The sample and estimate walkers are paced by the filter
application, and the covariance walker by the covariance factor unit.

The unit has five submodules and a package of its own.

.. table:: Submodules

   ===================== =====================================================
   Module                Contents
   ===================== =====================================================
   mtn_dma_pkg           read request and write burst types, burst helpers
   mtn_sample_walker     sample bursts of group g, symbol t, in job order
   mtn_estimate_walker   estimate bursts of group g, H-slot limit, span gating
   mtn_covariance_walker covariance bursts of span s in an IRC job
   mtn_read_engine       AR issue, 64 burst slots, reorder buffer, output FIFO
   mtn_write_engine      input queues, burst forming, staging buffer, AW, W, B
   mtn_dma               engine instances, master 1 priority, beat tags
   ===================== =====================================================

Every burst is INCR with 64-byte beats, at most 16 beats long, and never
crosses a 4 KB boundary. ARCACHE, ARPROT, AWCACHE and AWPROT are zero.

2. Ports
========

The ports are those that the top level uses. They are listed below.

.. table:: Ports

   ===================== ====== ============== ===================================
   Port                  Dir    Type           Description
   ===================== ====== ============== ===================================
   clk_i                 in     logic          clock
   rst_ni                in     logic          asynchronous reset, active low
   job_start_i           in     logic          job starts, job_ctx_i valid
   job_active_i          in     logic          job running
   job_abort_i           in     logic          abort sequence, until the clear
   job_clear_i           in     logic          return to the reset state
   job_ctx_i             in     job_ctx_t      job geometry and addresses
   ctrl_i                in     ctrl_t         sample, estimate, IRC and factor
                                                 leads
   rd0_*                 both   axi_ax_t,      AXI4 read master 0, samples
                                axi_r_t
   rd1_*                 both   axi_ax_t,      AXI4 read master 1, estimates,
                                axi_r_t        covariances and descriptors
   wr_*                  both   axi_ax_t,      AXI4 write master
                                axi_w_t,
                                axi_b_t
   desc_req_valid_i      in     logic          descriptor fetch request
   desc_req_addr_i       in     32 bits        descriptor address, 64-byte aligned
   desc_req_ready_o      out    logic          request taken
   desc_rsp_valid_o      out    logic          descriptor beat, one cycle
   desc_rsp_data_o       out    512 bits       descriptor beat
   desc_rsp_error_o      out    logic          RRESP was not OKAY
   est_valid_o           out    logic          estimate beat valid
   est_o                 out    est_beat_t     seq g, row n, last, 16 layers
   est_ready_i           in     logic          estimate beat taken
   hslot_release_i       in     logic          one H slot freed, in group order
   cov_valid_o           out    logic          covariance beat valid
   cov_o                 out    cov_beat_t     span s, last, 16 words
   cov_ready_i           in     logic          covariance beat taken
   cov_taken_i           in     SeqWidth+1     spans taken out of the R buffer
   linv_ready_i          in     SeqWidth+1     spans whose L^-1 is ready or
                                               whose span failed
   factor_remaining_i    in     16 bits        cycles left of span linv_ready_i,
                                               all ones when it is not factored
   smp_valid_o           out    logic          sample beat valid
   smp_data_o            out    512 bits       sample beat, in job order
   smp_ready_i           in     logic          sample beat taken
   pace_i                in     pace_t         application position
   wr_llr_valid_i        in     logic          LLR beat valid
   wr_llr_i              in     wr_beat_t      LLR beat, address, strobes, flush
   wr_llr_ready_o        out    logic          LLR beat taken
   wr_rep_valid_i        in     logic          report beat valid
   wr_rep_i              in     wr_beat_t      report beat
   wr_rep_ready_o        out    logic          report beat taken
   idle_o                out    logic          nothing outstanding anywhere
   write_idle_o          out    logic          nothing staged, every B returned
   abort_done_o          out    logic          no R beat, W beat or B owed
   read_error_o          out    logic          pulse, sample, estimate or
                                               covariance error
   write_error_o         out    logic          pulse, B response not OKAY
   ===================== ====== ============== ===================================

No port takes a transfer during reset or at the first clock edge after
it. Every ready and valid output is low during reset.

3. Read Engines
===============

A read engine takes burst requests of 1 to 16 beats. A request is admitted
only when a burst slot is free and its beats are reserved in the reorder
buffer, so read data is always accepted (RREADY is high outside reset). The
admitted burst is registered onto AR with its slot number as ARID. Slots are allocated and retired in issue order, so up to 64 bursts
are in flight with IDs 0 to 63.

The AR register has one skid entry behind it. A request is admitted while
the skid entry is empty, whatever ARREADY is, and a burst that meets a full
AR register waits in the skid entry. ARREADY therefore only moves the two
entries, and no path leads from it to the request ready or to the slot and
buffer counts. With ARREADY high a burst can still be admitted every cycle.
The count of beats still due on R is decremented from the registered beat,
one cycle after the handshake, so RVALID reaches no adder either.

Read data may return in any ID order and interleaved. Each beat is
registered as it arrives. Its buffer address is then looked up from its slot
(base plus beats received), and the beat is written in that cycle. Beats leave strictly in issue order
from a release pointer that waits for the valid bit of its entry. The buffer
RAM has one cycle of read latency, so a four-entry output FIFO takes every
read in flight and the engine sustains one beat per cycle.

.. table:: Read engine sizes

   ============================= ============== ==============
   Item                          Master 0       Master 1
   ============================= ============== ==============
   reorder buffer (512 bits)     256 beats      256 beats
   burst slots, ARID range       64, 0 to 63    64, 0 to 63
   output FIFO                   4 beats        4 beats
   ============================= ============== ==============

On master 1 a descriptor request goes ahead of any covariance or estimate
burst and is issued as one single-beat burst, and a covariance burst goes
ahead of any estimate burst. Each burst carries its kind through the burst
slot. A beat leaves the engine in issue order like any other beat and is
presented on desc_rsp for one cycle, on cov or on est by its kind.
desc_rsp_error_o is set when RRESP was not OKAY. read_error_o pulses two
cycles after a sample, estimate or covariance beat with a non-OKAY RRESP
is taken from R, whether or not the beat has been handed over, so a
covariance read error ends the job with BUS_ERROR as an estimate error
does. The beat itself is delivered unchanged.

Covariance and estimate beats share the reorder buffer of master 1 and
leave it in issue order. A covariance beat at the head waits for
cov_ready_i, and an estimate beat for est_ready_i. The covariance unit
must therefore take the beats of span s whenever s is at most
cov_taken_i, which holds because its R buffer is then free. The estimates
of span s are issued only after the covariance of span s has been taken
in whole, so they never wait for a covariance beat behind them.

4. Walkers
==========

The sample walker visits group g, then symbol t = 0 to T-1, then the
group's subcarriers, as one chunk of S_g x N/16 beats at
sample_base + t x sample_stride + k_first x 4N. Addresses are kept by adding
the symbol stride and the chunk size, with no multiplier. Each chunk is cut
into bursts of at most 16 beats that end at 4 KB boundaries. A burst whose
first beat has job-level index b is issued only when both conditions hold:

* b < beat_position + sample_lead,
* g < committed_groups.

The estimate walker issues group g as N beats at
estimate_base + g x group_stride, cut into bursts in the same way. Group g is
issued only when fewer than six groups hold an H slot (g minus the number of
hslot_release_i pulses) and first_beat(g) < beat_position + lead. The lead is
estimate_lead_neumann when the template's inverse mode is INV_NEUMANN or
INV_MATCHED with fallback disabled, and estimate_lead_cholesky otherwise.
first_beat(g) is summed by adding T x S x N/16 per group. In both walkers
a lead of zero is taken as one beat, because beat_position stays 0 until a
beat has been applied and the first burst would never be issued. The first
burst of a group also waits until 16M cycles have passed since the previous
group's first burst. Without this spacing the lead releases about five groups at
once at job start, and the last of them waits behind the others in the
Cholesky array long enough to miss the filter-ready bound (1,555 cycles
measured in use_case_1). Estimate beats are tagged on the way out with
seq = g, row = n and last on row N-1.

In a job with irc_enable set, the whitening array can set the pace
instead. It takes one group in 2 B_N + 13 cycles whatever M is, with
B_N = 16, 48 or 160 issues at N = 16, 32 or 64 (Whitening Array
Arithmetic, section 10.3). The first burst of a group in an IRC job
therefore waits max(16M, W_N) cycles, where W_N is that interval taken up
to a multiple of 16. The values of W_N are listed below.

.. table:: Group spacing of IRC jobs

   ======== ========== =========================
   N        W_N        16M is longer from
   ======== ========== =========================
   16       48         M = 4
   32       112        M = 8
   64       336        never
   ======== ========== =========================

Without it, the groups released at job start at N = 64 and M = 16 queued
in front of the whitening array, and the filter of group 4 in irc_slot was
ready 1,227 cycles after its last estimate beat. The spacing comes from a
table and one compare and is registered at job start, so no multiplier is
involved. Plain jobs keep the spacing of 16M cycles.

The sample and estimate walkers register pace_i and ctrl_i before the
comparison. The position
is one cycle old, which only delays an issue, because every pacing count
rises monotonically within a job.

In a job with irc_enable set, the covariance walker issues span s as
16, 48 or 160 beats (N = 16, 32, 64) at covariance_base + s x span_stride,
cut into bursts in the same way. Span 0 is issued from the cycle after job
start, and span s >= 1 once s <= cov_taken_i. The walker counts the
groups covered by the spans it has issued, adding span_length for each,
and stops after the span that reaches group_count, so the job has
ceil(groups / span_length) spans. The compare with cov_taken_i is
registered for the current and the next span, so the request valid leaves
a flop. While the covariance walker holds a request, every estimate
request waits, so every burst of a due span is issued before the next
estimate burst. Covariance beats are tagged with span = s and last on the
span's last beat.

In an IRC job the estimate walker also tracks the span s of group g by
counting groups up to span_length. The first burst of every group waits
until s < linv_ready_i, or s = linv_ready_i and factor_remaining_i is at
most FACTOR_LEAD. An all-ones factor_remaining_i marks a span that is not
being factored and never opens it, even with FACTOR_LEAD at all ones,
because that span's estimates would then enter the reorder buffer ahead
of its covariance. Both inputs are registered in the same cycle. The lead
is irc_lead_neumann or irc_lead_cholesky, chosen by the rule above. A
plain job ignores the new inputs and runs cycle for cycle as before.

The gate is evaluated again for each group. A restart of the span's
factorization returns factor_remaining_i to F(N). Because the input is
registered, a group can still start in the first cycle that shows the new
count, and after it no group of the span starts until the new attempt's
count is within FACTOR_LEAD. A request that is already presented to the
read engine when the gate closes is held until it is accepted, as the
handshake requires, and a group whose first burst has been accepted
issues the rest of its bursts. Such a group waits in its H slot for the
new attempt.

5. Write Engine
===============

LLR and report beats enter through their own two-entry register queues, so
the port bits reach only the registers behind the push enable, and the burst
decision selects between registers. An LLR beat is preferred. A report is taken when no LLR beat is waiting, when the open burst
is empty or sealed, or after the report has waited two cycles. Each taken
beat is written into the 64-entry staging RAM (512 data bits and 64 strobe
bits) and either joins the open burst or starts a new one.

A beat joins the open burst when its address is the next beat address and
the burst is neither sealed nor old. The open burst is closed and queued for
AW in any of these cases:

* it holds 16 beats,
* its last beat ends a 4 KB page,
* a beat had its flush or last bit set,
* the next beat is not contiguous,
* its first beat has been open for four cycles.

AW and W are driven from registers. The AW stage is the AW register and one
skid entry behind it. A closed burst is loaded into the stage when its skid
entry is empty, fewer than 64 bursts await B and the W queue (eight bursts)
will still have room when the stage empties. A burst counts as awaiting B
from the time it is loaded, and is counted off one cycle after its B
handshake, so neither AWREADY nor BVALID reaches an adder. When no closed
burst is queued, a closing burst is loaded straight into the AW stage, so
the stage adds no hold time.
The W queue is filled by the AW handshake, so W data never leads its
address. The W data follows from the staging RAM in burst order through a
four-entry FIFO and the W register, with WLAST on the last beat.
Bursts take AWID 0 to 3 in turn, and B responses may return in any order,
since only their number is kept. With AW and W ready,
a beat is seen on AW no more than 8 cycles after its handshake at
wr_llr or wr_rep.

write_idle_o is high when the input queues, the open burst, the staging buffer and
both queues are empty and every B has returned. write_error_o pulses one
cycle after a B response that is not OKAY.

With the memory in order at 200 cycles and every ready high, the write
engine sustains one W beat per cycle at N = 64 with 128-byte records,
with up to 49 bursts awaiting B (dv/unit/dma, job write_rate). The W
channel is driven from the W register, so no read multiplexer lies
between a flop and wr_w_o. ARVALID, RREADY, AWVALID, WVALID and BREADY
each leave a flop that drives only the port, beside the flop that the
engine itself reads, because the block's output delay leaves no time for
the internal load.

6. Abort Sequence
=================

job_abort_i is high from the start of the abort sequence until the
job_clear_i that ends it. While it is high the engines behave as listed
below.

.. table:: Engines during an abort

   ============== ===========================================================
   Engine         Behaviour
   ============== ===========================================================
   read engines   every request is taken and dropped, so no walker is left
                  holding one. An AR already in the AR register stays until
                  its handshake, and a burst in the AR skid entry is
                  dropped. R beats are taken as before.
   write engine   the input queues are emptied and their beats dropped, no
                  burst is loaded into the AW stage, a burst in the AW skid
                  entry is dropped, and the bursts whose AW is presented or
                  taken are sent in full. Each beat loaded into the W
                  register during the abort has WSTRB = 0.
   ============== ===========================================================

Each read engine counts the R beats still due, adding a burst's beats when
it is admitted and subtracting each beat taken from R, or all of them when
its burst is dropped from the skid entry. The engine is quiet when no AR is
waiting, no beat is due and no beat or error flag is in its input
registers. The write engine is quiet when no AW is waiting, the W
length queue and the W path are empty and no B is pending. abort_done_o is
high when all three engines are quiet. The reorder buffers may still hold
beats that no unit will read, and job_clear_i discards them. The input
queues are also emptied in the cycle of job_clear_i, because a beat may enter them in
the last cycle of the abort and must not be withdrawn without its
handshake.

7. Job Clear and Reset
======================

job_clear_i returns the walkers, the slot and buffer pointers, the valid
bits and every queue to the reset state. The scheduler clears
after a normal end, with nothing outstanding, or at the end of an abort
sequence. An assertion checks that abort_done_o is high when job_clear_i
arrives, and, after a normal end, that no burst is outstanding and nothing
is staged.

8. Verification
===============

The unit testbench (dv/unit/dma) runs a job list against an AXI memory
model with 200 cycles of latency, per-beat reordering and interleaving
across IDs, random ready and valid on every channel and injected error
responses. Read data is a function of the address. An application model
consumes samples and estimates at random rates, commits groups after their
estimates within three banks and releases H slots in order. A demapper model
writes records of 2 to 128 bytes with random flushes and group reports. In
IRC jobs a model of the covariance unit takes covariance beats at a random
rate into one R buffer, factors one span at a time for a random time with
occasional restarts, frees the R buffer up to 24 cycles before the span's
L^-1 is ready and reports an upper bound of the cycles left. Its second
L^-1 buffer is freed when the estimates of the span two back have been
taken, and the estimates of a span are taken only once its L^-1 is ready.
A job in which no stream moves for 20,000 cycles fails. It is then ended
with an abort, so that a run with a raised error limit goes on to the next
job.
The skid aborts hold the chosen readies until every chosen skid entry is
full. When a walker runs dry behind the holds for 400 cycles, because
sample bursts wait for commits and estimate groups for H slots, the
readies are released for 20 to 100 cycles and held again, up to eight
times.
In the irc_restart_hold jobs every span restarts 4 to 40 cycles after its
gate opened and one group spacing passed. In one of them ARREADY is held
low from 8 cycles before the gate opens until 24 cycles after the restart,
to leave group starts in the read engine and on the walker's handshake
when the restart comes.
Expected covariance addresses and bursts are computed from the layout of
the interface specification.

.. table:: Checks of the testbench

   ========================================= =================================
   Check                                     Where
   ========================================= =================================
   every sample beat in job order, data      application model
   every estimate beat, seq, row, last, data application model
   descriptor data and error flag            descriptor model
   burst length, 4 KB, size, INCR, ID reuse  memory model and assertions
   WLAST, W count per burst                  memory model
   every planned byte written exactly once   byte image after each job
   no byte written outside the records       byte image after each job
   read and write error pulse counts         after each job
   AW within 8 cycles of the beat            jobs with AW, W ready high
   one sample beat per cycle at 200 cycles   throughput jobs
   sample bursts and group starts within     walker monitor, every job
   the lead, a lead of zero as one beat
   a job completes with each lead register   lead_zero jobs
   at zero
   at least 16 bursts in flight (AR          inflight_n64_t7 on both masters,
   handshakes less last R beats)             inflight_n64_t1 on master 1
   no valid or ready in reset, request in    reset in mid-traffic
   the first cycle after reset
   abort: no new AR or AW, no strobed W,     aborts with bursts owed on every
   every read drained, every burst written   port, strict and random memory
   and answered, bytes inside the records
   abort: quiet within L + max(B_R, B_W) + 9 aborts with strict memory
   cycles of the start of the sequence
   abort: both skids full at the clear       every abort
   abort: staging buffer full                abort_stage_full job
   one W beat per cycle, 16 bursts in flight write_rate job
   several AWIDs, B responses out of order   every job, checked at the end
   every AR on master 1 inside the job's     AR monitor
   estimate, covariance or descriptor region
   covariance bursts, address and length in  AR monitor, IRC jobs
   plan order, 4 KB splits
   span s requested only after cov_taken     AR monitor, IRC jobs
   reached s
   every covariance beat, span, last, data,  covariance model
   only into a free R buffer
   group starts at the walker's handshake    walker monitor, every job
   at least 16M cycles apart, or
   max(16M, W_N) in IRC jobs
   first estimate burst of a span's group    AR monitor, IRC jobs
   after all of the span's covariance
   bursts, after its gate opened, and within
   the IRC lead of the job's mode
   after a restart, at most two groups of    AR monitor, IRC jobs
   the span reach AR until its gate opens
   again, one already in the read engine
   and one on the walker's handshake
   no estimate burst passes a covariance     AR monitor, IRC jobs with
   burst due for 2 cycles                    ARREADY high
   covariance read errors counted            irc_cov_errors job
   abort with covariance beats owed, and     irc_abort jobs
   with a covariance burst in the AR skid
   ========================================= =================================

The job list covers N = 16, 32 and 64, group sizes 2, 5 and 12, T = 1 and 14,
short last groups, 4 KB splits on both sides and at least one abort with R
beats owed on both read masters, W beats owed and two or more B responses
pending, and the run fails if any of these is missing. The IRC jobs cover
spans of 1 to 16 groups, a short last span, one span for the whole job,
FACTOR_LEAD at zero and at all ones, and fail the run without a covariance
span split at 4 KB, a covariance read error, a factor restart, a restart
that finds more than two groups of an open span still to start, a group
start that reaches AR after a restart, a group issued in the factor lead,
a group that waited for its gate, a covariance burst issued between
estimate bursts, an abort with covariance beats owed, and a group start
held to within one cycle of W_N or of 16M where 16M is the longer. The
irc_spacing jobs run N = 64 with M = 16 and N = 16 with M = 4 with every
other hold open. The plain jobs
get IRC leads of one beat, which they must ignore. The lead_zero jobs run
N = 64, M = 4, S = 6, T = 2 and 24 subcarriers against the memory in order
at 200 cycles with every ready high, each with one lead register at zero:
SAMPLE_LEAD, the Cholesky or the Neumann half of ESTIMATE_LEAD, or the
half of IRC_LEAD that an IRC job of the same mode uses. The write model
returns B responses out of order across IDs whenever the read models
reorder. With the memory in order at 200 cycles and every ready
high, master 0 delivers 2,688 beats in 2,688 cycles at N = 64, S = 6,
T = 14, both with a large sample lead and with the default lead of 208.
The inflight jobs are bound by the estimate fetch (M = 1, S = 2, 24
subcarriers, SAMPLE_LEAD and both halves of ESTIMATE_LEAD at 0xFFFF) and
run against the memory in order at 200 cycles with every ready high. The
most bursts in flight in seed 1 of ``make unit-dma`` are listed below.

.. table:: Bursts in flight at 200 cycles of latency

   ================= ==== ==== =========== ===========
   Job               N    T    Master 0    Master 1
   ================= ==== ==== =========== ===========
   inflight_n16_t1   16   1    3           8
   inflight_n32_t1   32   1    4           15
   inflight_n64_t1   64   1    4           22
   inflight_irc_n64  64   1    1           16
   inflight_n64_t7   64   7    23          21
   ================= ==== ==== =========== ===========

At T = 1 a job has only 12 sample bursts, and at N = 16 and 32 the six H
slots hold at most 96 and 192 estimate beats, so these jobs cannot reach
16 bursts on every master. The IRC job has one-group spans, and its count
on master 1 depends on how its covariance and estimate bursts overlap, so
it is printed and not judged. In inflight_n64_t1 master 1 delivers 768
estimate beats in 769 cycles, so its 256-beat buffer covers 200 cycles of
latency at one beat per cycle.
