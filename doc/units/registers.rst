=============================
Registers (mtn_registers)
=============================

1. Design
=========

The register unit is the APB4 slave of the block. It holds the control
registers, the eight job templates, the push registers, the interrupt
registers, the counters and the 32-entry completion FIFO. The register map
and the software view are given in the Matane-MIMO Interface document,
section 5, and the registers of interference-rejection combining (IRC) in
section 11.6. The field definitions for software are in
sw/include/mtn_regs.h.

Every transfer takes one wait state, so its access phase is a wait state
followed by the completing cycle. The address is decoded in the setup phase
into a register select, which is registered together with the template index
and word, the word index of the registers below 0x080, PWRITE and the access
error. In the wait state the read word is picked from these registered
selects, either a register below 0x080 or the staging word of the addressed
template, and the error response adds a refused push or a pop of an empty
FIFO to the access error. Both are registered and leave flops in the
completing cycle, together with PREADY, so prdata_o, pslverr_o and pready_o
have no gate after their flops. The values a read returns are defined in the
Matane-MIMO Interface document, section 5. IRQ_STATUS is read with the
events of the wait state already set, and STATUS.QUEUED adds the push on its
way to the queue (push_valid_o).

A write takes effect in the completing cycle, as decided by the registered
error, so a refused push or pop has no effect. The push ready cannot fall
between the wait state and the completing cycle, because only APB accesses
fill the queue or set the drain bit. The completion FIFO can gain a record
in that window but cannot become empty, because only APB accesses pop it.
Assertions check both.

PREADY is a flop that is cleared by reset and set in the cycle after the
wait state of each access. The first access after reset is served normally.
An address that is not word aligned is unmapped.

The unit has two parts.

.. table:: Submodules

   ==================== ======================================================
   Module               Contents
   ==================== ======================================================
   mtn_template_bank    staging words, decoded live templates, live select
   mtn_fifo             completion FIFO, 32 records of completion_t
   ==================== ======================================================

2. Ports
========

The ports are those used by the top level and are listed below.

.. table:: Ports

   ==================== ====== ============== ================================
   Port                 Dir    Type           Description
   ==================== ====== ============== ================================
   clk_i                in     logic          clock
   rst_ni               in     logic          asynchronous reset, active low
   psel_i .. pprot_i    in     APB4           request, PSTRB and PPROT unused
   pready_o             out    logic          high in the completing cycle
   prdata_o             out    32 bits        read data, zero after an access
                                              that is not a read
   pslverr_o            out    logic          access error, with pready_o
   push_valid_o         out    logic          accepted push, one cycle
   push_o               out    push_t         tag, template snapshot,
                                              deadline, descriptor address
   push_ready_i         in     logic          queue not full, not draining
   jobs_outstanding_i   in     6 bits         jobs queued or running
   ctrl_o               out    ctrl_t         leads, IRC and factor leads,
                                              drain, quiesce
   abort_valid_o        out    logic          ABORT written, one cycle
   abort_tag_o          out    16 bits        bits 15:0 of the ABORT write
   flush_o              out    logic          CTRL written with FLUSH set
   completion_valid_i   in     logic          record written
   completion_i         in     completion_t   record
   status_i             in     sched_status_t scheduler status
   events_i             in     events_t       event pulses, covariance
                                              retries and fallbacks included
   irq_o                out    logic          interrupt
   ==================== ====== ============== ================================

3. Templates
============

The staging copy keeps every word 0 to 8 as written. A write to the COMMIT
word decodes the nine staging words into template_t and stores the result as
the live copy in the same cycle. Word 8 holds the IRC fields irc_enable,
span_length and cov_load_step (Matane-MIMO Interface, section 11.2), and
words 9 to 14 are unmapped. The word index of the address spans 16 words, so
the staging read returns zero for an index above 8, and the read multiplexer
never passes the end of the array. A push reads the live copy of the
template named in PUSH_CONFIG during the PUSH_DESCRIPTOR access, so the
snapshot includes every earlier commit and no later one.

4. Push and Reservation
=======================

A PUSH_DESCRIPTOR write is accepted when push_ready_i is high and fewer than
32 completion entries are reserved. The reserved count is the sum below,
and it never exceeds 32 (checked by an assertion). The count is compared
with 32 in the setup phase, which keeps its adders off the error register.
Only a push or a pop changes it, and both are APB accesses, so it is the same
in the access phase (also checked by an assertion).

.. table:: Reserved completion entries

   ==================== ======================================================
   Term                 Meaning
   ==================== ======================================================
   jobs_outstanding_i   jobs in the queue and the running job
   FIFO count           records not yet popped
   push_valid_o         an accepted push on its way to the queue
   ==================== ======================================================

The push is registered and reaches the scheduler one cycle after the access,
which is the setup phase of the next access at the earliest. The wait state
of that access already sees the job in the queue, and push_valid_o is still
added to STATUS.QUEUED so that the count never depends on this spacing. A refused push sets
IRQ_STATUS.PUSH_REFUSED, ends with PSLVERR and leaves PUSH_DESCRIPTOR
unchanged.

The completion FIFO cannot overflow, because every record has a
reservation. An assertion checks that a record never meets a full FIFO.

5. Abort and Flush
==================

A write to ABORT and a write to CTRL with bit 2 set are registered and
reach the scheduler as one-cycle pulses in the cycle after the access,
like a push. ABORT is write only, and FLUSH is not stored, so CTRL bit 2
reads as zero.

6. Interrupts and Counters
==========================

IRQ_STATUS bits are set from the event pulses of the scheduler, from a
refused push and from the rising edges of STATUS.DRAINED and
STATUS.QUIESCED. A set and a clear in the same cycle leave the bit set.
irq_o is driven by a flop of its own, which is loaded from the next values
of IRQ_STATUS and IRQ_ENABLE, so the line follows them in the same cycle
with no gate before the port.

JOB_COUNT, ERROR_COUNT, RETRY_COUNT and FAILURE_COUNT count from the
completion record. FALLBACK_COUNT counts the fallback event of each group
and DEADLINE_MISS_COUNT the deadline_miss event, which the scheduler raises
with the record of an expired job. COV_RETRY_COUNT adds one for every cycle
with events_i.cov_retry, which the scheduler passes on from the covariance
factor unit, and COV_FALLBACK_COUNT one for every cycle with
events_i.cov_fallback, which marks a group event with flags.cov_failed.
Every counter is cleared by reset only and saturates at 2^32 - 1.

7. Leads
========

The leads are stored here and used by the DMA, which reads them from
ctrl_o. The IRC leads are listed below.

.. table:: IRC leads in ctrl_o

   ===================== =========== ===== ====================================
   Field                 Register    Bits  Reset
   ===================== =========== ===== ====================================
   irc_lead_cholesky     IRC_LEAD    15:0  1,600
   irc_lead_neumann      IRC_LEAD    31:16 936
   factor_lead           FACTOR_LEAD 15:0  192, bits 31:16 read as zero
   ===================== =========== ===== ====================================

8. Verification
===============

The unit testbench in dv/unit/regs drives the register unit and the
scheduler together over APB, with a descriptor port stub that returns
descriptors from memory and a datapath stub that emits group events,
output_done_i, the idle signals and injected bus errors, and that takes a
random time to answer job_abort_o. In an IRC job the stub also sets the
covariance flags of the group events by span, as the job's tag selects, and
raises cov_retry_i at random while the job runs. A scoreboard matches every
completion record to its push by tag and checks the status, the group counts
and flags against the group events seen, the job context of every started
job and the deadline rules of the Matane-MIMO Interface document, section
10.3, measured from the cycle of the push. The counters are compared with
the events and pulses seen at the scheduler ports. The sequences are listed
below.

.. table:: Testbench sequences

   ===================== =====================================================
   Sequence              Checks
   ===================== =====================================================
   first access          PREADY low in reset, setup in the first cycle after
                         reset served with its one wait state
   reset values          every register, template word and lead in ctrl_o
   register access       read-write fields and their ctrl_o fields,
                         read-only writes, write-only reads, unmapped and
                         unaligned addresses, empty pop, staging read-back
                         of words 0 to 8
   interrupts            W1C, enables, irq_o, DRAINED and PUSH_REFUSED
   basic job             N = 64, M = 16, K = 3,276, record words and counters
   template snapshot     rewrite and commit while jobs run and wait, commit
                         left out, each job sees its pushed snapshot
   full queue            16 queued jobs, refused 17th push, record order
   reservation           20 unread records, refusal at 32 reserved with room
                         in the queue, release by a pop, 32 records held
   descriptor checks     every failing descriptor and template field, limits
                         that pass, every direction and mode, descriptor read error,
                         unaligned descriptor address
   IRC                   word 8 read back and in the job context, each IRC
                         check failing alone, span_length limits that pass,
                         the same faults ignored with irc_enable clear, IRC
                         in every inverse mode, record flags 6 and 7 in all
                         four combinations, random retry pulses counted
                         back to back, an IRC job aborted with its flags
                         kept
   geometry              K = 3,276 and short last groups for S = 2 to 12
   bus errors            read and write errors during a job, each ending it
                         through the abort sequence
   quiesce and drain     quiesce during a job, QUIESCED waiting for the DMA,
                         drain refusal and DRAINED
   abort                 no job, a wrong tag and a queued job's tag ignored,
                         abort of a running job, start of the abort within
                         three cycles, next fetch within three cycles of
                         abort_done_i, abort during the descriptor read, an
                         abort swept across the end of its job
   flush                 running job and 15 queued jobs flushed beside 12
                         unread records, QUIESCE set by the same write, a
                         push after the flush, a flush with no job running
   deadlines             queued job expiring behind the running one,
                         deadline of one cycle, running job aborted at
                         expiry, deadline_flag_only, expiry during the
                         descriptor read, deadlines swept across the job's
                         own duration
   counter saturation    every counter forced near its maximum, the
                         covariance counters included
   reset during a job    asynchronous reset with a job running and queued
   ===================== =====================================================
