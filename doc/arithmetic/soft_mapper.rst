==========================================
Soft Mapper Arithmetic (mtn_soft_mapper)
==========================================

1. Design
=========

The soft mapper turns the a-priori LLRs of a soft-input parallel
interference cancellation (PIC) job into soft symbols and group
constants. The LLRs arrive as records in the layout of the job's LLR
output, read back from memory by the prior walker. For layer j of every
resource element (RE) the mapper forms the mean xbar_j = E[x_j] and the
variance E_j = E\|x_j\|^2 - \|xbar_j\|^2 of the transmitted symbol under the
priors. It writes the 16 means of each RE into the soft-symbol FIFO, which
the filter application reads in RE order, and averages the variance of
every layer over the REs of the group. From the clamped average Ebar_j it
computes the three group constants s_j = sqrt(Ebar_j / Es), 1/s_j and
Es/Ebar_j and keeps them in the group-constant store until the group's
filter is committed.

The priors are taken as independent bits. The NR constellations are Gray
labelled and separable in I and Q, so each coordinate of a symbol is a
nested form of its bits, for 256-QAM

.. code-block:: none

   (1 - 2b0) (8 - (1 - 2b2) (4 - (1 - 2b4) (2 - (1 - 2b6)))) / sqrt(170)

and with E[1 - 2b_k] = t_k = tanh(L_k / 2) the mean and the second moment
of a coordinate are nested polynomials in the t_k. The t_k come from a
constant tanh table through a job table that is filled at job start for
the template's prior LLR scale.

Symbols are on the unit-energy grid of the constellation, as are the
demapper's. The template's Es is the symbol energy assumed by the filter,
so E_j = Es e_j, where e_j is the variance of the unit-energy symbol, and
the mapper works with e_j and its group average rho_j = Ebar_j / Es alone.
Es itself does not enter the mapper.

A zero prior gives e_j = 1 exactly. The group average of such REs is at
least 1 and is clamped to exactly 1, and at rho_j = 1 the three constants
are exactly 1. A job whose priors are all zero therefore has S = I and
xbar = 0, and gives the results of the same job without PIC bit for bit.

Every sum below is an exact integer sum. Rounding, truncation and
saturation happen only where this document names them. M is the template
layer count, S the group size, T the symbol count of the job and R the
record size in bytes.

2. Notation
===========

The operators used below are defined on unbounded two's-complement
integers.

.. table:: Operators

   ============== ==============================================================
   Operator       Definition
   ============== ==============================================================
   x >> s         arithmetic shift right (floor of x / 2^s)
   rnd(x, s)      (x + 2^(s-1)) >> s for s >= 1, x for s = 0
   clamp(x,lo,hi) x limited to [lo, hi]
   msb(x)         position of the highest set bit of x > 0 (msb(1) = 0)
   \|x\|          absolute value of an integer x
   nrm(x)         for x > 0 the pair (m, e) with m = x >> (msb(x) - 17) for
                  msb(x) >= 17, m = x << (17 - msb(x)) otherwise, and
                  e = msb(x) - 17, so that m lies in [2^17, 2^18) and
                  x ~= m 2^e (truncating)
   ============== ==============================================================

3. Template Fields
==================

The mapper reads the fields below from the job context. pic_enable and
prior_scale are the PIC fields of the template. The other fields are
those of the Matane-MIMO Interface.

.. table:: Fields read by the mapper

   ================ ============================ =====================================
   Field            Position                     Use
   ================ ============================ =====================================
   pic_enable       word 8, bit 1                PIC job
   prior_scale      word 6, bits 31:16           prior LLR scale P, unsigned Q8.8,
                                                 codes per nat
   layers           word 0, bits 7:3             M
   modulation       word 1                       q_m of every layer (section 5)
   group_size       word 0, bits 11:8            S
   symbol_count     descriptor word 1            T
   ================ ============================ =====================================

The job context also supplies the group count G, the size S_last of the
last group and the record size R = sum over m < M of 2 q_m bytes. Group g
(0 to G - 1) has S_g = S subcarriers, or S_last for g = G - 1, and
n_g = S_g T REs.

prior_scale uses the units of the output llr_scale, so that a job can
take as priors the LLRs that an earlier job wrote with llr_scale = P. A
prior LLR of code c stands for c / P nats at P = prior_scale / 256.

4. Prior Records
================

4.1 Chunks and Beats
--------------------

The priors of RE (t, k) form one record of R bytes in the layout of the
LLR output (Matane-MIMO Interface, section 3): layer 0 first, layer m in
2 q_m bytes, byte 2i of a layer the LLR of bit b_2i (I part) and byte
2i + 1 the LLR of bit b_2i+1 (Q part), for i = 0 to q_m - 1. A byte is a
two's-complement code from -127 to 127. A code of -128 is read as -127.

The priors of group g arrive as T chunks, one per symbol t = 0 to T - 1 in
that order. Chunk t holds the S_g records of subcarriers 0 to S_g - 1 of
the group in that order, packed without gaps. It arrives as a run of
consecutive 64-byte beats. Its first record starts at byte offset o of
its first beat, where o is bits 5:0 of the record's address, and the
records run on across the beats of the chunk, so that a record may
straddle two beats. Bytes before offset o in the first beat and bytes
after the chunk's last record in its last beat are ignored. The beats of
the next chunk follow, each chunk starting on a beat of its own.

.. table:: Prior beat (prior_beat_t)

   ============== ====== =========================================================
   Field          Bits   Content
   ============== ====== =========================================================
   seq            12     group g, the same on every beat of the group
   first          1      first beat of a chunk
   last           1      last beat of a chunk
   offset         6      o, on a first beat. Zero on the other beats
   data           512    byte i of the beat in bits 8i + 7:8i
   ============== ====== =========================================================

A chunk occupies ceil((o + S_g R) / 64) beats. Groups arrive in order
g = 0, 1, 2 and so on, and every group's priors arrive only after its
reservation (section 9.1).

4.2 Codes to t
--------------

At job start the mapper fills a job table J of 128 entries, one for each
code magnitude a = 0 to 127, from the constant table TanhTable of
section 4.3. With P = prior_scale:

.. code-block:: none

   P = 0:   J[a] = 0 for every a
   P > 0:   p    = msb(P)
            xm   = P << (17 - p)                      (in [2^17, 2^18))
            y    = recip(xm)
            x_a  = min( rnd(a * y, p + 1), 4095 )
            J[a] = TanhTable[x_a]

recip is the seeded reciprocal of the SINR and Demapper Arithmetic,
section 3, so y ~= 2^34 / xm and x_a ~= a * 2^16 / P, the LLR of code a in
units of 2^-8 nat. J[0] = 0 for every P. A zero prior_scale gives t = 0
for every code, so its job runs as without priors.

The code c of a prior byte gives

.. code-block:: none

   a = min( |c|, 127 )
   t = J[a]        for c >= 0
   t = -J[a]       for c < 0

t is signed with 16 fraction bits, \|t\| <= 2^16, and t ~= 2^16 tanh(L / 2)
for the LLR L = c / P in nats.

4.3 Tanh Table
--------------

TanhTable has 4,096 entries in unsigned Q1.16 (17 bits), rounded half up
as every table of the Seed Tables document:

.. code-block:: none

   TanhTable[x] = floor( 2^16 tanh(x / 512) + 0.5 )        (x = 0 .. 4095)

Entry x holds tanh(L / 2) at L = x / 256 nat. The step of 2^-8 nat equals
one code at the largest prior_scale (65,535, that is 256 codes per nat),
so neighbouring codes take different entries at every scale. The entries
reach 2^16 from x = 3,195 (12.5 nat) on, and TanhTable[0] = 0. Section
12 names the generator.

5. Soft Symbols
===============

5.1 Coordinates
---------------

Layer m of modulation code mod_m (template modulation field) has
q_m = mod_m + 1 bits per coordinate (1, 2, 3 or 4 for QPSK, 16-, 64- and
256-QAM) and starts at record byte f_m = sum over l < m of 2 q_l. Its I
coordinate takes the t of record bytes f_m + 2i, and its Q coordinate
those of bytes f_m + 2i + 1, for i = 0 to q_m - 1. Written t_i for one
coordinate, t_0 belongs to the sign bit (b0 or b1) and t_(q-1) to the
innermost bit.

5.2 Moments of a Coordinate
---------------------------

With q = q_m, the coordinate on the integer grid is u = s_0 (c_0 - s_1
(c_1 - ...)) with s_i = 1 - 2b and c_i = 2^(q - 1 - i). Its mean mu and
second moment pm are formed from the innermost bit outwards, with 16
fraction bits:

.. code-block:: none

   mu = t_(q-1)
   pm = 2^16

   for i = q - 2 down to 0:
       l  = q - 1 - i                            (c = 2^l)
       d  = rnd( 2^(16 + l) - mu, l )            (16 - l fraction bits)
       pm = 2^(16 + 2l) - 2^(l + 1) mu + pm      (mu before this step)
       mu = rnd( t_i * d, 16 - l )

so that mu ~= 2^16 E[u] and pm ~= 2^16 E[u^2]. pm takes the mu of the
step before, which has been rounded from the third level on, so pm is exact
for QPSK and 16-QAM only. For 64- and 256-QAM it carries that rounding,
below 2^-9 in units of u^2, which moves the variance by less than half an
LSB. pm does not depend
on t_0. d lies in
[1, 2^17) and every product is 18 x 18 bits. For QPSK the loop is empty,
mu = t_0 and pm = 2^16.

The variance and the mean on the unit-energy grid follow:

.. code-block:: none

   ur  = rnd( mu, q - 1 )                        (17 - q fraction bits)
   var = max( 0, pm * 2^(18 - 2q) - ur^2 )       (34 - 2q fraction bits)
   xb  = clamp( rnd( ur * R_q, 23 ), -2047, 2047 )

ur lies in (-2^17, 2^17). xb is signed Q1.10 on the unit-energy grid,
xb ~= 2^10 E[u] / sqrt(N_q), and never reaches the clamp, because
\|E[u]\| <= 2^q - 1.

5.3 Layer Results
-----------------

Layer m of an RE gives the soft symbol and the unit variance below. Here
xb_I, var_I and xb_Q, var_Q are the results of section 5.2 for its I and
Q coordinates.

.. code-block:: none

   xbar_m = xb_I + j xb_Q
   vs     = var_I + var_Q                        (34 - 2q fraction bits)
   vr     = rnd( vs, 17 )
   e_m    = rnd( vr * K_q, W_q )                 (unsigned Q2.16)

vr is below 2^18 and e_m lies in [0, 173,478], so e_m ~= 2^16 (E\|x\|^2 -
\|E x\|^2) with e_m <= 2.65 * 2^16 for 256-QAM priors that favour the outer
points. A layer m >= M has xbar_m = 0 and e_m = 0 and does not enter the
group sums.

A zero prior (every t of the layer zero) gives mu = 0, pm = 2^16 N_q / 2,
var = 2^(34 - 2q) N_q / 2, vr = N_q 2^(17 - 2q) and, for the constants of
section 5.4, e_m = 2^16 exactly and xbar_m = 0.

5.4 Modulation Constants
------------------------

N_q is the energy of the integer grid (2, 10, 42, 170). The constants are
rounded half up from K_q = 2^(W_q + 2q - 1) / N_q and
R_q = 2^(16 + q) / sqrt(N_q), and are listed below. They are generated
with the tanh table (section 12).

.. table:: Modulation constants

   ============ === ===== ======== ===== ========
   Modulation   q   N_q   K_q      W_q   R_q
   ============ === ===== ======== ===== ========
   QPSK         1   2     131072   17    92682
   16-QAM       2   10    209715   18    82897
   64-QAM       3   42    199729   18    80899
   256-QAM      4   170   197379   18    80422
   ============ === ===== ======== ===== ========

6. Group Variance
=================

6.1 Average
-----------

For every layer m < M the mapper sums e_m over the n_g REs of group g,
the short last group included:

.. code-block:: none

   E_sum_m = sum over the REs of the group of e_m      (below 2^25)

and averages with the reciprocal table CountRecip instead of a divider:

.. code-block:: none

   CountRecip[n] = ceil( 2^(17 + msb(n)) / n )          (n = 1 .. 168)
   a_m           = rnd( E_sum_m * CountRecip[n_g], 17 + msb(n_g) )

CountRecip[n] lies in [2^16, 2^17] and is rounded up, so a group whose
every e_m is 2^16 gets a_m >= 2^16. The product is 25 x 18 bits and is
formed from two partial products, which does not change it.

6.2 Clamp
---------

The average is clamped to the range of the ratio rho_m = Ebar_m / Es:

.. code-block:: none

   r_m = clamp( a_m, RhoMin, 2^16 )        RhoMin = 64, that is E_min = 2^-10 Es

The ceiling keeps s_m at or below 1, so that the column scaler never
raises a column of H, and it treats a layer whose priors favour the outer
points (rho up to 2.65) as a layer without priors.

The floor E_min = 2^-10 Es bounds the constants at s_m >= 1/32,
1/s_m <= 32 and Es/Ebar_m <= 1,024. It keeps the diagonal gain K'_mm of a
layer with confident priors near 2^-10 of its plain value, a few hundred
steps of the 16 fraction bits of K at the extrinsic SINRs of interest,
and it lies well above the rounding of e_m, which is about 2^-14 for
256-QAM. A lower floor would make K'_mm too coarse for the SINR, and a
higher one would leave more of the cancelled interference in the filter.

7. Group Constants
==================

7.1 Roots
---------

For r_m < 2^16 the constants come from the root path of the Cholesky
Array Arithmetic, section 5, with the pivot

.. code-block:: none

   S_m = r_m * 2^18                                     (2^24 <= S_m < 2^34)

whose value S_m 2^-32 = 4 rho_m. The path gives k in [4, 8], the refined
inverse root rr and the refined root ss (Cholesky Array Arithmetic,
section 5) and the diagonal entry l = min( rnd(ss, 8 - k), 2^17 - 1 ) of
its section 6. Since S_m = r_m 2^18 with 2k <= 16, y = S_m >> 2k is exact.
Then

.. code-block:: none

   s_m        = l                                       (unsigned Q1.17)

   (mi, ei)   = nrm(rr)
   inv_mant   = mi
   inv_exp    = ei + 9 - k                              (0 to 5)

   (mq, eq)   = nrm(mi * mi)
   ratio_mant = mq
   ratio_exp  = eq + 2 inv_exp - 17                     (0 to 10)

so that

.. code-block:: none

   s_m       ~= 2^17 sqrt(rho_m)
   1/s_m     ~= inv_mant * 2^(inv_exp - 17)
   Es/Ebar_m ~= ratio_mant * 2^(ratio_exp - 17)

Es/Ebar_m is the square of the stored 1/s_m, truncated to 18 bits. Over
every r_m from 64 to 65,535 the relative error against the exact values
is at most 1.3e-4 for s_m, the worst at the floor, 1.6e-5 for 1/s_m and
3.9e-5 for Es/Ebar_m.

7.2 Exactly One
---------------

For r_m = 2^16 the root path is not used and the constants are exactly
one:

.. code-block:: none

   s_m = 2^17,   inv_mant = 2^17, inv_exp = 0,   ratio_mant = 2^17, ratio_exp = 0

This is the case of every layer whose average reached the ceiling, among
them every layer of a group without priors.

7.3 Layers Outside the Job
--------------------------

A layer m >= M reads as exactly one (section 7.2) from every port of the
store.

8. Soft-Symbol FIFO
===================

8.1 Entries
-----------

The FIFO holds 768 entries, one per RE, in the order the records arrive,
which is the application's RE order (group, symbol, subcarrier). An
entry holds xbar_m of the 16 layers as soft_symbol_t, 384 bits, with
layer m in bits 24m + 23:24m, its I part xb_I in the low 12 bits and its
Q part xb_Q in the high 12 bits. Layers m >= M are zero.

8.2 Reservation
---------------

FIFO space is reserved per group, n_g entries, by the reservation of
section 9.1, and an entry is freed when the application reads it.
fifo_free_o gives 768 less the entries reserved and not yet read. The
reservation guarantees that the mapper never waits for FIFO space, so
the FIFO has no full flag on its write side. The mapper writes an RE only
into space reserved for its group.

8.3 Reads
---------

The read port is a show-ahead queue with valid and ready. soft_valid_o is
set while an entry is at the head, with its symbols on soft_o and the tag
below, and the entry leaves in a cycle with soft_valid_o and soft_ready_i
both set. Entries leave in the order they were written, each exactly
once.

.. table:: Head tag of the FIFO

   ============== =============================================================
   Port           Content
   ============== =============================================================
   soft_seq_o     group g of the head entry
   soft_last_o    the head entry is the last RE of its group
   ============== =============================================================

9. Group-Constant Store
=======================

9.1 Reservation and Free
------------------------

The store holds the constants of up to 10 groups. Groups are reserved in
order, starting from group 0 at job start. reserve_i reserves group
reserve_seq_o, which then advances by one. It takes one store entry and
n_g FIFO entries. reserve_ready_o is set when a PIC job runs,
reserve_seq_o is below G, fewer than 10 groups are reserved and
fifo_free_o is at least n_(reserve_seq_o). reserve_i may be set only
with reserve_ready_o.

free_i frees the oldest reserved group, whose number must be given on
free_seq_i. A group may be freed only after its constants are written.
The filter former frees a group when its filter is committed.

9.2 Writes
----------

A group's constants are written layer by layer after its last record has
been mapped. When layer M - 1 is written the group is complete, and
const_done_o is set for one cycle with the group on const_done_seq_o.

9.3 Reads
---------

Three read ports return the constants of the group on their seq input,
one cycle after their read enable. A read of a group that is not reserved
is an error. A read of a reserved group that is not yet complete returns
its valid output clear and undefined constants. A read enabled in the
cycle of const_done_o returns its valid set.

.. table:: Read ports

   ============== ================ =============================== ==============
   Port           Reader           Data, per layer m (16 layers)   Valid
   ============== ================ =============================== ==============
   scale          column scaler    s_m, 18 bits                    scale_valid_o
   inv            filter former    inv_mant 18 bits, inv_exp 3     inv_valid_o
   ratio          SINR unit        ratio_mant 18 bits,             ratio_valid_o
                                   ratio_exp 4
   ============== ================ =============================== ==============

10. Ports
=========

The ports of mtn_soft_mapper are listed below. The unit is not part of
mtn_mimo yet.

.. table:: Ports

   =================== === ============= ==================================================
   Port                Dir Width or type Content
   =================== === ============= ==================================================
   clk_i               in  1             clock
   rst_ni              in  1             asynchronous reset, active low
   job_ctx_i           in  job_ctx_t     job context, held while the job runs
   job_start_i         in  1             pulse at job start, starts the job table fill
   job_clear_i         in  1             pulse at the end of every job and at abort
   prior_valid_i       in  1             prior beat valid
   prior_i             in  prior_beat_t  prior beat (section 4.1)
   prior_ready_o       out 1             prior beat taken with prior_valid_i
   reserve_i           in  1             reserve the next group (section 9.1)
   reserve_ready_o     out 1             a reservation is possible
   reserve_seq_o       out 12            group taken by the next reservation
   fifo_free_o         out 10            FIFO entries free for reservation
   store_count_o       out 4             groups reserved and not freed
   free_i              in  1             free the oldest group
   free_seq_i          in  12            its group number
   scale_read_en_i     in  1             scale port read
   scale_read_seq_i    in  12            group read
   scale_valid_o       out 1             group complete
   scale_o             out 16 x 18       s_m
   inv_read_en_i       in  1             inv port read
   inv_read_seq_i      in  12            group read
   inv_valid_o         out 1             group complete
   inv_o               out 16 x 21       inv_mant, inv_exp
   ratio_read_en_i     in  1             ratio port read
   ratio_read_seq_i    in  12            group read
   ratio_valid_o       out 1             group complete
   ratio_o             out 16 x 22       ratio_mant, ratio_exp
   soft_valid_o        out 1             FIFO head valid
   soft_o              out 384           soft_symbol_t of the head RE
   soft_seq_o          out 12            group of the head RE
   soft_last_o         out 1             head RE is its group's last
   soft_ready_i        in  1             head RE taken
   const_done_o        out 1             a group's constants are complete
   const_done_seq_o    out 12            that group
   =================== === ============= ==================================================

11. Timing
==========

11.1 Rates
----------

The mapper takes at most one beat per cycle and maps at most one RE per
cycle, so a record of up to 64 bytes takes one cycle and a longer record
two. A group of N = 64, M = 16, 256-QAM and S = 6 (84 REs of 128 bytes)
takes 168 cycles. The group constants are formed one layer per cycle,
M cycles per group.

11.2 Stalls
-----------

prior_ready_o is low from job start until the job table is filled, which
ends before the first prior beat can arrive behind the descriptor fetch
and the memory latency. It is also low at the first record of a group
while the sums of two earlier groups wait for the constant path, which
happens only for groups of fewer than M REs arriving back to back. The
mapper never waits for FIFO space or for the store.

11.3 Measured Timing
--------------------

The figures below were measured by the unit testbench (make unit-soft)
with M = 16, 256-QAM, S = 6 and T = 14, beats offered in every cycle and
the FIFO read as soon as an entry is at its head. The worst latency to the
constants is taken over every group of the testbench's jobs at both
seeds, whatever their pace. The simulator's run (make unit-sim-soft, one
seed) gives the same figures and a worst of 69 cycles.

.. table:: Measured timing

   ==================================================== ==========
   Path                                                 Cycles
   ==================================================== ==========
   Job start to the job table filled                    138
   1,176 prior beats of groups 1 to 7                   1,176
   Last prior beat of a group to const_done_o           56
   Last prior beat of a group to its last RE read       23
   Last prior beat to const_done_o, worst of the run    72
   ==================================================== ==========

11.4 Job Start and Clear
------------------------

job_start_i latches the job's fields and starts the job table fill. In a
job with pic_enable clear the mapper stays idle, reserve_ready_o and
prior_ready_o stay low and no prior beat may arrive. job_clear_i, given
at the end of every job and by an abort, empties the record window, the
pipelines, the group sums, the FIFO and the store in the next cycle.
Beats in flight are dropped and no later output of the cleared job
appears. prior_valid_i and prior_i are held until the beat is taken, and
may fall or change before that only in the cycle after job_clear_i.

12. Generated Tables
====================

TanhTable, CountRecip and the constants of section 5.4 are written by
one generator into the SystemVerilog package mtn_soft_lut_pkg and the C
header mtn_soft_lut.h, both committed and marked as generated. They are
rebuilt from the repository root with

.. code-block:: none

   python3 rtl/pkg/mtn_soft_lut_gen.py

The reciprocal and root paths use the seed tables of the Seed Tables
document.

13. Storage
===========

The storage of the unit is listed below.

.. table:: Storage

   ======================= ======================================= ============
   Store                   Organization                            Bits
   ======================= ======================================= ============
   soft-symbol FIFO        768 x 384 bits, register-file macros    294,912
   record window           two beats of 512 bits, flops            1,024
   job table               128 x 17 bits, flops                    2,176
   group sums              two groups of 16 x 25 bits, flops       800
   store, scale            10 x 16 x 18 bits, flops                2,880
   store, inv              10 x 16 x 21 bits, flops                3,360
   store, ratio            10 x 16 x 22 bits, flops                3,520
   ======================= ======================================= ============
