==========================================
Whitening Array Arithmetic (mtn_whiten)
==========================================

1. Design
=========

The whitening array sits between the estimate stream of the DMA and the
Gram array. In a job with irc_enable set it whitens the channel estimate
of every group with the L^-1 of the group's covariance span, streams the
whitened channel H~ = L^-1 H to the Gram array in antenna order, then
forms B = L^-H H~ and writes it into the group's H slot in place of H.
A message on the bdone port tells the filter former that the slot is
complete and gives the exponent of B and a bound on the growth of the
filter energy.

H~ leaves with a fixed scale, so that its noise has the same variance in
every group and every span. The Gram array and the units behind it treat
H~ as a channel estimate in sample units with a fixed noise level in
place of the template's N0. B carries one block exponent per group.

Every sum below is an exact integer sum, so the order of accumulation is
free. Rounding and saturation happen only where this document names them.
M is the template layer count and N the antenna count of the job. Indices
n and k run over the antennas 0 to N - 1 and m over the layers 0 to 15.

2. Notation
===========

The operators used below are defined on unbounded two's-complement
integers. Complex values are rounded and clamped part by part.

.. table:: Operators

   ============== ==============================================================
   Operator       Definition
   ============== ==============================================================
   x >> s         arithmetic shift right (floor of x / 2^s)
   rnd(x, s)      (x + 2^(s-1)) >> s for s >= 1, x for s = 0, x * 2^(-s) for s < 0
   clamp16(x)     x clamped to [-2^15, 2^15 - 1], the range of a sample part
   bitlen(x)      number of bits of x > 0 (bitlen(1) = 1), and 0 for x = 0
   clog2(x)       smallest c >= 0 with x <= 2^c, that is bitlen(x - 1) for x >= 1,
                  and 0 for x = 0
   |x|            absolute value of an integer x
   \|z\|^2        Re(z)^2 + Im(z)^2 of a complex integer z
   conj(z)        complex conjugate
   ============== ==============================================================

Note that clamp16 is not the symmetric saturation of the Filter Former
Arithmetic. It keeps -2^15, so that a sample passes through unchanged.

3. Inputs
=========

The values used by the arithmetic are listed below.

.. table:: Inputs

   =============== ===============================================================
   Input           Use
   =============== ===============================================================
   h_nm            est_beat_t.data of row n, layer m, complex 16-bit sample units
   linv_nk         L^-1 buffer, row n and column k, complex with signed 18-bit
                   parts, zero above the diagonal (k > n)
   e               linv_info_t.exponent of the buffer, signed 8-bit
   failed          linv_info_t.failed of the buffer
   retries         linv_info_t.retries of the buffer
   M               template layers, 1 to 16
   N               antennas of the job, 16, 32 or 64
   span_length     template span_length, 1 to 16
   =============== ===============================================================

The covariance factor unit supplies L^-1 in squared-sample terms, that is
L^-1_true = linv * 2^e in units of 1/sample, with R = L L^H the covariance
of the span in squared sample units (Covariance Factor Arithmetic).

4. Whitened Channel
===================

4.1 Products
------------

Layers at or above M take no part in whitening. For every row n and
layer m < M the array forms

.. code-block:: none

   S_nm  = sum over k <= n of linv_nk * h_km

and S_nm = 0 for m >= M. Entries linv_nk with k > n are not used, whatever
the buffer holds there.

4.2 Scale and Rounding
----------------------

The whitened channel leaves at the fixed scale H~_int = 2^7 * H~_true,
where H~_true = L^-1_true H has complex noise of unit variance. Since
H~_true = S * 2^e, the entries are

.. code-block:: none

   st     = -(e + 7)
   ht_nm  = clamp16( rnd(S_nm, st) )

The noise of ht then has variance 2^14 in squared integer units, and the
rounding adds 1/6, which is not counted. The seven bits above unit noise
leave a part of 2^8 in true units, or a whitened entry of 48 dB above the
noise, before clamp16 acts. The shift st may be clamped to [-20, 60] in
hardware, which changes no result, because |S_nm| < 2^40.

4.3 Whitened Noise Level
------------------------

For a group with irc.irc set, the Gram array uses the noise level of the
whitened channel in place of the template's noise field (Gram Array
Arithmetic, section 4). It is the package constant WhitenedNoise, in the
Q24.8 format of the template's noise field:

.. code-block:: none

   WhitenedNoise = 2^22        (N0 = 2^14 in squared integer units of ht)

Every unit that takes N0 from the template for a plain group takes
WhitenedNoise for a whitened group.

5. Slot Matrix B
================

5.1 Products and Norms
----------------------

B replaces H in the product stage of the filter former. With the scale
of section 4 the product stage needs

.. code-block:: none

   B_true = 2^7 * L^-H_true * H~_int = 2^14 * R^-1 * H

because the inverse that the former forms is that of Es G~ + 2^14 I in the
integer units of ht. With R = N0 I this is H * 2^14 / N0, and the filter
equals that of the plain group. The array forms the exact products and
three norms:

.. code-block:: none

   P_nm  = sum over k >= n of conj(linv_kn) * ht_km
   C_n   = sum over k >= n of |linv_kn|^2            (column norm of L^-1)
   D_m   = sum over n of |ht_nm|^2                   (column norm of H~, m < M)
   F     = sum over n of C_n                         (Frobenius norm of L^-1)

Entries linv_kn with k < n are not used. P_nm = 0 for m >= M, because
ht_km = 0 there.

5.2 Exponent and Rounding
-------------------------

By Cauchy-Schwarz, |P_nm|^2 <= C_n D_m <= max C_n * max D_m. The shift of B
follows from the bit lengths of the largest norms:

.. code-block:: none

   bc     = bitlen( max over n < N of C_n )
   bd     = bitlen( max over m < M of D_m )
   T      = (bc + bd + 1) >> 1
   sb     = T - 14
   b_nm   = rnd(P_nm, sb)

Then |P_nm| < 2^T, and every part of b_nm lies in [-2^14, 2^14], so B
never saturates. sb lies in [-14, 26]. A group with an all-zero H~ has
b = 0.

B_true ~= b * 2^exponent holds with

.. code-block:: none

   exponent = clamp(sb + e + 7, -128, 127)

The clamp cannot act for e in [-121, 94], which covers every covariance
whose exponent e_R fits its signed 8-bit field.

5.3 Norm Shift
--------------

The product stage sets its layer shift from the row energy of the
whitened filter, which it knows from K and Y. Let Q~ = y ht^H be the
product that the stage would form from ht, as in a plain group, and
Q = y b^H the one that it forms from b. Since b = 2^-sb linv^H ht up to
its rounding, row i obeys

.. code-block:: none

   ||Q_i|| <= 2^-sb * sigma_max(linv) * ||Q~_i||

With w~_i = Es x_i H~^H the whitened filter row and w_i = w~_i L^-1 the
applied one, this bounds log2 of ||w_i|| / ||w~_i|| in the mantissa units
of the product stage, that is half the log2 of the energy ratio, rounded
up.

The array bounds sigma_max(linv)^2 in two ways and keeps the smaller
bound. The first is the Frobenius norm F of section 5.1. The second is
sigma_max(A)^2 <= ||A||_1 ||A||_inf, the largest column sum times the
largest row sum of the entry magnitudes, with |Re| + |Im| in place of
each modulus:

.. code-block:: none

   a_nk        = |Re(linv_nk)| + |Im(linv_nk)|       for k <= n
   U_k         = sum over n >= k of a_nk             (column sum)
   V_n         = sum over k <= n of a_nk             (row sum)
   G           = (max over k < N of U_k) * (max over n < N of V_n)
   bv          = min( clog2(F), clog2(G) )
   norm_shift  = ((bv + 1) >> 1) - sb

Then sigma_max(linv) <= 2^((bv + 1) >> 1). Entries linv_nk with k > n are
not used. Note that clog2 and the minimum commute, so bv is also
clog2(min(F, G)).

For a real diagonal linv, as from R = N0 I, G is the square of the
largest diagonal entry d, and norm_shift = ceil(log2(d)) - sb is the true
growth rounded up to whole bits. A complex diagonal entry costs
at most log2(sqrt(2)) bits more through |Re| + |Im|. F is kept because it
is the smaller bound for an L^-1 with many entries of similar size in
its lower triangle.

The product stage adds norm_shift to the amplitude shift of every layer
and exponent + norm_shift to its layer exponent (Filter Former
Arithmetic, section 12.4), so that no coefficient saturates more than in a
plain group. norm_shift is signed. It is negative for a strong H~, where
the filter shrinks from the whitened row to the applied one, and the
coefficients of W then keep the bits that a plain group keeps. For a
white covariance with d in (2^16, 2^17), norm_shift equals
31 - ((bc + bd + 1) >> 1) and becomes negative once bc + bd reaches 63.
Since bc is 33 or 34, this needs the strongest layer of H~ to hold
2^14 / N or 2^15 / N times the whitened noise per entry (30 or 33 dB at
N = 16).

Because max C_n <= sigma_max(linv)^2 <= min(F, G) <= N * max C_n, bv lies
in [bc - 1, bc + log2(N)] for a non-zero linv, and D_m <= N * 2^31 gives
bd <= 32 + log2(N). norm_shift therefore lies in the ranges below for
every input of section 3, and fits its signed 8-bit field.

.. table:: Range of norm_shift

   ======= ============
   N       norm_shift
   ======= ============
   16      -5 to 16
   32      -5 to 17
   64      -6 to 17
   ======= ============

The lower end needs a layer of H~ that is saturated in every entry, and
the upper end an H~ with no D_m above 1.

6. Groups and Spans
===================

6.1 Span and Buffer
-------------------

Group g belongs to span s = floor(g / span_length), and span s uses L^-1
buffer s mod 2. The array starts the arithmetic of a group only when
linv_valid_i of that buffer is set and linv_info_i.span equals s. It reads
no buffer outside that condition. The H beats of the group are taken
while it waits.

6.2 Whitened Groups
-------------------

A group whose buffer has failed = 0 is whitened. Its beats on h_o carry
ht with irc.irc = 1, irc.cov_retries = retries and irc.cov_failed = 0. Its
H slot receives b, all 16 layers, with zero in layers m >= M.

6.3 Groups of a Failed Span
---------------------------

A group whose buffer has failed = 1 is not whitened. Its beats pass to
h_o unchanged, all 16 layers, with irc.irc = 0, irc.cov_retries = retries
and irc.cov_failed = 1. The Gram array then uses the template noise, so
the group is detected bit for bit as in a plain job. Its H slot receives
the H beats unchanged. Its bdone message carries exponent 0 and
norm_shift 0.

6.4 Buffer Release
------------------

A buffer is released (linv_release_o for one cycle, with
linv_release_buf_o) after the array has read the last L^-1 entry for the
last group of the span, or for a failed span after its last group has
passed. The last group of a span is the one at position span_length - 1
in the span, or the last group of the job.

6.5 Plain Jobs
--------------

In a job with irc_enable clear the estimate beats pass to h_o unchanged
through one register stage. There are no H slot writes, no bdone
messages and no L^-1 reads.

7. Outputs
==========

Beats leave on h_o in antenna order, one beat per row n < N, with the
fields listed below.

.. table:: h_o fields

   ============== ===============================================================
   Field          Value
   ============== ===============================================================
   seq            seq of the group's H beats
   row            n
   last           1 on row N - 1
   irc            section 6, zero in a plain job
   data           ht_n (whitened group) or h_n (failed span)
   ============== ===============================================================

The H slot of group g is slot g mod 6, with row n of the slot holding row
n of b or of H. Rows of b are written in the order 15 down to 0, then 31
down to 16, and so on. The bdone message of a group follows the last
write of its slot and has the fields below. Messages leave in group
order, one per group of an IRC job.

.. table:: bdone fields

   ============== ===============================================================
   Field          Value
   ============== ===============================================================
   seq            group sequence number
   slot           seq mod 6
   exponent       section 5.2 for a whitened group, 0 otherwise
   norm_shift     section 5.3 for a whitened group (signed), 0 otherwise
   ============== ===============================================================

8. Word Lengths
===============

The sums are held at the widths below, which cannot overflow for the
input ranges of section 3.

.. table:: Accumulators

   ============== ======= ===================================================
   Sum            Bits    Bound
   ============== ======= ===================================================
   S, P           41      64 terms of two 18 x 16 products
   C              42      64 terms of two squares of 18 bits, unsigned
   F              47      2,080 terms of two squares of 18 bits, unsigned
   D              38      64 terms of two squares of 16 bits, unsigned
   U, V           25      64 terms of 19 bits, unsigned
   G              49      product of two 25-bit sums, at most 2^48
   ============== ======= ===================================================

9. Accuracy
===========

H~ has one rounding, with an error of at most 1/2 in each part against a
noise standard deviation of 2^7 / sqrt(2), about 90, in each part. B has
one rounding with an error of at most 1/2 in each part. Its scale comes
from a bound, which for a spread channel lies about log2(sqrt(N)) bits
above the largest entry, so the largest part of b typically lies between
2^11 and 2^14. The product stage loses as many bits of W as norm_shift
overstates the growth. The overstatement is the rounding up to whole
bits plus the slack of the bound of section 5.3, which is at most
log2(sqrt(N)) bits and none for a real diagonal L^-1.

The bound of section 5.3 holds for b before its rounding. Where the growth
is exactly a power of two, as for R = N0 I with N0 a power of four and a
negative norm_shift, the rounding of b can take a row of W slightly above
2^norm_shift times the whitened row, by a few hundredths of a bit for a
poorly conditioned H~, and a coefficient of that row can then saturate
in the product stage.

At R = N0 I the whitened group and the plain group of the same channel
round different matrices, A~ and A, in the Gram array and the inverse,
because H~ is H times 2^7 / sqrt(N0) rounded. Their filters therefore
carry independent rounding errors of the same size. In a poorly
conditioned group at high SNR these errors, and not the bits of W that
the rounding up of norm_shift costs, set the difference between the LLRs
of the two jobs. The norm shift is therefore still rounded up, which
keeps the saturation margin of a plain group, and section 5.3 is
unchanged.

10. Structure and Timing
========================

10.1 Ports
----------

The ports of the array are listed below. The L^-1 ports are those of the
covariance factor unit.

.. table:: Ports

   ================== ====== ================= ==================================
   Port               Dir    Type              Description
   ================== ====== ================= ==================================
   job_ctx_i          in     job_ctx_t         template and antenna count
   job_clear_i        in     logic             clears every state
   est_valid_i, ..    in     est_beat_t        H beats from the DMA
   h_valid_o, ..      out    est_beat_t        beats to the Gram array
   linv_valid_i       in     2 bits            buffer valid
   linv_info_i        in     2 x linv_info_t   buffer contents
   linv_read_*        out                      read of row, chunk and buffer
   linv_read_data_i   in     row18_t           16 entries, the cycle after the read
   linv_release_o     out    logic             buffer release pulse
   hbuf_write_*       out                      H slot write, IRC jobs only
   bdone_valid_o, ..  out    bdone_t           slot complete message
   ================== ====== ================= ==================================

10.2 Structure
--------------

The array has 256 complex multiply-accumulate cells, 16 terms by 16
layers. Every multiply has its own stage, and every adder-tree level its
own register. The L^-1 entries and the H~ row of an issue are registered
as they return from their buffers, and the operands are selected from
these registers in the next cycle.

H~ row n is formed in floor(n/16) + 1 issues, one for each chunk of 16
columns, with one L^-1 read of row n and that chunk. An adder tree sums
the 16 terms, and one of two row sums per layer adds the chunks. An issue
is made as soon as the H rows that it multiplies are in the array's copy
of H, so H~ starts with the first H beat of a group. The first whitened
group of a span issues the rows in order, each row's chunks one after the
other. It also keeps rows 0 to 6 of every diagonal block of L^-1, entries
0 to the row, in registers. The later groups of the span take the
diagonal chunks of these rows from the kept entries and make no read for
them. In these groups a block c > 0 whose H rows are all in when the
block begins is issued in nine items: the rows 16c + p and 16c + 14 - p
for p = 0 to 6, then rows 16c + 7 and 16c + 15. Each row of an item first
takes its c chunks left of the block. The diagonal chunks of a pair then
share one issue. Terms 0 to p take the kept row 16c + p with H rows 16c
to 16c + p, and terms p + 1 to 15 take the read row 16c + 14 - p in
reverse, entry 15 - t with H row 16c + 15 - t. A second adder tree over
terms 0 to 6 gives the sum of the shorter row, and the longer row takes
the rest. A block then takes 16c + 9 issues in place of 16c + 16. The
second row of a pair leaves the row sums one cycle after the first, so
the issue after a pair completes no row. H~ rows are written to the H~
store in any order and leave for the Gram array in row order.

B is formed 16 rows at a time. For rows 16c to 16c + 15 the array reads
L^-1 row k, chunk c, and H~ row k for k = N - 1 down to 16c, and each cell
keeps one entry of P. Row 16c + j is complete at k = 16c + j, so the rows
of a chunk leave one per cycle without stalling the next chunk. A group of
a failed span passes through the same cells with a unit coefficient and a
shift of zero.

The norms C and F and the bound G of sections 5.2 and 5.3 depend on L^-1
alone. They are formed from the L^-1 reads of the first whitened group of
each span and kept for its later groups, while D is formed for every
group. The column sums U are held in registers, and the row sum V_n in
one accumulator whose largest value is kept as the rows complete. The
largest U is found by a tree of four-input comparisons, one level per
stage. G is formed by two multiplies of 25 x 13 and 25 x 12 bits in one
stage, and G - 1 by their sum in the next. The bound is ready before the
exponent of section 5.2, so it adds no cycle to bdone.

The storage of the array is listed below.

.. table:: Storage

   ================ ============== ============================ ====================================
   Store            Words x bits   Built from                   Use
   ================ ============== ============================ ====================================
   H copy           64 x 512       registers                    16 rows read per issue
   H~ rows          64 x 512       RAM, 8 macros of 64 x 64     stream to the Gram array, B reads
   Column norms C   64 x 42        registers                    bound of section 5.2
   Column sums U    64 x 25        registers                    bound of section 5.3
   Kept L^-1 rows   4 x 28 x 36    registers                    diagonal chunks of rows 0 to 6
   Issue operands   576 + 512      registers                    L^-1 entries and H~ row of an issue
   Output FIFO      4 x 535        registers                    h_o
   ================ ============== ============================ ====================================

10.3 Timing
-----------

The next group's H beats are taken while B of the current group is formed,
and its H~ starts after the last B issue. At N = 64 the first group of a
span takes 160 issues for H~ and 160 for B. A later group takes 146 H~
issues when its H beats arrive one per cycle as H~ proceeds, because the
second block then begins before its rows are in, and 139 when they are
all in, as in a group that waits behind the one before. B keeps one sum
per cell and a cell adds one product per cycle, so chunk c of B takes
N - 16c issues at every layer count. The L^-1 buffer gives one row chunk
per cycle, so no part of the schedule shortens with fewer layers.

The figures below were measured by make unit-whiten with the L^-1 ready
before the first beat and the outputs always ready. The latencies are
those of a group on an idle array with its H beats arriving one per
cycle. The interval is that of groups back to back with every input
ready, for the later groups of a span of six and for spans of one group.
The figures are the same at M = 1, 8 and 16.

.. table:: Whitening latency and interval

   ===== ============== ==================== ==================== =========== ==========
   N     Group          Last H beat to last  Last H beat to bdone Issues, H~  Interval
                        H~ beat valid                             and B
   ===== ============== ==================== ==================== =========== ==========
   64    first of span  111                  281                  160 and 160 334
   64    later          101                  271                  146 and 160 317
   32    every          31                   89                   48 and 48   109, 110
   16    every          15                   41                   16 and 16   46
   ===== ============== ==================== ==================== =========== ==========

At N = 32 the second block goes in order when its H rows arrive while it
runs, and at N = 16 the one block always does, so the kept rows change the
latencies there by nothing and the interval by one cycle at most. An H
beat of a plain job reaches h_o one cycle after it is taken.
