=============================
Job Scheduler (mtn_scheduler)
=============================

1. Design
=========

The scheduler keeps the 16-entry job queue, runs one job at a time in push
order, and writes one completion record for every pushed job. For each job
it fetches the descriptor, checks it against the Matane-MIMO Interface
document, sections 4.4 and 11.2, computes the job geometry and broadcasts
the job context while the job runs. It also counts every job's deadline and
ends jobs early on an abort, a flush, an expired deadline or a bus error, as
given in the Matane-MIMO Interface document, section 10.

The unit has three parts.

.. table:: Submodules

   ==================== ======================================================
   Module               Contents
   ==================== ======================================================
   mtn_job_queue        job queue, 16 slots in push order, expiry and
                        retirement of queued jobs
   mtn_desc_check       descriptor and template checks, registered status
   mtn_job_geometry     group count, last group size and record bytes
   ==================== ======================================================

The queue keeps the template snapshots and the other job fields in two
slot arrays, because one 16-entry array of push_t would exceed the
4,096-bit limit that synthesis sets for flop memories. With the IRC fields
a template_t has 233 bits, so the snapshot array holds 3,728 bits.

2. Ports
========

The ports are those used by the top level and are listed below.

.. table:: Ports

   ===================== ====== ============== ===============================
   Port                  Dir    Type           Description
   ===================== ====== ============== ===============================
   clk_i                 in     logic          clock
   rst_ni                in     logic          asynchronous reset, active low
   push_valid_i          in     logic          push from the registers
   push_i                in     push_t         queue entry
   push_ready_o          out    logic          queue not full, not draining
   jobs_outstanding_o    out    6 bits         queued jobs plus running job
   ctrl_i                in     ctrl_t         drain and quiesce
   abort_valid_i         in     logic          ABORT written, one cycle
   abort_tag_i           in     16 bits        tag of the ABORT write
   flush_i               in     logic          CTRL.FLUSH written, one cycle
   desc_req_valid_o      out    logic          descriptor fetch request
   desc_req_addr_o       out    32 bits        descriptor address
   desc_req_ready_i      in     logic          request taken
   desc_rsp_valid_i      in     logic          descriptor beat
   desc_rsp_data_i       in     512 bits       descriptor words
   desc_rsp_error_i      in     logic          read response not OKAY
   job_start_o           out    logic          job start pulse
   job_active_o          out    logic          job running or aborting
   job_abort_o           out    logic          abort sequence under way
   job_clear_o           out    logic          return to idle, one cycle
   job_ctx_o             out    job_ctx_t      job context
   dma_idle_i            in     logic          no AXI transfer open
   abort_done_i          in     logic          no R, W or B outstanding
   write_idle_i          in     logic          every B response back
   read_error_i          in     logic          read error pulse
   write_error_i         in     logic          write error pulse
   output_done_i         in     logic          last LLR beat and report out
   group_event_valid_i   in     logic          group finished
   group_event_flags_i   in     group_flags_t  flags of a finished group
   cov_retry_i           in     logic          covariance factor restart,
                                               one cycle per restart
   completion_valid_o    out    logic          record written
   completion_o          out    completion_t   record
   status_o              out    sched_status_t status fields
   events_o              out    events_t       event pulses
   ===================== ====== ============== ===============================

3. Job Sequence
===============

A job passes through the states below. Jobs that fail before the start go
straight to FINISH, so they write their record without a job_start_o or a
job_clear_o pulse.

.. table:: States

   ========== ================================================================
   State      Action
   ========== ================================================================
   IDLE       take the head job when the queue is not empty and QUIESCE is
              clear; an unaligned descriptor address gives DESC_ERROR
   FETCH      hold desc_req_valid_o until desc_req_ready_i
   WAIT       wait for the descriptor beat; an error gives BUS_ERROR
   CHECK      DESC_ERROR from the registered checks
   GEOMETRY   16 cycles of division and record length
   START      job_start_o, context valid
   RUN        until output_done_i was seen with write_idle_i and dma_idle_i,
              or until a cause to end the job
   ABORT      job_abort_o until abort_done_i
   FINISH     completion_valid_o, job_clear_o after a started job
   ========== ================================================================

job_id counts the started jobs modulo 256.

The checks of CHECK are formed from the descriptor beat in the cycle it
arrives and registered in mtn_desc_check. A template with irc_enable set
adds the three checks of the Matane-MIMO Interface, section 11.2: the
direction is uplink, span_length is 1 to 16, and covariance_base and
span_stride are multiples of 64. With irc_enable clear these fields are not
checked. Descriptor words 9 and 10 are decoded for every job and carried in
the job context as covariance_base and span_stride.

4. Early End
============

A cause to end the job is accepted from the cycle after the pop until the
job reaches FINISH. The causes are listed below in the order in which they
rank when they arrive in the same cycle. The first cause is kept with its
status, and later ones are ignored.

.. table:: Causes

   ================ ============== ========================================
   Cause            Status         Condition
   ================ ============== ========================================
   bus error        BUS_ERROR      read_error_i or write_error_i
   flush            FLUSHED        flush_i
   abort            ABORTED        abort_valid_i with the job's tag
   deadline         DEADLINE_MISS  the job is late and its template has
                                   deadline_flag_only clear
   ================ ============== ========================================

A cause that arrives before the job starts is acted on in CHECK or at the
end of GEOMETRY, so the job goes to FINISH without a start. A pending
descriptor read is completed first, because its AR has been issued. A cause
in RUN moves the job to ABORT. There job_abort_o makes the DMA stop issuing
bursts and complete the open ones, and abort_done_i ends the state. FINISH
then clears every unit with job_clear_o, and the next job is popped in the
following cycle.

An ABORT write that finds no job, a job in FINISH or another tag raises the
abort_ignored event.

5. Deadlines
============

A free-running 32-bit counter serves as the time base. It is kept in two
16-bit halves, with the carry into the upper half decoded one cycle ahead.
A push stores its expiry time, the time base plus the deadline, in its
queue slot. The push reaches the queue one cycle after its APB access, so
the expiry time is the first cycle in which the job is late. Every slot and
the running job compare their expiry time with the time base in every
cycle, and the compare is an equality, so a wrap of the time base needs no
care. A deadline of zero is not armed.

A queued job that expires is marked, and so is every queued job at a flush.
A marked job is never popped. The first marked job in queue order is moved
to a retirement register at most once per cycle, and the register writes
the job's record (its tag with DEADLINE_MISS or FLUSHED) whenever the
running job does not write its own record in that cycle. A job in the
retirement register still counts in jobs_outstanding_o, so the reservation
stays exact.

The running job is late in the cycle its compare matches and stays late
until the next pop. At the pop the head's expiry time goes to the running
job, and a head that expires in the cycle of the pop makes the running job
late at once.

With a push in cycle P and a deadline d, the compare first matches in
cycle P + d + 1. The status is decided in the cycle the record is
written, and lateness in that same cycle counts. A record written by
cycle P + d therefore carries OK, and one written in cycle P + d + 1 or
later carries DEADLINE_MISS (Matane-MIMO Interface, section 10.3). A late
job in RUN with deadline_flag_only clear ends through ABORT. A job that
becomes late in its last cycle of RUN or in FINISH, after it has ended
normally, keeps its normal end, and its OK status becomes DEADLINE_MISS.
A late job with deadline_flag_only set runs on, its record has flag 5
set, and its status becomes DEADLINE_MISS where it would otherwise be OK.
The top-level test deadline_exact measures these edges (make test-top).

6. Geometry
===========

The geometry unit runs a restoring division of K - 1 by S, one quotient bit
per cycle over 12 cycles, which gives group_count = q + 1 and
last_group_size = r + 1 without a divide operator. In the same 16 cycles it
adds Q_m for one layer per cycle over m < M to form record_bytes.

7. Completion Record
====================

The record counts the group events of the job. The flags are formed from
them as listed below.

.. table:: Completion flags

   ====== ================ ===================================================
   Bit    Name             Source
   ====== ================ ===================================================
   0      retry            a group with retries
   1      failed group     a group with failed set
   2      erased layer     a group of either direction with an erased layer
   3      divergence       a group with divergent set
   4      fallback         a group with fallback set
   5      deadline flagged late under deadline_flag_only
   6      covariance retry a group with cov_retried set
   7      covariance fail  a group with cov_failed set
   ====== ================ ===================================================

The group event of an uplink group comes from the demapper, and its
flags.erased is set when the demapper erases any layer of the group (SINR
and Demapper Arithmetic, section 5.4). The group event of a downlink group
comes from the precoder normalizer, and its flags.erased is set when any
layer of the group is erased by the rule of the Matane-MIMO Interface,
section 7.2. A failed group of either direction erases every layer, so it
sets bit 2 as well as bit 1. The demapper sets cov_retried and cov_failed
from the covariance state of the group's span, so only the groups of an IRC
job set bits 6 and 7.

The scheduler also raises the events counted by the registers. Two of them
belong to IRC and are listed below.

.. table:: IRC events

   ============= ============================================================
   Event         Source
   ============= ============================================================
   cov_retry     cov_retry_i, passed on in the same cycle
   cov_fallback  a group event with flags.cov_failed set
   ============= ============================================================

cov_retry_i comes from the covariance factor unit, one cycle for every
restart of a span's factorization, and must arrive while a job is active or
in its FINISH cycle, which an assertion checks. The scheduler takes the
pulse rather than the registers, so that every event of the registers comes
from one port (events_o).

8. Status
=========

BUSY is high from the moment a job leaves the queue until its record is
written. DRAINED is high when DRAIN is set, the queue is empty, no retired
record waits and no job is taken. QUIESCED is high when QUIESCE is set, no job is taken and dma_idle_i
is high. jobs_outstanding_o changes on the same clock edge as the FIFO
count in the registers, so the reserved count stays exact.
