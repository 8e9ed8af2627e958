=========================
Matane-MIMO Interface
=========================

1. Overview
===========

Matane-MIMO detects the uplink and precodes the downlink of a 64T64R cell.
Software writes job templates and pushes jobs over APB. Each job reads its
descriptor, channel estimates and either uplink samples or downlink layer
symbols from shared memory over two AXI4 read masters, and writes LLRs or
antenna samples and group reports over one AXI4 write master. Uplink and
downlink jobs may be queued in any order. The block has one clock and one
active-low reset.

The block is configured per job: N of 16, 32 or 64 antennas, M of 1 to 16
layers, a subcarrier group size S of 2 to 12, a modulation per layer, a
direction and an inverse mode. A job covers up to 3,276 subcarriers by 14 symbols. Subcarriers
are numbered from the job's first subcarrier, so subcarrier k of a job is its
k-th subcarrier (k = 0 to K-1) and group g covers subcarriers gS to gS+S-1.
The last group may be short.

2. Ports
========

The ports are listed below. All AXI data buses are 512 bits wide and every
burst is INCR with 64-byte beats (AxSIZE = 6).

.. table:: Ports

   ======================= ====== ======= ==========================================
   Port                    Dir    Width   Description
   ======================= ====== ======= ==========================================
   clk_i                   in     1       clock, 480 MHz
   rst_ni                  in     1       reset, active low, asynchronous assert,
                                          release synchronous to clk_i
   psel_i .. pprot_i       in             APB4 slave request (12-bit address)
   pready_o, prdata_o,     out            APB4 slave response
   pslverr_o
   rd0_ar_o, rd0_arvalid_o out            AXI4 read master 0 address (samples)
   rd0_arready_i           in     1
   rd0_r_i, rd0_rvalid_i   in             AXI4 read master 0 data
   rd0_rready_o            out    1
   rd1_*                                  AXI4 read master 1 (channel estimates,
                                          descriptors), as master 0
   wr_aw_o, wr_awvalid_o   out            AXI4 write address
   wr_awready_i            in     1
   wr_w_o, wr_wvalid_o     out            AXI4 write data with byte strobes
   wr_wready_i             in     1
   wr_b_i, wr_bvalid_i     in             AXI4 write response
   wr_bready_o             out    1
   irq_o                   out    1       interrupt, active high level
   ======================= ====== ======= ==========================================

The AXI channel payloads are the packed structures of the package. Address
and write channels carry id (6 bits), addr (32 bits), len (8 bits), size,
burst, cache and prot. Read data carries id, data, resp and last. The write
response carries id and resp. Each read master gives every outstanding
burst its own ID and accepts read data of different IDs in any order,
interleaved. The write master may use several IDs, and B responses may
return in any order.

3. Memory Layout
================

All data is little-endian. A complex word is 32 bits with the 16-bit
two's-complement I part in bits 15:0 and the Q part in bits 31:16. Every base
address and every stride must be a multiple of 64 bytes.

.. table:: Addresses of job data

   ======================= =================================================
   Data                    Byte address
   ======================= =================================================
   Descriptor              the pushed descriptor address (one 64-byte beat)
   Uplink sample           sample_base + t * sample_stride + k * 4N + 4n,
                           antenna n of RE (t, k)
   Downlink layer symbol   sample_base + t * sample_stride + 64k + 4m,
                           layer m of RE (t, k)
   Channel estimate        estimate_base + g * group_stride + 64n + 4m,
                           antenna n and layer m of group g
   LLR record              output_base + t * output_stride + k * R,
                           R bytes for RE (t, k)
   Downlink antenna sample output_base + t * output_stride + k * 4N + 4n,
                           antenna n of RE (t, k)
   Group report            report_base + 64g
   ======================= =================================================

An LLR record holds R = sum of Q_m over layers m < M bytes, one byte per LLR.
Q_m is 2, 4, 6 or 8 for QPSK, 16-QAM, 64-QAM and 256-QAM. Layer 0 comes first,
and the LLRs of each layer are in NR bit order (b0, b1, ...). An LLR is an
8-bit two's-complement value from -127 to 127, positive when bit 0 is more
likely. Records are packed without gaps, so a record may straddle a 64-byte
boundary. Bytes outside requested records and reports are never written.

The channel estimate of a group is an N x 16 matrix stored as N rows of
64 bytes. Layers m at or above M are ignored.

A downlink job reads one 64-byte beat of layer symbols per RE and writes
N/16 beats of antenna samples per RE, every strobe set. A layer symbol is a
complex word whose parts are signed Q2.14, so a symbol of unit energy has
I^2 + Q^2 = 2^28 in integer units. Words of layers m at or above M are
ignored and count as zero. An antenna sample is a complex word in the
integer units of the 16-bit parts. The channel estimate of a downlink
group is the uplink estimate of the same antennas and users, and the
precoder of section 7.2 is formed from it by reciprocity.

4. Jobs
=======

4.1 Templates
-------------

There are eight job templates. Each has a staging copy, written and read over
APB, and a live copy. A write of any value to the template's COMMIT register
copies the whole staging copy into the live copy in one cycle. A push takes
a snapshot of the live copy of the selected template, so a job never sees a
template write made after its push, and software may write and commit the
template again as soon as the push has returned. The live copy is not
readable.

4.2 Push
--------

A push is three register writes: PUSH_CONFIG (template index and job tag),
PUSH_DEADLINE (cycles) and PUSH_DESCRIPTOR (descriptor address). The write to
PUSH_DESCRIPTOR performs the push. It is accepted when the job queue (16
entries) is not full, the block is not draining, and a completion record can
be reserved for the job. Otherwise it ends with PSLVERR, sets
IRQ_STATUS.PUSH_REFUSED and stores nothing.

Each accepted push reserves one of the 32 entries of the completion FIFO.
A reservation is held from the push until software pops the job's record,
so the FIFO can never overflow and a finished job never waits for space.
With no records unread, all 16 queue entries are usable. Software that
leaves records unread has fewer jobs available, down to none at 32 reserved
entries.

The tag is chosen by software and is copied into the job's completion
record. Tags should be unique among jobs that are queued or unread.

PUSH_DEADLINE holds the job's deadline in clock cycles, counted from the
cycle of the PUSH_DESCRIPTOR access phase. A deadline of zero means that the
job has none. Section 10.3 gives the rules of expiry.

4.3 Descriptor
--------------

The descriptor is one 64-byte beat of 16 little-endian 32-bit words.

.. table:: Descriptor words

   ====== ============ ==================================================
   Word   Bits         Field
   ====== ============ ==================================================
   0      11:0         first_subcarrier (0 to 3,275)
   0      27:16        subcarrier_count K (1 to 3,276)
   1      3:0          symbol_count T (1 to 14)
   2      31:0         sample_base
   3      31:0         sample_stride
   4      31:0         estimate_base
   5      31:0         group_stride
   6      31:0         output_base
   7      31:0         output_stride
   8      31:0         report_base, zero disables group reports
   9-15                reserved, ignored
   ====== ============ ==================================================

4.4 Execution
-------------

Jobs run one at a time in push order. The scheduler fetches the descriptor
on read master 1 and checks it before any data moves. A job whose check
fails ends at once with status DESC_ERROR. The checks are:

* the descriptor address is a multiple of 64 (a job whose address is not
  ends without a descriptor fetch);
* first_subcarrier + K is at most 3,276 and K is at least 1;
* T is 1 to 14;
* every base and stride is a multiple of 64 (report_base may be zero);
* the template's antenna code is valid, M is 1 to 16 and at most N, S is 2
  to 12, and the inverse mode is defined.

Every direction and inverse mode defined in the template runs in this
release, so status UNSUPPORTED is not produced. The mode chooses the
inverse of each subcarrier group as follows:

* Cholesky: exact inverse by the Cholesky array;
* Neumann: truncated Neumann series with k = neumann_terms (2 or 3, and
  0 or 1 select 2);
* matched filter: the series with k = 1, that is the inverse of the
  diagonal only;
* auto: the Neumann series when C(N, M) <= tau a, phi <= a and phi < 1,
  otherwise Cholesky.

In auto mode, a = neumann_level and tau = neumann_tau, phi is the
off-diagonal measure of the group's matrix (section 6), and C(N, M) =
2 M^2 (N + 1) / (N - 4)^2 is the constant of the bound in "Implementation
Tradeoffs of Linear Detection for Large-Scale MIMO", Theorem 3.1. A group
is divergent when phi >= 1. With fallback_enable set, a divergent group of
a Neumann or matched filter job is inverted by the Cholesky array instead,
and its report and completion record carry the fallback flag. The exact
rules are given in the Conditioning Monitor Arithmetic.

A job completes when every LLR beat and group report has its write response,
or when the abort sequence of section 10.4 has ended it. Its completion
record then enters the completion FIFO, the counters are updated, and
IRQ_STATUS.JOB_DONE is set (and JOB_ERROR for any status other than OK).

4.5 Job status
--------------

The status codes of the completion record are listed below.

.. table:: Job status

   ===== ============== =================================================
   Code  Name           Meaning
   ===== ============== =================================================
   0     OK             every output written
   1     DESC_ERROR     descriptor failed a check, nothing written
   2     BUS_ERROR      an AXI response was not OKAY
   3     ABORTED        ended by a write to ABORT
   4     DEADLINE_MISS  deadline expired, section 10.3
   5     FLUSHED        ended or retired from the queue by a flush
   6     UNSUPPORTED    reserved, not produced by this release
   ===== ============== =================================================

A read response other than OKAY on the descriptor ends the job with
BUS_ERROR before any data moves. A read response other than OKAY on samples
or estimates sets IRQ_STATUS.READ_ERROR, and a write response other than
OKAY sets IRQ_STATUS.WRITE_ERROR. Either ends the job with BUS_ERROR through
the abort sequence of section 10.4, from the abort cycle of section 10 and
whatever other bursts are outstanding.

When several causes end the same job, the first one decides the status.
Causes that arrive in the same cycle rank in the order BUS_ERROR, FLUSHED,
ABORTED, DEADLINE_MISS. An error response taken during the abort sequence
still sets its IRQ_STATUS bit but does not change the status.

5. Registers
============

Registers are 32 bits wide and word aligned. PSTRB is ignored and every
write writes the whole register. Bits outside the fields of a read-write
register are ignored on write and read as zero, except in template words 0
to 8, which read back as written (section 5.1). Every register and template
word without a stated reset value resets to zero. An access to an unmapped
address, a write to a read-only register or a read of a write-only register
ends with PSLVERR and has no effect.

Every access takes exactly one wait state. The access phase lasts two
cycles: the wait state, with PREADY low, and the completing cycle, with
PREADY, PRDATA and PSLVERR driven from registers. A write takes effect in
the completing cycle, and the cycle of an access phase named elsewhere in
this document is its completing cycle. PSLVERR is low outside the completing
cycle of a refused access.

A read returns the register as it stands in its wait state. No read has a
side effect. A value that changes at the end of the wait state therefore
shows in the next read, with one exception that keeps the effect of a write
visible to the access right after it:

- IRQ_STATUS returns its value in the completing cycle, so it includes the
  events of the wait state (for example ABORT_IGNORED after an ABORT write).

STATUS.QUEUED counts every push accepted by an earlier access. The
counters, COMPLETION_COUNT, the completion words and the rest of STATUS
are read as they stand in the wait state. An event is therefore never lost
between IRQ_STATUS and the FIFO: when software clears JOB_DONE before it
reads COMPLETION_COUNT, every record written before the clear is counted
by the read and every later record sets JOB_DONE again.

.. table:: Register map

   ======== =================== ==== =======================================
   Offset   Name                Type Description
   ======== =================== ==== =======================================
   0x000    ID                  RO   0x4D544E31
   0x004    VERSION             RO   0x00010001
   0x008    CTRL                RW   control
   0x00C    STATUS              RO   status
   0x010    IRQ_ENABLE          RW   interrupt enables, as IRQ_STATUS
   0x014    IRQ_STATUS          W1C  sticky events
   0x018    SAMPLE_LEAD         RW   sample lead in beats, reset 208
   0x01C    ESTIMATE_LEAD       RW   estimate leads in beats
   0x020    PUSH_CONFIG         RW   template index and tag of the next push
   0x024    PUSH_DEADLINE       RW   deadline of the next push, in cycles
   0x028    PUSH_DESCRIPTOR     RW   descriptor address, a write pushes
   0x02C    ABORT               WO   tag of the running job to end
   0x030    COMPLETION_COUNT    RO   records in the completion FIFO
   0x034    COMPLETION_WORD0    RO   head record, tag and status
   0x038    COMPLETION_WORD1    RO   head record, groups
   0x03C    COMPLETION_WORD2    RO   head record, retries and failures
   0x040    COMPLETION_POP      WO   any write removes the head record
   0x044    JOB_COUNT           RO   jobs completed since reset
   0x048    ERROR_COUNT         RO   jobs completed with a status other than OK
   0x04C    RETRY_COUNT         RO   Cholesky retries since reset
   0x050    FAILURE_COUNT       RO   failed groups since reset
   0x054    FALLBACK_COUNT      RO   groups that fell back since reset
   0x058    DEADLINE_MISS_COUNT RO   expired jobs since reset
   0x05C    COV_RETRY_COUNT     RO   covariance factor restarts (section 11.6)
   0x060    COV_FALLBACK_COUNT  RO   groups of failed spans (section 11.6)
   0x064    IRC_LEAD            RW   estimate leads of IRC jobs (section 11.6)
   0x068    FACTOR_LEAD         RW   L^-1 lead of IRC jobs (section 11.6)
   0x100    TEMPLATE0           RW   template 0, 16 words
   ...
   0x2C0    TEMPLATE7           RW   template 7, 16 words
   ======== =================== ==== =======================================

VERSION holds the major release in bits 31:16 and the minor release in
bits 15:0, so 0x00010001 is release 1.1.

The CTRL, STATUS and IRQ bits are below. Every counter is cleared by reset
only and saturates at 2^32 - 1.

.. table:: CTRL (0x008)

   ===== ============ ====================================================
   Bit   Name         Description
   ===== ============ ====================================================
   0     DRAIN        refuse pushes, run the queued jobs, then set DRAINED
   1     QUIESCE      start no new job; STATUS.QUIESCED once the running
                      job has completed and no AXI transfer is outstanding
   2     FLUSH        writing 1 flushes the queue and the running job
                      (section 10.2), reads as 0
   ===== ============ ====================================================

.. table:: STATUS (0x00C)

   ====== ============ ===================================================
   Bits   Name         Description
   ====== ============ ===================================================
   0      BUSY         a job is running
   1      DRAINED      DRAIN is set, the queue is empty and no job runs
   2      QUIESCED     QUIESCE is set, no job runs and no AXI transfer is
                       outstanding
   12:8   QUEUED       jobs in the queue, not counting the running job
   21:16  RESERVED     completion entries reserved
   ====== ============ ===================================================

.. table:: IRQ_STATUS (0x014) and IRQ_ENABLE (0x010)

   ===== ============== ==================================================
   Bit   Name           Set when
   ===== ============== ==================================================
   0     JOB_DONE       a completion record is written
   1     JOB_ERROR      a record with a status other than OK is written
   2     PUSH_REFUSED   a push ended with PSLVERR
   3     DESC_ERROR     a descriptor failed its checks
   4     READ_ERROR     an AXI read response was not OKAY
   5     WRITE_ERROR    an AXI write response was not OKAY
   6     DRAINED        STATUS.DRAINED rose
   7     QUIESCED       STATUS.QUIESCED rose
   8     ABORT_IGNORED  an ABORT write named no running job
   9     DEADLINE_MISS  a record of an expired job is written
   ===== ============== ==================================================

irq_o is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set.

.. table:: ESTIMATE_LEAD (0x01C)

   ====== ============ ===================================================
   Bits   Field        Description
   ====== ============ ===================================================
   15:0   CHOLESKY     lead for jobs that can reach the Cholesky array,
                       reset 1,400
   31:16  NEUMANN      lead for Neumann and matched-filter jobs without
                       fallback, reset 736. The reset covers the
                       estimate fetch (up to 266 beats in use case 2),
                       the filter-ready limit of 250 cycles and the
                       SAMPLE_LEAD reset, with 12 beats to spare, so
                       that a group's filter is committed before its
                       first sample burst is due.
   ====== ============ ===================================================

A lead is counted in sample beats of the filter application, one beat per
cycle at full rate. The sample walker issues a burst only when the burst's
group has a committed filter and its first beat lies less than SAMPLE_LEAD
beats ahead of the application. The estimate walker issues a group only
when the group's first sample beat lies less than the estimate lead ahead,
and no sooner than 16M cycles after the previous group started, which is the
matrix stream's initiation interval. Groups that the lead releases together
at job start would otherwise queue in front of the Cholesky array.
A lead written as zero acts as a lead of one beat and still reads as zero.

.. table:: PUSH_CONFIG (0x020)

   ====== ============ ===================================================
   Bits   Field        Description
   ====== ============ ===================================================
   2:0    TEMPLATE     template index
   31:16  TAG          job tag
   ====== ============ ===================================================

.. table:: Completion record words

   ====== ====== ===========================================================
   Word   Bits   Field
   ====== ====== ===========================================================
   0      15:0   tag
   0      19:16  status
   0      31:20  flags: 0 retry, 1 failed group, 2 erased layer,
                 3 divergence, 4 fallback, 5 ran on after its deadline
   1      12:0   groups processed
   2      15:0   Cholesky retries in the job
   2      31:16  failed groups in the job
   ====== ====== ===========================================================

Flag 2 is set by a group of either direction with an erased layer. A
failed group has every layer erased, so it always sets flag 2. After an
early end the counts of words 1 and 2 lie between zero and those of the
same job run to its end, and they are zero for DESC_ERROR. Reading the
completion words with the FIFO empty returns zero. A pop of an empty FIFO
ends with PSLVERR.

The events counted by the counters are listed below.

.. table:: Counters

   ==================== ===================================================
   Counter              Increment
   ==================== ===================================================
   JOB_COUNT            1 for every record written
   ERROR_COUNT          1 for every record with a status other than OK
   RETRY_COUNT          the record's Cholesky retries
   FAILURE_COUNT        the record's failed groups
   FALLBACK_COUNT       1 for every group whose report has the fallback bit
   DEADLINE_MISS_COUNT  1 for every record with status DEADLINE_MISS or
                        flag 5 set
   ==================== ===================================================

5.1 Template words
------------------

Template t occupies 16 words at 0x100 + 64t. Words 0 to 8 are the staging
copy and read back as written. A write to word 15 (COMMIT) copies the staging
copy to the live copy. Word 8 holds the fields of interference-rejection
combining (section 11.2), and words 9 to 14 are unmapped.

Word 8 bit 1 (pic_enable) and word 6 bits 31:16 (prior_scale) are the
template fields of soft-input parallel interference cancellation (PIC),
which this release does not yet contain. They read back as written, and no
unit of the block acts on them, so software must write them as zero.

.. table:: Template words

   ====== ====== =================== ========================================
   Word   Bits   Field               Format
   ====== ====== =================== ========================================
   0      0      direction           0 uplink, 1 downlink
   0      2:1    antennas            0: N = 16, 1: 32, 2: 64
   0      7:3    layers              M, 1 to 16
   0      11:8   group_size          S, 2 to 12
   0      14:12  inverse_mode        0 matched filter, 1 Neumann,
                                     2 Cholesky, 3 auto
   0      16:15  neumann_terms       k, 2 or 3
   0      17     fallback_enable
   0      18     deadline_flag_only
   1      31:0   modulation          layer m in bits 2m+1:2m, 0 QPSK,
                                     1 16-QAM, 2 64-QAM, 3 256-QAM
   2      15:0   es                  Es, unsigned Q1.15, uplink only
   3      31:0   noise               N0 in squared sample units, unsigned
                                     Q24.8, or alpha for downlink
   4      15:0   load_step           delta_0, unsigned Q0.16 of the
                                     normalized matrix
   4      31:16  mu_min              unsigned Q1.15
   5      15:0   neumann_level       a, unsigned Q8.8
   5      31:16  neumann_tau         tau, unsigned Q0.16
   6      15:0   llr_scale           unsigned Q8.8
   6      31:16  prior_scale         prior LLR scale of PIC in codes per
                                     nat, unsigned Q8.8 (not in effect)
   7      31:0   power_target        downlink power target T, unsigned
                                     integer in squared output units
   15            COMMIT              write only
   ====== ====== =================== ========================================

A downlink job reads direction, antennas, layers, group_size,
inverse_mode, the Neumann fields, fallback_enable, load_step, noise and
power_target. For a downlink job the block uses Es = 1.0 whatever word 2
holds, and noise is the regularization alpha of section 7.2 in the units
of N0. power_target is the sum over the N antennas of the expected
I^2 + Q^2 of one RE's antenna samples, in integer output units, when
every layer symbol has unit energy. The block does not keep headroom for
the peaks of the signal, so T must leave it below the full scale of
N x 2 x 32,767^2. T = 0 gives zero antenna samples.

6. Group Report
===============

When report_base is not zero, every group writes one 64-byte report with
all strobes set.

.. table:: Group report

   ======= ===========================================================
   Bytes   Field
   ======= ===========================================================
   0-1     group index g
   2       bits 2:0 inverse mode used, 3 fallback, 5:4 Cholesky
           retries, 6 failed, 7 divergent
   3       block exponent of A, signed
   4-5     erased-layer mask, bit m for layer m
   6-7     phi, unsigned Q8.8, saturated at 0xFFFF
   8-15    downlink fields, zero for uplink
   16-47   SINR of layers 0 to 15, 16 bits each, zero for downlink
   48-63   zero
   ======= ===========================================================

A SINR word holds exponent e in bits 15:11 and fraction f in bits 10:0. It
stands for (1 + f/2048) x 2^(e-16) when e is at least 1, and for zero when
e is 0. 0xFFFF stands for (2 - 2^-11) x 2^15 or more, infinite included.
Layers at or above M report zero.

The mode used (byte 2, coded as the template's inverse_mode) is 2 for a
group inverted by the Cholesky array, 1 for a Neumann group and 0 for a
matched filter group, and never 3. The fallback bit is set for a group
sent to the Cholesky array by the fallback rule of section 4.4. The
divergent bit is set when phi >= 1, in every mode. phi is reported in
every mode.

A downlink report has zero SINR words. Its erased-layer mask follows
section 7.2. Its bytes 8 to 15 hold two little-endian 32-bit words, listed below, which give
the group's precoder scale and power (Precoder Normalizer Arithmetic,
sections 4 and 7).

.. table:: Downlink report words

   ======= ====== ==========================================================
   Bytes   Bits   Field
   ======= ====== ==========================================================
   8-11    16:0   beta_mant, unsigned, zero for a failed group
   8-11    23:17  layer exponent e, signed (w_exp of every layer)
   8-11    31:24  beta_shift, signed, zero for a failed group
   12-15   26:0   power mantissa pm = F >> fs
   12-15   31:27  power shift fs = max(0, msb(F) - 26), zero for F = 0
   ======= ====== ==========================================================

F is the sum of the layer norms of the stored precoder, so the Frobenius
power of the precoder is ||P||_F^2 ~= pm x 2^(fs + 2e) in inverse squared
sample units. Bit 6 of byte 2 (failed) is also set for a group whose F is
zero.

7. Detection and Precoding
==========================

7.1 Detection
-------------

The received samples follow y = Hx + n, with x on the unit-energy NR
constellation of each layer. The detector forms A = Es G + N0 I with
G = H^H H, and applies the filter W = Es X H^H, where X is the inverse of
A chosen for the group. The gain of layer i is mu_i = K_ii with
K = Es X G, and the estimate x_hat_i / mu_i is demapped with max-log LLRs
scaled by the layer's post-equalization SINR and the template's
llr_scale. A layer whose mu is below mu_min, and every layer of a group
whose inverse failed, gets LLRs of zero (erasures).

X is A^-1 from the Cholesky factor in Cholesky mode. With D the diagonal
of A and E = A - D, the Neumann series gives X = D^-1 - D^-1 E D^-1 for
k = 2 and X = D^-1 - B + B D B with B = D^-1 E D^-1 for k = 3, and the
matched filter gives X = D^-1. In the series, a layer whose diagonal entry
of the normalized A is at most 2^-12 (an all-zero channel column with N0
near zero) is erased on its own. Its row and column of X are zero, and so
is its row of K. Its column of K is kept, because a weak channel column
still leaks into the other layers through the applied filter and their
SINR must count that term. Its LLRs are zero and its bit is set in the
report's erased-layer mask, and the other layers are detected as if the
layer were absent apart from that leak. The series
fails the group only when every layer is erased. Because the SINR and the
bias removal use the K and W of the applied filter, they stay exact for
the approximate inverse. The exact arithmetic is given in the arithmetic
documents, which the reference model follows bit for bit.

7.2 Precoding
-------------

A downlink job sends the layer symbols s (M x 1) of every RE through the
regularized zero-forcing precoder of its group and writes the antenna
samples x = beta P s. The downlink channel is H^T by reciprocity, so the
precoder is

.. code-block:: none

   P    = conj(H) A_dl^-1           (N x M)
   A_dl = H^T conj(H) + alpha I = conj(G) + alpha I

and beta = sqrt(T / ||P||_F^2) with T the template's power_target. With
unit-energy layer symbols the expected power of x summed over the antennas
is then T.

The block forms P with the uplink matrix stream and no further matrix
unit. A_dl is Hermitian, so (A_dl^-1)^T = conj(A_dl^-1) = (G + alpha I)^-1,
and therefore

.. code-block:: none

   P^T = (G + alpha I)^-1 H^H

This is the uplink filter W = Es A^-1 H^H with Es = 1 and N0 = alpha. A
downlink job therefore runs the Gram array, the inverse (Cholesky or
Neumann, as the template selects) and the filter former exactly as an
uplink job with es = 1.0 (0x8000) and noise = alpha, and the filter bank
holds P^T in the uplink layout (coefficient 64m + n holds P_nm). Every
layer of a downlink group carries the same exponent, so a sum over layers
needs no alignment. The filter application forms, for every antenna n < N,

.. code-block:: none

   x_n = beta * sum over m < M of P_nm s_m

in place of the uplink sum over antennas, and the precoder normalizer finds
beta from the layer norms that the former hands over with the filter and
scales and rounds every antenna sample to 16 bits (Filter Application
Arithmetic, section 4, and Precoder Normalizer Arithmetic). A group whose
factorization failed, or whose precoder is zero, writes zero samples and
sets the failed bit of its report. A layer that the series erases
(section 7.1) gets a zero precoder column, so its symbols add nothing to
the antenna samples, and beta follows from the power of the other layers.
The other layers are precoded as if the erased layer were absent.

A downlink layer m < M is erased when its group is failed (the failed bit
of the report, F = 0 included) or when its layer norm w_norm_m is zero.
An erased layer sets bit m of the report's erased-layer mask, so a failed
group sets the bits of all M layers, and a group with an erased layer
sets flag 2 of its job's completion record. A group with T = 0 erases no
layer for that reason alone. Layers at or above M never set a bit.

The power of a downlink group is that of its applied precoder, the squared
Frobenius norm of beta P as stored, and not the sample power of the group's
REs, which scatters with the layer symbols. The RZF precoder with alpha = 0
is the zero-forcing precoder, whose inter-user leakage is limited only by
the word lengths in Cholesky mode. The series inverses are approximate, so
a Neumann or matched-filter downlink group leaks far more (about 20 dB
below the signal at N = 64, M = 8 with k = 2), and the leakage figure of
the test plan applies to Cholesky mode only.

7.3 Latency Bounds
------------------

The bounds below hold with the memory at a fixed 200-cycle latency that
returns data in order, at the reset leads, and are measured at the ports.
A group's filter is ready when its filter bank is committed. When neither
SAMPLE_LEAD nor an earlier group holds the sample walker, the group's first
sample AR is presented in the third cycle after the commit.

.. table:: Latency bounds

   ============================================ ============================
   Path                                         Bound
   ============================================ ============================
   Last estimate beat of a group to its filter  250 cycles in Neumann mode
   ready                                        with k = 2 and fallback
                                                disabled; 1,000 cycles in
                                                every other mode, with
                                                fallback and in auto mode
   Last sample or layer-symbol beat of an RE to 64 cycles for records of at
   the write beat that carries it               most N/16 write beats
                                                (B <= N/16)
   Descriptor read to completion record, one    230,000 cycles
   full slot (3,276 x 14, N = 64, S = 6)
   ============================================ ============================

A group whose factorization is retried, and every group behind it in the
same job, may exceed the 1,000-cycle bound by the retry time. Groups of an
auto job leave the former in sequence order, so a Neumann group behind a
Cholesky group waits for it and is held to the 1,000-cycle bound.

7.4 Throughput
--------------

A job forms the filter of each group in the matrix stream (estimate fetch,
Gram array, inverse and filter former) while the filter application runs
the REs of earlier groups. The sustained group interval is the longest of
three times per group:

* the application time, T S max(N/16, B) cycles with B = ceil(R/64), the
  write beats of an R-byte record. The application takes one RE every
  N/16 cycles, read master 0 delivers one sample beat per cycle, and the
  write port takes one beat per cycle.
* the matrix stream interval, the longest of the estimate walker's group
  spacing of 16M cycles (section 5, ESTIMATE_LEAD), the Gram array's N
  cycles, the estimate fetch of N beats on read master 1 at one beat per
  cycle, the interval of the inverse unit the group takes, and that of
  the former's product stage, which every group passes in every mode.
* the bank turnover, (C + L + T S max(N/16, B) + D) / 3 cycles, with C
  the time from the claim of a bank to its commit, L the memory latency
  and D the drain of the application pipeline. Each of the three filter
  banks is held from its claim by the former until the last RE of its
  group has drained, and the sample fetch of a group starts only at its
  commit.

The unit intervals at N = 64 and M = 16 are 230 cycles for the Cholesky
array, 206 for the triangular stage of the former, 39 (k of 1 or 2) or 75
(k = 3) for the Neumann unit, and about 150 for the product stage, as
measured by make unit-chol, unit-former and unit-neumann. The estimate
fetch takes about 64 cycles (inflight_n64_t1 of make unit-dma). At M = 16
the walker spacing of 256 cycles is the longest in every mode. At M = 8
the spacing is 128 cycles, below the product stage. The unit intervals at
M = 8 are not specified, and are taken to be at most their values at
M = 16, so a group at M = 8 lies between 128 and 150 cycles on the series
and between 128 and 230 cycles on the Cholesky array before the bank
turnover is counted.

The terms of the bank turnover at N = 64 are listed below. L is 200 cycles
in the fixed mode of the testbench memory.

.. table:: Bank turnover terms at N = 64

   ===================================== ========= ===============================================
   Term                                  Cycles    Source
   ===================================== ========= ===============================================
   Claim to filter information, M > 8    143       make unit-former at M = 16 (two passes of the
                                                   product stage, as for every M > 8)
   Claim to filter information, M <= 8   79        the M = 16 figure less one product-stage pass
                                                   of 64 H rows, not measured
   Filter information to commit          18        make unit-demap
   Drain D, last sample beat to release  28        14 (make unit-apply) + 13 (make unit-demap)
                                                   + 1 release cycle
   ===================================== ========= ===============================================

The claim-to-commit time C is therefore 161 cycles for M > 8 and 97 cycles
for M <= 8. The throughput runs do not measure C. They agree with it at
S = 2, where the turnover gives 146 cycles at M = 8 and 167 cycles at
M = 10 against 147.7 and 169.0 measured (make test-throughput).

The sustained group interval at N = 64 and T = 14 follows in the table
below, in cycles. The records of the table's jobs need at most two write
beats, so B does not set the application time there. Auto mode is bounded
as Cholesky mode, because groups leave the former in sequence order.

.. table:: Sustained group interval, N = 64, T = 14

   ============================== ========== ========== ======= =======
   Mode and M                     S = 2      S = 4      S = 6   S = 12
   ============================== ========== ========== ======= =======
   every mode, M = 16             256        256        336     672
   Neumann and matched filter,    146 to 150 224        336     672
   M = 8
   Cholesky and auto, M = 8       146 to 230 224 to 230 336     672
   matched filter, M = 10         167        not run    not run not run
   ============================== ========== ========== ======= =======

At S = 2 and 4 with M = 16 the matrix stream limits the rate, and the
application waits for filters. A full slot of 3,276 subcarriers then takes
about 1,638 x 256 = 419,000 cycles at S = 2 and 819 x 256 = 209,664 cycles
plus the fill of the pipeline at S = 4 (212,299 measured by make
test-throughput). The slot bound of section 7.3 therefore holds at M = 16
from S = 4. From S = 5 the application time of 280 cycles exceeds the
walker spacing of M = 16, and the application limits the rate in every
mode. At S = 6 a slot takes about 183,500 cycles plus the fill.

8. Reset
========

rst_ni resets the whole block. While it is low, pready_o, every AXI valid
and every AXI ready are low, so no port accepts or starts a transfer. The
registers, templates, queue, completion FIFO and counters return to their
reset values, and every job is lost without a completion record. The first
APB access after the release of reset is served normally.

A reset does not complete AXI bursts that are open on the ports. Before the
block alone is reset, software must set CTRL.QUIESCE and wait for
STATUS.QUIESCED, which guarantees that no burst is open. Any other reset of
the block must also reset the AXI interconnect and memory ports attached to
it.

9. Ordering
===========

APB accesses are served one at a time, so template writes, commits and
pushes take effect in the order software issues them. A push snapshots the
live copy as it stands after every earlier access. A push that arrives in the
same cycle as a job start is judged on the queue occupancy before that
cycle, so it may be refused although the queue drains in the same cycle.

Jobs run one at a time, and every write of a job has its response before the
next job's descriptor is fetched. Within a job, LLR records or antenna
samples and reports are written in group order, but the order of bursts in
flight is free. Software
must not let the records or reports of one job overlap; if they do, which
byte is written last is not defined.

10. Abort, Flush and Deadlines
==============================

A job is running from the cycle it leaves the queue until the cycle its
completion record is written, which is the time STATUS.BUSY is set. A
running job can end early for four causes: a write to ABORT, a flush, an
expired deadline and a bus error. All four end it through the same abort
sequence (section 10.4). A job that has not started to move data when the
cause arrives finishes its descriptor read, if one is in flight, and then
ends with nothing written. Queued jobs end only by a flush or by their own
deadline, and never start.

The cycle in which a cause arrives is the abort cycle. It is the cycle
after the access phase of the ABORT or CTRL write, because the register
file passes the write on through a register, the cycle in which the
deadline expires, or, for a bus error, the second cycle after the failing
R beat is taken or the cycle after the failing B response is taken.

10.1 Abort
----------

A write to ABORT (0x02C, write only) carries a job tag in bits 15:0. Bits
31:16 are ignored. The abort ends the running job with status ABORTED when
that job has the tag. Otherwise it has no effect and sets
IRQ_STATUS.ABORT_IGNORED. This holds when no job is running and in the cycle
the record is written, so an abort that meets the completion of its job
never ends the next job. An abort whose tag matches a job that is already
in the abort sequence leaves the job's status unchanged and is not counted
as ignored.

10.2 Flush
----------

A write to CTRL with FLUSH (bit 2) set flushes. The bit reads as zero, and
the same write sets DRAIN and QUIESCE from bits 0 and 1 as usual. The flush
ends the running job with status FLUSHED through the abort sequence. Every
job that is in the queue at the flush is retired with status FLUSHED. Each
retired job gets its own record with its pushed tag, written into the
completion entry reserved at its push, so no record is lost when the FIFO
holds unread records. The queued jobs are retired at one per cycle within
20 cycles of the flush, and their records may come before the record of
the running job. Jobs pushed after the flush are not affected and start
when the running job has ended.

10.3 Deadlines
--------------

Every job with a deadline d other than zero counts it from the cycle P of
its PUSH_DESCRIPTOR access phase, whether it is queued or running. A job
whose record is written no later than cycle P + d never expires. A job
whose record has not been written by then expires in cycle P + d + 1, with
the effect below.

* A queued job is retired with status DEADLINE_MISS and its pushed tag into
  its reserved completion entry, whatever its place in the queue. Its
  record is written no later than cycle P + d + 20.
* A running job ends with status DEADLINE_MISS through the abort sequence.
* A running job whose template has deadline_flag_only set runs on to its
  end. Its record has flag 5 set and status DEADLINE_MISS, unless a bus
  error or another cause gives it its own status.

A record with status OK was therefore written within its job's deadline.
DEADLINE_MISS_COUNT and IRQ_STATUS.DEADLINE_MISS count and signal the
records of expired jobs when they are written.

10.4 Abort Sequence
-------------------

The abort sequence starts no later than three cycles after the abort cycle.
From then on the block presents no new AR or AW. An AR or AW that is
already presented stays valid until its handshake, as AXI requires. The
sequence then proceeds as listed below.

* Every outstanding R beat is taken and discarded. RREADY stays high.
* Every burst whose AW has been presented is completed with its full number
  of W beats. Beats that had not been presented on W at the start of the
  sequence carry WSTRB = 0. Bursts whose AW had not been presented are
  dropped.
* Every B response is taken. BREADY stays high.
* When no R beat, W beat or B response is outstanding, every pipeline,
  slot, reorder buffer, staging buffer and filter bank is cleared, the
  completion record is written, and the next queued job starts at once.

Templates, registers, the queue, the completion FIFO and the counters are
not affected. The next job runs as if the ended job had not been.

10.5 Time Bound
---------------

The bound below holds for a memory that keeps ARREADY, AWREADY and WREADY
high, returns R beats on each master at up to one per cycle, returns every
R beat at most L cycles plus the number of R beats ahead of it on that
master after its burst's AR handshake, and returns
a B response at most L cycles after the last W beat of its burst. Let B_R
be the larger number of R beats outstanding on one read master when the
sequence starts, and B_W the number of W beats still owed then for bursts
whose AW has been presented. The next job's descriptor AR is presented on
read master 1 at most L + max(B_R, B_W) + 16 cycles after the abort cycle.
B_R is at most 256 (the reorder buffer of each read master) and B_W at
most 128 (eight bursts of 16 beats), so the bound is never more than
L + 272 cycles.
When no job is queued, the record of the ended job is written within the
same bound. A memory that lowers a ready or delays a response adds its
delay to the bound.

10.6 Output Memory
------------------

In this section a record is the LLR record of an uplink RE or the antenna
samples of a downlink RE. No write of an ended job reaches memory after its
completion record is written, and no byte outside the job's records and
group reports is ever written, as for any job. Within the job's records and
reports the state depends on the status.

.. table:: Output memory after an early end

   ================= ======================================================
   Status            Bytes of the job's records and group reports
   ================= ======================================================
   ABORTED, FLUSHED, each byte holds either its value from before the job
   DEADLINE_MISS     or the value the job computes for it, in any mix,
                     and a record or report may be partly written
   BUS_ERROR         undefined, because a read error hands wrong data to
                     the datapath and a failed write leaves its burst to
                     the memory
   ================= ======================================================

A job that ends ABORTED, FLUSHED or DEADLINE_MISS writes each byte of its
records and reports at most once, and every byte it writes carries the
value that the same job writes there when it runs to its end. Which of
these bytes are written is not defined. Any record or report, the last one
before the end included, may lack some or all of its bytes, and none of the
bytes it holds from the job may differ from the job's value.

A job that ends before it starts to move data (DESC_ERROR, or any cause
during its descriptor read) writes nothing. A job that runs on
under deadline_flag_only writes all of its output.

11. Interference-Rejection Combining
====================================

11.1 Detection
--------------

Interference-rejection combining (IRC) is an option of uplink jobs, set by
irc_enable in the template, and works with every inverse mode. The channel
estimator leaves one interference-plus-noise covariance R (N x N,
Hermitian, positive definite, noise included) per covariance span, a run
of span_length consecutive groups of the job (1 to 16). Group g belongs to
span s = floor(g / span_length), and the last span may be short.

The block factors R = L L^H and whitens the channel, H~ = L^-1 H. The
Gram array, the conditioning monitor, the inverse units and the
triangular stage then run on H~ as for a plain job, with the noise level
of the whitened channel, which is one, in place of N0. They form
A~ = Es H~^H H~ + I and its inverse X chosen for the group. The applied
filter is

.. code-block:: none

   W = Es X B^H,    B = L^-H H~ = R^-1 H

which equals Es (Es H^H R^-1 H + I)^-1 H^H R^-1. It acts on the raw
samples, so the records, the filter application and the demapper are those
of section 7.1. The gain matrix is K = Es X G~ with G~ = H~^H H~, and the
SINR of layer i is

.. code-block:: none

   SINR_i = Es |K_ii|^2 / ( Es sum_{j != i} |K_ij|^2 + Es Re sum_j K_ij conj(X_ij) )

The last term is w_i R w_i^H, the noise and interference at the output of
layer i. With R = N0 I the IRC filter, gains and SINR equal those of the
plain job of section 7.1, and the specification requires the results of
the two jobs to agree as listed below, for every mode and for every N and M
with N/M of at least 2. At smaller ratios the channel is near singular, and
two roundings of one group cannot be held to these figures.

.. table:: IRC against plain MMSE at R = N0 I

   ============================ ==================================================
   Result                       Agreement
   ============================ ==================================================
   LLR                          abs(LLR_irc - LLR_plain) <= 2 + abs(LLR_plain) / 32
   reported SINR                within 0.1 dB where the plain SINR is above 0 dB
   erased-layer mask, mode used equal
   ============================ ==================================================

For IRC groups the reported exponent and phi are those of the whitened
matrix A~.

11.2 Fields
-----------

IRC uses template word 8 and descriptor words 9 and 10. Word 8 reads back
as written. The template's noise field is used only by the groups of a
failed span (section 11.5).

.. table:: Template word 8

   ====== ====== =================== ========================================
   Word   Bits   Field               Format
   ====== ====== =================== ========================================
   8      0      irc_enable          1 for an IRC job
   8      12:8   span_length         groups per covariance span, 1 to 16
   8      31:16  cov_load_step       delta_c, unsigned Q0.16 of the
                                     normalized covariance (Covariance
                                     Factor Arithmetic)
   ====== ====== =================== ========================================

.. table:: Descriptor words of IRC

   ====== ============ ==================================================
   Word   Bits         Field
   ====== ============ ==================================================
   9      31:0         covariance_base
   10     31:0         span_stride
   ====== ============ ==================================================

A job with irc_enable set adds three checks to those of section 4.4, and
fails them with DESC_ERROR:

* the direction is uplink;
* span_length is 1 to 16;
* covariance_base and span_stride are multiples of 64.

A job with irc_enable clear ignores word 8's other fields and descriptor
words 9 and 10.

11.3 Covariance Layout
----------------------

The covariance of span s starts at covariance_base + s * span_stride. It
holds the lower triangle of R in row order, row n (0 to N - 1) in
ceil((n + 1) / 16) beats, each row starting on a new beat and the rows
following each other without gaps. Word k of row n's beats (k <= n) is
R_nk, a complex word of section 3. Words k > n are ignored, except word 15
of row 0's beat, whose bits 7:0 hold the span exponent e_R, signed. The
covariance in squared sample units is R_nk * 2^e_R. The imaginary part of
a diagonal word is ignored. A span occupies the beats listed below.

.. table:: Covariance beats per span

   ======= ======= ==========
   N       Beats   Bytes
   ======= ======= ==========
   16      16      1,024
   32      48      3,072
   64      160     10,240
   ======= ======= ==========

The words carry about 16 bits, so the noise floor of a span with strong
interferers lies near the rounding of its words. From about 30 dB INR the
covariance as delivered can be indefinite, or its smallest pivots can lie
at the underflow limit of the factorization, and the span is then factored
with the loading of a retry (section 11.5). No covariance with interferers
up to 50 dB INR saturates the factorization, whether or not it retries
(Covariance Factor Arithmetic, section 8).

11.4 Order
----------

Covariances are read on read master 1, as INCR bursts of at most 16 beats
split at 4 KB boundaries. The covariance of span 0 is requested before any
channel estimate of the job. The covariance of span s + 1 is requested as
soon as the factor unit has taken span s's covariance out of its buffer,
that is when span s's factorization has succeeded or failed for good.
Until every burst of that covariance is issued, covariance bursts go
before estimate bursts.

The estimate walker issues a group of span s only when the L^-1 of span s
is ready, or when span s is being factored and the factor unit's own count
of the cycles left is at most FACTOR_LEAD. A group of a failed span is
issued once the failure is known. The rule is applied to each group before
its first estimate burst, so a restart of the span's factorization
(section 11.5) holds every group of the span that has not started. The
count cannot foresee a restart, so a group that started before it waits for
the new attempt. Its filter, and through the in-order matrix stream the
filters of the groups behind it in the same job, may exceed the bound of
section 11.7 by the time of that attempt, as section 7.3 allows for a
Cholesky retry. For IRC jobs the estimate lead of
section 5 is taken from IRC_LEAD in place of ESTIMATE_LEAD, because the
whitening lengthens the matrix stream. The starts of two groups of an IRC
job are also spaced by at least 48, 112 or 336 cycles for N of 16, 32 or
64, the interval of the whitening array, when that exceeds the spacing of
16M cycles of section 5. With the reset leads no group waits
for its span's factor after its estimate is issued.

Two L^-1 buffers hold the factors of two spans. The factor unit starts on
span s when its covariance has arrived and a buffer is free, and a buffer
is freed when the last group of its span has been whitened. An abort or
bus error clears both buffers with the rest of the block (section 10.4).

11.5 Retries and Failure
------------------------

A pivot of the covariance factorization at or below its underflow limit
(Covariance Factor Arithmetic) restarts the span from its kept covariance
with R + delta_c 16^r I for r = 1 and then 2. After a third underflow the
span fails. A span also fails, without a further attempt, when an attempt
that passes every pivot check saturates, that is when a column of the
working L^-1 leaves its range or the normalization clamps a covariance
word, which only a part larger than the largest diagonal can cause
(Covariance Factor Arithmetic, section 9). No L^-1 with a
clamped entry is used. The groups of a failed span are detected as plain
MMSE with the template's N0 (section 7.1), bit for bit as the same groups
of a plain job.

.. table:: IRC flags and counters

   ================================= ===========================================
   Place                             Content
   ================================= ===========================================
   group report byte 48, bit 0       group whitened (IRC used)
   group report byte 48, bits 2:1    retries of the group's span, 0 to 2
   group report byte 48, bit 3       the group's span failed (underflow or
                                     saturation), group detected as plain
                                     MMSE
   completion record flag 6          a span of the job was retried
   completion record flag 7          a span of the job failed
   COV_RETRY_COUNT (0x05C)           1 for every restart of a span's
                                     factorization
   COV_FALLBACK_COUNT (0x060)        1 for every group of a failed span
   ================================= ===========================================

Bytes 49 to 63 of the group report stay zero, and byte 48 is zero for a
job without IRC. A read response other than OKAY on a covariance beat ends
the job with BUS_ERROR as for estimates (section 4.5).

11.6 Registers
--------------

IRC adds the registers below to the map of section 5. The counters follow
the rules of section 5.

.. table:: IRC registers

   ======== =================== ==== ==========================================
   Offset   Name                Type Description
   ======== =================== ==== ==========================================
   0x05C    COV_RETRY_COUNT     RO   covariance factor restarts since reset
   0x060    COV_FALLBACK_COUNT  RO   groups of failed spans since reset
   0x064    IRC_LEAD            RW   estimate leads of IRC jobs in beats,
                                     bits 15:0 for jobs that can reach the
                                     Cholesky array (reset 1,600), bits
                                     31:16 for Neumann and matched-filter
                                     jobs without fallback (reset 936)
   0x068    FACTOR_LEAD         RW   bits 15:0, cycles before its span's L^-1
                                     is ready at which a group may be issued
                                     (reset 192, below the memory latency of
                                     200 cycles, so that the first estimate
                                     beat arrives after the L^-1)
   ======== =================== ==== ==========================================

A half of IRC_LEAD written as zero acts as a lead of one beat, as the leads
of section 5 do, and still reads as zero.

11.7 Targets
------------

The targets below hold with the memory at a fixed 200-cycle latency
returning in order, at the reset leads, and are measured at the ports.

.. table:: IRC targets

   ============================================== ==============================
   Path or figure                                 Bound
   ============================================== ==============================
   Slot: N = 64, M = 16, 256-QAM, S = 6,          LLRs bit exact with the
   Cholesky, spans of 8 groups, two interferers   reference model, job within
                                                  230,000 cycles of its
                                                  descriptor read
   Last estimate beat of a group to its filter    1,200 cycles with Cholesky,
   ready, every group of that slot                450 with Neumann k = 2 and
                                                  fallback disabled
   Last covariance beat of a span to its L^-1     2,300 cycles at N = 64
   ready, without retry
   RE latency                                     64 cycles, as section 7.3
   SINR against the double-precision IRC path,    within 0.2 dB
   N in {16, 32, 64}, M in {2, 4, 8, 16},
   N/M >= 2, 1, 2 or 4 interferers at INR up to
   40 dB, SNR up to 30 dB
   Mean post-equalization SINR at N = 64, M = 4,  at least 10 dB above plain
   two interferers at 20 dB INR, SNR 10 dB,       MMSE on the same slot
   covariance estimated from the residuals
   ============================================== ==============================

SNR is per receive antenna and layer, E|h_nm|^2 / N0, with unit-energy
symbols.

The double-precision path of the SINR figure whitens with the covariance
words as delivered, loaded as in the attempt with which the block's
factorization finished.

The slot bound holds at N = 64 for spans of 8 groups or more. The fetch
and factorization of one covariance take about 2,100 cycles, one after the
other, because the next fetch waits for the R buffer, and shorter spans
cannot hide them behind the application time of their groups. A full slot
then takes about 2,100 cycles per span.

The last figure cannot be read from group reports, because the SINR of a
plain job counts N0 alone. The reference model computes it for both jobs
from the applied filters, which the LLR comparison ties to the block, and
the true interference-plus-noise covariance.
