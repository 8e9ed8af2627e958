=============================================
Conditioning Monitor Arithmetic (mtn_monitor)
=============================================

1. Design
=========

The conditioning monitor sits between the Gram array and the two inverse
units. For every subcarrier group it measures how far the regularized
matrix is from its diagonal, with

.. code-block:: none

   phi = ||D^-1 E||_F^2 = sum_i ( sum_{j != i} |A_ij|^2 ) / A_ii^2

where D is the diagonal of A and E = A - D. It then routes the group to
the Cholesky array or to the Neumann unit, following the template's
inverse mode. The value phi, a divergence flag and a fallback flag travel
with the group in its tag and reach the group report.

The monitor works on the mantissas a_ij of gram_row_t (Gram Array
Arithmetic, section 5). phi does not depend on the block exponent, so the
exponent is not used. Indices i and j run over 0 to M - 1 (M = template
layers). No divider is used. The reciprocal of each diagonal entry is
formed by the seeded reciprocal of the SINR and Demapper Arithmetic,
section 3.

The operators rnd, msb and bitlen are those of the Gram Array and Filter
Former Arithmetic documents. In addition, min(x, y) is the smaller of two
values and x >> s is a right shift that truncates.

2. Row Terms
============

2.1 Off-Diagonal Energy
-----------------------

For row i the off-diagonal energy is an exact integer sum of truncated
squares:

.. code-block:: none

   sq(v)  = (v * v) >> 8
   off_i  = sum over j < M, j != i of ( sq(Re a_ij) + sq(Im a_ij) )

Each square is at most 2^26 and off_i is below 2^31. The truncation drops
bits that lie far below the precision of phi.

2.2 Diagonal Reciprocal
-----------------------

The diagonal entry d_i = Re a_ii is a signed 18-bit value. A row with
d_i <= 16 is tiny (a pivot of at most 2^-12 in units of the normalized
matrix, the underflow limit of the Cholesky array). Otherwise

.. code-block:: none

   p_i  = msb(d_i)                          (4 <= p_i <= 16)
   xm_i = d_i * 2^(17 - p_i)                (2^17 <= xm_i < 2^18)
   rc_i = min( recip(xm_i), 2^17 - 1 )
   q_i  = rnd(rc_i * rc_i, 17)

so that 1/d_i ~= rc_i * 2^(-17 - p_i) and 1/d_i^2 ~= q_i * 2^(-17 - 2 p_i).
The clamp of rc_i keeps every product within 18 x 18 signed bits. The
Neumann unit uses the same p_i and rc_i.

2.3 Row Ratio
-------------

The energy is cut to 17 bits by truncation and multiplied by q_i:

.. code-block:: none

   so_i = max( bitlen(off_i) - 17, 0 )
   om_i = off_i >> so_i                     (om_i < 2^17)
   u_i  = 1 + 2 p_i - so_i
   t_i  = min( rnd(om_i * q_i, u_i), 2^16 - 1 )

t_i is the ratio off_i * 2^8 / d_i^2 of row i in unsigned Q8.8. The
amount u_i lies in [-5, 33], and a negative amount is a left shift.

A tiny row has t_i = 0. The Neumann unit erases its layer and inverts the
rest (Neumann Unit Arithmetic, section 4), so phi describes the matrix
that the series inverts. off_i of every other row still sums every j != i,
including the tiny layer's column.

3. Group Value and Divergence
=============================

The group value is the saturated sum of the row terms:

.. code-block:: none

   phi = min( sum over i < M of t_i, 2^16 - 1 )        (unsigned Q8.8)
   divergent = (phi >= 256)

When every row i < M is tiny, phi = 2^16 - 1 in place of the sum and the
group is divergent. phi is written to tag.phi and the divergence flag to
tag.divergent of the group, whatever its route.

A group with some tiny rows is routed by the phi of its other rows. With
fallback enabled, a forced series keeps a group with one zero channel
column unless the other rows diverge, and auto mode can pick the series
for it. The Cholesky
array erases no layer of its own. With N0 = 0 a zero column leaves a zero
pivot, and the group fails as a whole unless the diagonal loading of a
retry lifts that pivot above the underflow limit (Cholesky Array
Arithmetic, sections 2 and 4).

4. Neumann Bound
================

4.1 Reading of the Bound
------------------------

"Implementation Tradeoffs of Linear Detection for Large-Scale MIMO",
Theorem 3.1, is read here as

.. code-block:: none

   Pr[ ||Theta_k A||_F^2 > alpha_T ] <= C(N, M) / alpha_T^(1/k)
   C(N, M) = 2 M^2 (N + 1) / (N - 4)^2

where Theta_k A = I - X_k A is the residual of the series with k terms
X_k = sum_{n<k} (-D^-1 E)^n D^-1. The reading follows from three steps.
First, Theta_k A = (-D^-1 E)^k, so ||Theta_k A||_F <= ||D^-1 E||_F^k
because the Frobenius norm is submultiplicative. Second, the Markov
inequality applied to phi gives

.. code-block:: none

   Pr[ ||Theta_k A||_F^2 > alpha_T ] <= Pr[ phi > alpha_T^(1/k) ]
                                     <= E[phi] / alpha_T^(1/k)

Third, for an i.i.d. Rayleigh channel with unit-variance entries,
E |G_ij|^2 / G_ii^2 = E[1 / ||h_i||^2] = 1 / (N - 1) for j != i, so
E[phi] <= M (M - 1) / (N - 1) with equality at N0 = 0. Because
N^2 + 8N - 18 >= 0 for every N >= 2, M (M - 1) / (N - 1) <= C(N, M), and
the bound holds with the constant of the theorem.

The template gives the level a = alpha_T^(1/k) (neumann_level, unsigned
Q8.8) and the tolerated probability tau (neumann_tau, unsigned Q0.16).

4.2 Job Check
-------------

The constant C(N, M) is a table of the LUT package (NeumannBound, 48
entries, index 16 * antenna code + M - 1). Each entry is rounded up:

.. code-block:: none

   NeumannBound[N, M] = ceil( 2^24 * 2 M^2 (N + 1) / (N - 4)^2 )     (unsigned Q8.24)
   bound_ok = ( NeumannBound[N, M] <= neumann_tau * neumann_level )

The product is an exact 32-bit integer in Q8.24, so bound_ok is true
exactly when C(N, M) <= tau * a. The check is made once per job, from the
template.

5. Routing
==========

Every group goes to exactly one inverse unit, decided from phi before any
inverse work starts. The route, the mode used and the fallback flag are
given by the rules below.

.. table:: Route of a group

   ============ ================================== ============ ============ ========
   Mode         Condition                          Route        Mode used    fallback
   ============ ================================== ============ ============ ========
   Cholesky     always                             Cholesky     Cholesky     0
   Neumann      fallback_enable and divergent      Cholesky     Cholesky     1
   Neumann      otherwise                          Neumann      Neumann      0
   matched      fallback_enable and divergent      Cholesky     Cholesky     1
   matched      otherwise                          Neumann      matched      0
   auto         bound_ok, phi <= a, not divergent  Neumann      Neumann      0
   auto         otherwise                          Cholesky     Cholesky     0
   ============ ================================== ============ ============ ========

phi and a are compared as unsigned Q8.8 integers. The Neumann unit uses
k = 1 in matched filter mode and k = neumann_terms otherwise, where the
values 0 and 1 of neumann_terms select k = 2.

6. Outputs
==========

The A rows of Cholesky groups leave on the Cholesky port, and the A rows
of Neumann groups on the Neumann port. The G rows of Cholesky groups
leave on the former port, and those of Neumann groups on the Neumann G
port. Each port carries whole groups in sequence order. Rows are passed
unchanged except for the tag fields listed below.

.. table:: Tag fields written by the monitor

   ============== ===============================================================
   Field          Value
   ============== ===============================================================
   tag.phi        phi of section 3, on the last A row of a Cholesky group
   tag.divergent  divergent of section 3, on the last A row of a Cholesky group
   tag.fallback   fallback of section 5, on the last A row of a Cholesky group
   (other rows)   the three fields are zero on every other A row and G row
   ============== ===============================================================

The Cholesky array takes its tag from the last row of a group, so these
fields reach its output. The Neumann unit receives the three fields of
each of its groups on a port of its own (group_check_t), in group order,
because it needs them only when it emits its results.

7. Structure and Timing
=======================

The monitor accepts one A row per cycle. The squares and their 5-level
adder tree, and the reciprocal of the diagonal entry, work on the row as it
arrives. The decision for a group is made 14 cycles after its last A row
is accepted.

A rows are written to a buffer of two groups (32 rows) behind the RAM
wrapper. A group whose route does not depend on phi (Cholesky mode,
Neumann or matched filter mode without fallback, and auto mode when
bound_ok is false) is read out as its rows arrive. A row that finds the
buffer empty skips it. Only the last row of a Cholesky group waits for
phi. A group whose route depends on phi is read out after the decision.
G rows are steered by the same route and wait at the Gram array's G port
until the route of their group is known.

The latency added to each route, as measured by the unit testbench
(make unit-neumann), is listed below. Every output can be held by its
consumer without loss.

.. table:: Monitor latency

   ========================================================== ===========
   Event                                                      Cycles
   ========================================================== ===========
   A row accepted to the same row valid, fixed route          1
   Last A row accepted to last row valid, Cholesky group      17
   Groups accepted, largest M                                 1 per 16
   ========================================================== ===========

The Cholesky figure adds to the filter latency of Cholesky mode.
