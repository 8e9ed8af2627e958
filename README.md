# Matane-MIMO

Matane-MIMO is a massive-MIMO detector and precoder for 64T64R TDD cells,
written in SystemVerilog for one 480 MHz clock on ASAP7. In the uplink it
reads channel estimates and samples from shared memory over two 512-bit AXI4
read masters, forms an MMSE filter per subcarrier group with a Neumann-series
or an exact Cholesky inverse chosen per group, applies it to every resource
element and writes 8-bit max-log LLRs over a 512-bit AXI4 write master. In the
downlink it forms the regularized zero-forcing precoder of each group through
the same units, scales it to the programmed power and writes the antenna
samples. Uplink jobs can also reject interference: the block factors the
interference-plus-noise covariance left by the channel estimator, whitens
the channel and detects with the IRC-MMSE filter. Software drives it
through an APB4 register file.

## Release

Release 1.1 of Matane-MIMO is tagged v1.1, and its VERSION register reads
0x00010001. It adds interference-rejection combining (IRC), the first item
of the later work of the requirements, to release 1.0 (commit bbd50bc,
tagged v1.0, VERSION 0x00010000). Release 1.0 holds uplink detection and
downlink precoding at every N, M, group size, modulation and inverse mode,
the latency and throughput bounds, the registers, and the job queue with
its deadlines, abort, flush and drain. Release 1.1 adds the covariance
factor unit, the whitening array and the IRC paths of the other units, as
listed under Features, with their specification, reference model paths
and tests.

Release 1.1 also holds the mends of the faults of the Design Review,
section 9. The LLRs are exact max-log values in every decision region of
every bit, a lead register written as zero acts as a lead of one beat,
read master 1 has a 256-beat reorder buffer, the covariance factor's
remaining count holds while a retry waits for its refill, and the noise
term's assertion judges only valid rows. The unit layouts time the
recovery and removal of rst_ni from CTS on, a known-failing test is waived
only for its named measurement, and the model's IRC test and the mutant
runs count only a real failure. No measurement is waived.

The sign-off runs of the release are listed below with their figures and
misses. Every unit is laid out with rst_ni timed, six of them at reduced
sizes, the registers unit at the RTL of the release and the others at the
RTL of 44f2a0b, which differs from the release only in the VERSION value.
At 44f2a0b the whole block meets the clock in synthesis by 12 ps, thirteen
of the fifteen modules of its netlist are proved equal to the RTL, and
gls_uplink and gls_irc run bit exact on it. The former and the Neumann
unit are proved only at the sizes of their layouts (known issue).

Synthesized again at the RTL of the release (054b1af), the whole block
meets the clock by 6 ps (7,561,207 cells), under the 20 ps margin aimed
at. Every module of that netlist differs from the one of 44f2a0b, the
units whose RTL is the same included, so the proofs of 44f2a0b do not
carry over to it. On it gls_uplink and gls_irc are bit exact and
the top, hbuf, scheduler, registers, monitor, DMA, normalizer, Cholesky array, demapper and Gram array are proved equal to the RTL. The
filter application, the whitening array, the covariance factor unit, the
former and the Neumann unit were not run on it (known issue).

Soft-input parallel interference cancellation (PIC), the second item of
the later work, is not released. Its soft mapper exists and is tested
alone, and it is not part of the block (see the known issues).

## Block diagram

```
            APB4                                                     irq
             |                                                        ^
     +-------v--------+      +----------------+                       |
     |   registers    |<---->|   scheduler    |-----------------------+
     +----------------+      +-------+--------+
                                     | job context, abort, descriptor fetch
   AXI rd1  +------------------------v------------------------------------+
  ---------->  DMA  read engines, reorder buffers, walkers, write engine   |--> AXI wr
   AXI rd0  +----+-----------+-------------------------+--------------^---+
  ---------->    | estimates | covariances             | samples or   | LLRs, antenna
                 |     +-----v------+                  | symbols      | samples, reports
                 |     | covariance |                  |              |
                 |     | factor,    |                  |              |
                 |     | 128 MACs   |                  |              |
                 |     +-----+------+                  |              |
           +-----v-----+     | L^-1                    |              |
           | whitening |<----+                         |              |
           | 256 MACs  |                               |              |
           +-----+-----+                               |              |
                 | H~ (IRC) or H, B or H into H slots  |              |
                 v                                     |              |
           +-----------+  A, G  +---------+  A  +----------+          |
           |   Gram    |------->| monitor |---->| Cholesky |--+       |
           | 136 PEs   |        |   phi,  |     +----------+  | L     |
           +-----+-----+        |  route  |---->+----------+  |       |
                 | H slots      +---------+ A,G |  Neumann |  |       |
           +-----v-----+             | G        +----+-----+  |       |
           |  H buffer |             v               | Y, K   v       |
           +-----+-----+        +--------------------v-----------+    |
                 +------------->|  former: L^-1, X, K, in-order  |    |
                                |  merge, W = Es X H^H, Es X B^H |    |
                                |  or P^T                        |    |
                                +------+---------------+---------+    |
                           coefficients|               | K, w_norm    |
                                +------v------+   +----v-----+        |
                   samples ---->|    apply    |-->|  SINR,   |--------+
                   symbols      | 3 banks,    |   | demapper |        |
                                | 256 MACs    |-->+----------+        |
                                +-------------+   |normalizer|--------+
                                                  +----------+
```

## Features

- Uplink detection and downlink precoding, queued in any order, with N of 16,
  32 or 64 antennas and M of 1 to 16 layers per job, group size 2 to 12, up
  to 3,276 subcarriers by 14 symbols, QPSK to 256-QAM per layer.
- Gram array of 136 complex PEs, one channel-estimate row per cycle, with
  block-floating-point normalization.
- Conditioning monitor with the per-group measure phi, the divergence flag,
  the job-level bound of Theorem 3.1 of the reference paper, auto mode and
  the fallback of divergent Neumann groups to Cholesky.
- Neumann unit with LUT-seeded diagonal reciprocals and the explicit series
  for k = 1 (matched filter), 2 and 3, and the gain matrix of its groups. A
  layer whose diagonal lies at or below the floor is erased on its own.
- Cholesky array with two interleaved matrices, LUT-seeded square-root and
  inverse-square-root units, one Newton step, and retry with diagonal
  loading on pivot underflow.
- Filter former with a triangular stage, an in-order merge of Neumann and
  Cholesky groups, and a 128-MAC product stage.
- Filter application with three filter banks and 256 complex MACs, one RE
  every N/16 cycles in both directions.
- Post-equalization SINR of the applied filter in every mode, bias removal
  and 8-bit saturated max-log LLRs, packed into byte-exact records.
- Interference-rejection combining for uplink jobs in every inverse mode,
  with one covariance per span of 1 to 16 groups: a covariance factor unit
  with 128 complex MACs, R = L L^H and L^-1 by overlapped substitution,
  retries with diagonal loading and two L^-1 buffers; a whitening array of
  256 complex MACs that streams H~ = L^-1 H to the Gram array and writes
  B = R^-1 H into the H slot; the SINR of the IRC filter with the noise term
  w R w^H; and a covariance walker on read master 1 that gates each group on
  its span's factor.
- Precoder normalizer with the per-group Frobenius power and beta, and
  16-bit antenna samples.
- Eight staged job templates, a 16-entry job queue with a deadline counter
  per job, abort by tag, flush, drain and quiesce, a 32-entry completion
  FIFO with reservation at push, and saturating counters.

The specification is in `doc/`: the interface and registers in
`doc/interface.rst`, the bit-exact arithmetic in `doc/arithmetic/`, the
units in `doc/units/`, the test plan in `doc/verification.rst` and the
design review in `doc/design_review.rst`. The register header for software
is `sw/include/mtn_regs.h`. The tools behind each step are named in
`tools/README.rst`.

## Building and testing

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs these stages one after the other, each with as many jobs as
`nproc` gives (JOBS), and prints the wall time of each: `tools-check`,
`lint` (Verilator and slang over the shipped builds and over the units with
size parameters alone at the reduced sizes of UNIT_SIZES, and the
formatter's check of every RTL file), `test` (the reference model's
self-tests and accuracy checks, every unit testbench and every top-level
test in Verilator, each built once with line coverage on (the reduced-size
units without) and the top-level RAMs in registers, every unit testbench
in the simulator, and the top-level tests
of TOP_SIM_TESTS in the simulator with the RAMs built from the
register-file model, all side by side), `elab` (the synthesis tool's check
for latches, loops and undriven or multiply driven nets, over the block and
the same reduced units), `coverage` (line and branch coverage and the cover
points of the test plan, from the data of the Verilator runs of `test`),
`formal` (the proofs of the filter banks at four antennas and two layers,
of the completion FIFO, of the write engine, of the order of the former's
group merge, of the scheduler's share of the abort time bound and of the
ownership of the L^-1 buffers by the covariance factor unit and the
whitening array at 16 antennas, with a planted fault for each property)
and `mutants` (the table of deliberate test bugs in `dv/mutants/`, each
applied to a copy of the RTL after the same test has passed on an
unmodified copy, a row counting as killed only by a failed check, and the
equivalence proofs of the rows that no test can kill). The Makefile gives the reason for each test of
TOP_SIM_TESTS, which need four-state values or the RAMs as synthesized.
`make synth` synthesizes the full design and runs outside CI, as does
`make test-throughput`, which runs 45 full slots three at a time, four of
them IRC slots.

`make pnr` lays out each unit of the block on its own, from synthesis of
the unit to GDS with the OpenROAD flow's scripts on the router, counts
unrouted nets, proves the routed netlist equal to the unit's RTL with the
equivalence checker and prints one line of figures per unit, with the
recovery and removal slack of rst_ni below it (`syn/pnr_report.py`). `make pnr-<unit>` runs one unit, for example
`make pnr-mtn_cholesky`. The filter application, the Neumann unit, the
former, the Gram array, the covariance factor unit and the whitening array
are laid out at the reduced sizes of PNR_PARAMS_<unit> in the Makefile. `make gls` runs the top-level tests gls_uplink and gls_irc in
the simulator on the whole-block netlist of `make synth` with the PDK's cell
models, from unknown register values, or with GLS_UNITS set, on the routed
netlists of those units with the rest in RTL. `make equiv` proves the
whole-block netlist of `make synth` equal to the RTL unit by unit, each unit
module against the RTL of its unit and the top module with the units as
boxes, and prints one line per module (`syn/equiv_report.py`).
`make equiv-<module>` runs one of them, and with `EQUIV_RESET=rst_ni=0` both designs start from reset. These targets run outside CI. The
tool behind each step is named in `tools/README.rst`.

## Measured results

The figures below were measured at the block's ports with the memory model
at a fixed 200-cycle latency returning in order, unless the table says
otherwise. Each names the make target that measured it; `make test-top`
runs every top-level test named in the table. SNR is per receive antenna
and layer, E|h_nm|^2 / N0, with unit-energy symbols.

| Figure | Target | Measured | Make target | Commit |
|---|---|---|---|---|
| Use case 1 LLRs and group reports against the bit-true model | bit exact | bit exact | `make use-case-1` | bbd50bc |
| Use case 1 job cycles from the descriptor read | at most 230,000 | 185,238 | `make use-case-1` | bbd50bc |
| Filter ready after the last estimate beat, Cholesky, every group of use case 1 | at most 1,000 | max 923, mean 885.2 | `make use-case-1` | bbd50bc |
| RE latency, last sample beat to its last LLR byte, every RE of use case 1 | at most 64 | max 47, mean 45.3 | `make use-case-1` | bbd50bc |
| Filter ready, Neumann k = 2, fallback disabled, every group (use_case_2) | at most 250 | max 236, mean 236 | `make test-top` | bbd50bc |
| Filter ready, Neumann k = 3 and matched filter (use_case_2_k3, _matched) | reported | 260 and 236 | `make test-top` | bbd50bc |
| Forced Neumann with fallback, full slot, job cycles (neumann_fallback_slot) | at most 230,000 | 185,253, filter ready max 938 | `make test-top` | bbd50bc |
| RE latency with 2-byte records (m1_qpsk_s12) | at most 64 | max 47, mean 44.6 | `make test-top` | bbd50bc |
| Downlink slot, N = 64, M = 8, job cycles and RE latency (downlink_slot) | 230,000 and 64 | 185,367, RE max 53 | `make test-top` | bbd50bc |
| Downlink leakage below signal at alpha = 0, N = 64, M = 8 (use_case_4, downlink_slot) | at least 35 dB | 59.5 to 62.6 dB | `make test-top` | bbd50bc |
| Downlink power per group against target (use_case_4, downlink_slot) | within 0.1 dB | 0.0 dB | `make test-top` | bbd50bc |
| Abort to the next job's descriptor read (abort_outstanding) | at most 344 | 293 | `make test-top` | bbd50bc |
| Abort in the geometry step to the next job's descriptor read (abort_geometry) | at most 216 | 4 to 20 | `make test-top` | bbd50bc |
| Record of a running job against its deadline d, pushed in cycle P (deadline_exact) | OK exactly when written by P + d | exact, OK at d = 1,425 and 1,426, DEADLINE_MISS at 1,423 and 1,424 | `make test-top` | bbd50bc |
| Queued job, expiry in P + d + 1 to its record (deadline_exact) | at most 19 cycles | 2 cycles in each of three rounds | `make test-top` | bbd50bc |
| Layers left unerased with mu_min 1.03, N = 16, M = 8, SNR 40 dB (neumann_k3_mu) | reported | 51 of 64 at k = 3, none with Cholesky or k = 2 | `make test-top` | bbd50bc |
| Bit-true SINR against the double path, SNR up to 35 dB, N/M >= 2, every mode | within 0.2 dB | within 0.01 dB | `make test-accuracy` | bbd50bc |
| Neumann tail probability against the Theorem 3.1 bound, 4,000 groups per (N, M) | below the bound | no exceedance (99% upper limit 1.15e-3) | `make test-accuracy` | bbd50bc |
| Cholesky interval and latency at M = 16 | interval 256 | interval 230, latency 485 | `make unit-chol` | bbd50bc |
| Triangular stage interval at M = 16 | at most 256 | 206 | `make unit-former` | bbd50bc |
| Neumann unit, first A row to last inverse row, and interval | interval 256 | 56 cycles, interval 39 (k = 2), 75 (k = 3) | `make unit-neumann` | bbd50bc |
| Line and branch coverage of the RTL, every unit and top-level test | 90% each | 98.7% lines, 95.5% branches | `make coverage` | bbd50bc |
| Cover points of the test plan, every top-level test | every bin hit | 123 of 123 bins in 24 points | `make coverage` | bbd50bc |
| Mutants (deliberate test bugs) killed | every one, at most two waived | 32 killed, 1 waived, 1 proved equivalent, of 34 | `make mutants` | bbd50bc |
| Formal proofs, each property with a planted fault | every proof passes, every fault caught | 12 proof and cover tasks pass, 24 of 24 planted faults caught | `make formal` | bbd50bc |
| Continuous integration on a clean clone with an empty HOME | passes | passes in 69 minutes (4,129 s, four jobs, beside other work on the machine) | `.ci/run` (`make ci`) | bbd50bc |
| Whole-block synthesis slack at 2,083 ps, by the estimate of the layout | at least 0 | 61 ps at 2a09c8b, each unit kept as a module (4.42 M cells, 619,280 registers, 623,358 um^2), every output driven by a register | `make synth` | 2a09c8b |
| Units laid out with every net routed, no DRC violation, no negative slack (setup WC, hold BC), no max-slew or max-capacitance violation and a proved equivalence | every unit | 12 of 12 (8 at full size, the filter application at 16 antennas and 4 layers, the Neumann unit, the former and the Gram array at 8 layers) | `make pnr` | 2a09c8b, 6509552 |
| Whole-block netlist of `make synth` proved equal to the RTL, unit by unit | the top and every unit | 10 of 13 modules at 2a09c8b (the top, hbuf, scheduler, registers, monitor, DMA, Cholesky, demapper, Gram array, and the filter application from reset), 2,292,228 of 4,418,716 cells | `make equiv` | 2a09c8b |
| Uplink test through every uplink unit on the whole-block netlist with cell models, from unknown values, control outputs known after reset | bit exact, known | gls_uplink bit exact (2 jobs), control outputs known on all 2,492 cycles after reset, netlist of 2a09c8b, 56 s and 10.6 GB | `make gls` | 2a09c8b |

The RTL after the release passes the estimates of a plain job through one register of the whitening array. In the CI run of 682f980 the plain tests of the table measure, for example, 185,240 job cycles and a filter-ready maximum of 925 cycles in use case 1, two cycles more than release 1.0, and the same RE latencies.

The figures of interference-rejection combining are listed below with the same memory model. The targets are those of the Matane-MIMO Interface, section 11.7, and its agreement table of section 11.1. The top-level figures were measured at a385f73, whose RTL is that of the later commits named with the unit figures.

| Figure | Target | Measured | Make target | Commit |
|---|---|---|---|---|
| IRC slot, N = 64, M = 16, 256-QAM, S = 6, Cholesky, spans of 8 groups, two interferers (irc_slot): LLRs and reports against the bit-true model | bit exact | bit exact | `make test-top` | a385f73 |
| IRC slot job cycles from the descriptor read (irc_slot) | at most 230,000 | 194,067 | `make test-top` | a385f73 |
| IRC filter ready after the last estimate beat, Cholesky, every group of irc_slot | at most 1,200 | max 1,026, mean 990.0 | `make test-top` | a385f73 |
| IRC RE latency, every RE of irc_slot | at most 64 | max 46, mean 45.3 | `make test-top` | a385f73 |
| IRC filter ready, Neumann k = 2, fallback disabled, every group (irc_neumann) | at most 450 | max 447, mean 438.3, with the 256-beat reorder buffer of read master 1 (max 457 at 07b040d, before it) | `make test-top` | 978d941 |
| L^-1 of a 64 x 64 covariance ready after its last beat, without retry | at most 2,300 | 1,745 (worst 1,746) | `make unit-cov` | dbeee78 |
| IRC against plain MMSE at R = N0 I, every mode, top level (irc_identity) | section 11.1 table | no LLR outside the table, SINR within 0.02 dB | `make test-top` | c3d082f with dbeee78 |
| IRC against plain MMSE at R = N0 I, N/M >= 2, every mode, bit-true model | section 11.1 table | SINR within 0.056 dB, same modes and masks, LLR excess over the table 1.50 at N = 16, M = 8 (known issue) | `make test-accuracy` | 4cf2ef3 |
| Bit-true IRC SINR against the double IRC path, N in {16, 32, 64}, M in {2, 4, 8, 16}, N/M >= 2, 1, 2 or 4 interferers up to 40 dB INR, SNR up to 30 dB (SNR from INR - 20 dB above 20 dB INR) | within 0.2 dB | within 0.017 dB up to 20 dB INR (423 cases); 0.356 dB at 30 and 40 dB, one case of 705 above 0.2 dB (known issue), no span failed | `make test-accuracy` | 4cf2ef3 |
| Mean SINR of IRC above plain MMSE, N = 64, M = 4, two interferers at 20 dB INR, SNR 10 dB, both against the true covariance | at least 10 dB | 17.99 dB (26.88 against 8.89 dB) | `make test-accuracy` | 4cf2ef3 |
| Whitening array, N = 64, M = 1, 8 and 16: last H beat to last H~ beat and to its slot message, and group interval | reported | first group of a span 111 and 281 cycles, interval 334; later groups 101 and 271, interval 317; the same at every M | `make unit-whiten` | 2b8349e |
| Abort of an IRC job to the next job's descriptor read (irc_abort) | at most 328 and 336 | 312 and 216 | `make test-top` | a385f73 |
| L^-1 buffer ownership of the covariance factor unit and the whitening array at 16 antennas | proved, faults caught | unbounded k-induction, 9 of 9 planted faults caught | `make formal` | 795a526 |
| Whitening array laid out at 16 antennas, every net routed, no DRC violation, no negative slack, routed netlist proved equal | passes | 1,214,604 cells, +103.2 ps WC, +18.0 ps hold BC, rst_ni timed, equivalence pass, 22 minutes of layout, 13.5 GB | `make pnr-mtn_whiten` | 6c7e324 |
| Line and branch coverage of the RTL with the IRC units and tests, every unit and top-level test | 90% each | 98.5% lines, 93.7% branches | `make coverage` | 8614b40 |
| Cover points of the test plan with the 8 IRC points | every bin hit | 155 of 155 bins in 32 points | `make coverage` | 8614b40 |
| Mutants with the 7 rows of the IRC units, every row against its test | every one, at most two waived | 36 killed, 2 waived (2 and 43), 3 proved equivalent (16, 22 and 39; their proofs rerun at cbb0d91 in 39, 342 and 63 s), of 41 | `make mutants` | 8614b40 |
| Covariance factor unit laid out at 16 antennas, as above | passes | 517,887 cells, +220.8 ps WC, +16.4 ps hold BC, every net routed, no DRC violation, equivalence pass, 20 minutes on three cores, with the port delays on the clock tree | `make pnr-mtn_covariance` | 5570ec3 |
| Whole-block synthesis with IRC, slack at 2,083 ps by the estimate of the layout | at least 0 | 6 ps (6,817,289 cells, 942,805 registers, 980,408 um^2), 24 minutes and 22.7 GB alone on the machine with two threads; 38 ps at 39a7729, before the layout changes of the DMA, Gram array and former | `make synth` | a283063 |
| New modules of the whole-block netlist proved equal to the RTL | proved or listed | mtn_covariance (1,214,638 cells, 1,063 s) and mtn_whiten (1,148,645 cells, 1,253 s) pass at 64 antennas, as do the top, hbuf, scheduler, registers, monitor, DMA, Cholesky, demapper and Gram array; normalizer, former, Neumann unit and filter application not run (known issue) | `make equiv` | a283063 |
| IRC job on the whole-block netlist with cell models, from unknown values (gls_irc: N = 16, two spans, span 1 retried once) | bit exact, control outputs known | bit exact, control outputs known on all 2,728 cycles after reset, 44 s, 13.8 GB; gls_uplink also bit exact | `make gls` | a283063 |
| Units laid out again with the port delays counted from the clock at their registers and the recovery and removal of rst_ni timed from CTS on | passes | 14 of 14 pass; lowest setup slack +103.2 ps at WC (whitening array), lowest reset slack +36.0 ps (removal in the Gram array at BC) | `make pnr` | table below |
| LLRs against the max-log value of the double path of each RE, N = 32, M = 2, 16-, 64- and 256-QAM, SNR 28 dB, llr_scale 1/256, at least 8 LLRs in every decision region of every bit (maxlog) | within 1.5 codes plus 2% of the value | worst difference 0.51 codes, at least 36 LLRs in every region, and bit exact against the bit-true model | `make test-top` | 82019a8 |
| Bursts in flight on each read master against a 200-cycle memory, estimate-bound jobs at N = 16, 32 and 64, an IRC job and a sample-bound job (bursts_in_flight) | at least 16 | 16 on read master 0 and 16 on read master 1 (6 and 12 at N = 16 and 32, known issue) | `make test-top` | 82019a8 |
| Job with one lead field at zero against the same job with that field at one, each of the five lead fields in turn (lead_zero) | acts as a lead of one beat, reads as zero | bit exact, with the same cycles (3,177 to 6,246 from the descriptor request to the record) and read bursts as at a lead of one | `make test-top` | 4f99f9b |
| Idle block from a random initial state, assertions on from the release of reset (idle_random_init) | no assertion fires | none in seeds 1 to 100 in Verilator and in the simulator | `make test-top`, `make test-top-sim` | 7f216c0 |
| Whole-block synthesis of the RTL after the review at the ports, slack at 2,083 ps by the estimate of the layout | at least 0 | 12 ps (7,673,801 cells, 1,033,189 registers, 1,098,332 um^2), 27 minutes and 21.5 GB alone on the machine with one thread; a run on two threads was stopped at 24.3 GB | `make synth` | 44f2a0b |
| Whole-block netlist of `make synth` proved equal to the RTL, unit by unit, after the review at the ports | the top and every unit | 13 of 15 modules (5,596,627 of 7,673,801 cells): the top, hbuf, scheduler, registers, monitor, DMA, normalizer, Cholesky, demapper, Gram array, filter application, whitening array (1,101 s) and covariance factor unit (1,827 s, 10.5 GB), each without a reset; the former and the Neumann unit gave no answer within the hour (known issue) | `make equiv` | 44f2a0b |
| Uplink and IRC tests on the whole-block netlist with cell models, from unknown values (gls_uplink, gls_irc) | bit exact, control outputs known | both bit exact, control outputs known on all 2,517 and 2,728 cycles after reset, 113 and 57 s; also bit exact with the routed netlists of the registers, scheduler, H buffer, DMA, monitor and Cholesky array in the RTL block (GLS_UNITS) | `make gls` | 44f2a0b |
| Continuous integration on a clean clone with an empty HOME, with IRC | passes | passes in 67 minutes (4,048 s, four jobs, beside equivalence proofs on the machine), 33 of 33 planted formal faults caught | `.ci/run` (`make ci`) | 8614b40 |
| Continuous integration on a clean clone with an empty HOME, pinned to two cores (taskset), every test run once in Verilator with coverage | passes within 100 minutes on two cores and 40 minutes on eight (targets), 120 minutes (limit) | passes in 92 minutes (5,496 s, two jobs, beside a layout on three other cores). Stages: lint 58 s, test 2,901 s, elab 19 s, coverage 37 s, formal 1,155 s, mutants 1,326 s. Not run on eight cores with this structure | `.ci/run` (`make ci`) | 5570ec3 |
| Continuous integration on a clean clone with an empty HOME, eight cores, after the review at the ports | passes within 40 minutes on eight cores (target) | passes in 24 minutes (1,419 s, eight jobs, a layout beside the mutant stage). Stages: lint 40 s, test 787 s, elab 9 s, coverage 19 s, formal 161 s, mutants 403 s. 98.8% lines and 94.7% branches, 155 of 155 cover bins, 33 of 33 planted formal faults caught, mutants 38 killed, 2 waived (2 and 43) and 3 proved equivalent (16, 22 and 39) | `.ci/run` (`make ci`) | 978d941 |
| Whole-block synthesis at the RTL of release 1.1, slack at 2,083 ps by the estimate of the layout | at least 0 | 6 ps (7,561,207 cells, 1,033,189 registers, 1,088,386 um^2), 26 minutes and 21.5 GB alone on the machine with one thread, under the 20 ps margin aimed at | `make synth` | 054b1af |
| Netlist of that synthesis proved equal to the RTL, unit by unit | the top and every unit | 10 of 15 modules (the top, hbuf, scheduler, registers, monitor, DMA, normalizer, Cholesky, demapper in 1,648 s and Gram array in 844 s), each without a reset; filter application, whitening array, covariance factor unit, former and Neumann unit not run on it (known issue) | `make equiv` | 054b1af |
| Uplink and IRC tests on that netlist with cell models, from unknown values (gls_uplink, gls_irc) | bit exact, control outputs known | both bit exact, control outputs known on all 2,517 and 2,728 cycles after reset, 57 and 66 s | `make gls` | 054b1af |
| Continuous integration on a clean clone with an empty HOME, eight cores, release 1.1 | passes within 40 minutes on eight cores (target) | passes in 20 minutes (1,160 s, eight jobs, one equivalence proof on two threads beside it). Stages: lint 26 s, test 651 s, elab 7 s, coverage 13 s, formal 132 s, mutants 331 s. 98.8% lines and 94.7% branches, 155 of 155 cover bins, 33 of 33 planted formal faults caught, mutants 38 killed, 2 waived (2 and 43) and 3 proved equivalent (16, 22 and 39) | `.ci/run` (`make ci`) | 090d154 |

The figures of the table above that `make ci` measures come from one run of the CI script on a clean clone of the release commit bbd50bc, which took 69 minutes with four jobs while other builds shared the machine. The others come from the targets and commits named with them. The RTL of release 1.0 is that of 6509552. It differs from 2a09c8b, where the block was synthesized, proved and simulated at gate level, in assertions, covers, elaboration checks of the parameters, line breaks and the package of one type, and in no logic. The commits after 6509552 change documents, testbenches and scripts only.

The unit layouts of `make pnr` are listed below with the size each unit was laid out at, its cell count and the worst recovery and removal slack of rst_ni over both corners (Matane-MIMO Synthesis Results, section 7.2). Every row routes every net with no DRC violation, meets setup and hold at both corners with no slew or capacitance violation, and has its routed netlist proved equal to the RTL at its size, and every row meets recovery and removal of rst_ni at both corners. Setup is worst at WC and hold at BC except where the hold column names WC. Each row was laid out at the commit named, whose RTL of that unit is the RTL of 44f2a0b, with the port delays counted from the clock at a register of the unit (Matane-MIMO Synthesis Results, section 7.1). The registers unit was laid out again on one core at 054b1af, which sets VERSION for release 1.1.

| Unit | Size | Cells | WNS WC (ps) | Hold (ps) | Recovery, removal (ps) | Make target | Commit |
|---|---|---|---|---|---|---|---|
| mtn_registers | full | 26,379 | +684.8 | +28.6 at WC | +977.0, +65.2 | `make pnr-mtn_registers` | 054b1af |
| mtn_scheduler | full | 25,352 | +484.9 | +24.3 | +1,416.4, +61.4 | `make pnr-mtn_scheduler` | 6c7e324 |
| mtn_monitor | full | 42,756 | +184.7 | +18.5 | +1,229.8, +46.8 | `make pnr-mtn_monitor` | 6c7e324 |
| mtn_normalizer | full | 105,520 | +268.1 | +21.6 | +1,068.8, +59.6 | `make pnr-mtn_normalizer` | 6c7e324 |
| mtn_cholesky | full | 188,974 | +210.3 | +22.0 | +1,092.4, +59.2 | `make pnr-mtn_cholesky` | 6c7e324 |
| mtn_apply | N = 16, M = 4 | 214,340 | +194.9 | +21.6 | +1,056.3, +63.9 | `make pnr-mtn_apply` | 6c7e324 |
| mtn_dma | full | 81,405 | +192.5 | +6.5 | +995.0, +117.0 | `make pnr-mtn_dma` | 82019a8 |
| mtn_hbuf | full | 10,942 | +1,101.7 | +27.1 | +1,664.3, +104.0 | `make pnr-mtn_hbuf` | 6c7e324 |
| mtn_demapper | full | 496,379 | +177.7 | +15.1 | +684.9, +138.4 | `make pnr-mtn_demapper` | 95eefd3 |
| mtn_gram | M = 8 | 187,785 | +203.1 | +22.6 | +893.2, +36.0 | `make pnr-mtn_gram` | fdec70a |
| mtn_former | M = 8 | 535,782 | +212.5 | +16.4 | +677.6, +126.4 | `make pnr-mtn_former` | 7f216c0 |
| mtn_neumann | M = 8 | 349,165 | +123.2 | +20.1 | +644.4, +124.8 | `make pnr-mtn_neumann` | 7f216c0 |
| mtn_covariance | N = 16 | 528,443 | +184.3 | +11.9 | +661.5, +153.2 | `make pnr-mtn_covariance` | 7f216c0 |
| mtn_whiten | N = 16 | 1,214,604 | +103.2 | +18.0 | +1,069.8, +59.9 | `make pnr-mtn_whiten` | 6c7e324 |

The figures of the throughput table below come from `make test-throughput`
at 0af7695, whose logic is that of 6509552, release 1.0. The later RTL
passes the estimates of a plain job through one register of the whitening
array, which moves a plain job's end by a few cycles.

The sustained group interval of full slots (N = 64, T = 14, K = 3,276,
256-QAM) is given below for each inverse mode, M and group size S, as
measured at read master 0 by `make test-throughput`, with the job cycles
from the descriptor read in parentheses. The targets are the intervals of
the Matane-MIMO Interface, section 7.4, and a run passes when its interval
lies no more than 1% below the lower and 2% above the upper end of its
target. The job-cycle bound of 230,000 applies at S = 6.

| Mode | M | Target at S = 2, 4, 6, 12 | S = 2 | S = 4 | S = 6 | S = 12 |
|---|---|---|---|---|---|---|
| Cholesky | 16 | 256, 256, 336, 672 | 257.0 (422,671) | 257.0 (212,299) | 336.0 (185,238) | 672.0 (185,238) |
| Cholesky | 8 | 146 to 230, 224 to 230, 336, 672 | 147.7 (243,196) | 224.0 (184,828) | 336.0 (184,828) | 672.0 (184,828) |
| Neumann, k = 2 | 16 | 256, 256, 336, 672 | 257.0 (421,997) | 257.0 (211,625) | 336.0 (184,632) | 672.0 (184,632) |
| Neumann, k = 2 | 8 | 146 to 150, 224, 336, 672 | 147.7 (242,907) | 224.0 (184,558) | 336.0 (184,558) | 672.0 (184,558) |
| Neumann, k = 3 | 16 | 256, 256, 336, 672 | 257.0 (422,021) | 257.0 (211,649) | 336.0 (184,656) | 672.0 (184,656) |
| Neumann, k = 3 | 8 | 146 to 150, 224, 336, 672 | 147.7 (242,923) | 224.0 (184,574) | 336.0 (184,574) | 672.0 (184,574) |
| Matched filter | 16 | 256, 256, 336, 672 | 257.0 (421,997) | 257.0 (211,625) | 336.0 (184,632) | 672.0 (184,632) |
| Matched filter | 8 | 146 to 150, 224, 336, 672 | 147.7 (242,907) | 224.0 (184,558) | 336.0 (184,558) | 672.0 (184,558) |
| Auto | 16 | 256, 256, 336, 672 | 257.0 (422,686) | 257.0 (212,314) | 336.0 (185,253) | 672.0 (185,253) |
| Auto | 8 | 146 to 230, 224 to 230, 336, 672 | 147.7 (243,184) | 224.0 (184,645) | 336.0 (184,581) | 672.0 (184,581) |
| Matched filter | 10 | 167 at S = 2 | 169.0 (277,918) | | | |

The IRC slots below, Cholesky at M = 16 and S = 6 with two interferers and
spans of 1 to 8 groups, come from `make test-throughput` at 504f3c9, and the row of 8 groups from its run at 978d941. A
span adds the fetch and factorization of its covariance, about 2,105
cycles at N = 64, so the target interval is the larger of 336 cycles and
2,105 divided by the span length (Matane-MIMO Interface, section 11.7).
The slot bound of 230,000 cycles applies from spans of 8 groups.

| Span (groups) | Target interval | Interval | Job cycles |
|---|---|---|---|
| 1 | 2,105 | 2,115.0 | 1,156,914 |
| 2 | 1,053 | 1,057.5 | 579,884 |
| 4 | 527 | 528.0 | 292,244 |
| 8 | 336 | 337.0 at 978d941, with the 256-beat reorder buffer of read master 1 (347.3 at 2b8349e) | 187,860 at 978d941 |

## Known issues

Each line below is a feature not yet built, a missed target or a failing
check, with its reason. None of them fails `make ci`.

- Layout (`make pnr`) passes for every unit, six of them only at reduced sizes: the filter application at 16 antennas and 4 layers, the covariance factor unit and the whitening array at 16 antennas, and the Neumann unit, the former and the Gram array at 8 layers. At full size the Gram array of release 1.0 left global routing congested beside the register files of its queue (one run), the Neumann unit was stopped twice for lack of memory beside other layouts, and the former missed hold by 10.0 ps at WC with 71 max-slew violations in the better of two runs, before the slew repair (Matane-MIMO Synthesis Results, sections 7.2 and 7.4). With rst_ni timed, the Gram array at 8 layers left global routing congested beside the register files of its A queue at 50% utilization (one run at 6c7e324), and it is laid out at 40%.
- A unit layout takes the neighbour's register at the mean clock latency of the unit's own registers, with the port budgets of 10% of the period and 50 ps. Skew between units in the block's clock tree is not covered by the unit layouts, and the whole block is not laid out.
- The whole-block netlist of `make synth` at 44f2a0b is not proved equal to the RTL at full size (`make equiv`, Matane-MIMO Synthesis Results, section 8.3). The top and twelve of the fourteen units pass, which hold 5,596,627 of its 7,673,801 cells. The former and the Neumann unit gave no answer within the hour, with the stages of a synthesis of their own as hints (7.6 and 7.5 GB; 16,559 points of the Neumann unit's inv_o undecided) as in every attempt since release 1.0 without them and from reset. These two are proved only at 8 layers, the size of their layouts (Matane-MIMO Synthesis Results, section 7.2).
- The whole-block netlist of the RTL of release 1.1 (054b1af) is proved only in part: the top, hbuf, scheduler, registers, monitor, DMA, normalizer, Cholesky array, demapper and Gram array pass. The filter application, whitening array and covariance factor unit, which pass on the netlist of 44f2a0b, were not run on it for lack of time, nor were the former and the Neumann unit (`make equiv`, Matane-MIMO Synthesis Results, section 8.3).
- The Neumann unit, the former and the Gram array run at their reduced layer counts (unit-neumann_m8, unit-neumann_m4, unit-former_m8, unit-gram_m8 and unit-gram_m4, in Verilator and the simulator) with seed 1 only, and these runs are not counted in `make coverage`. At reduced size the Neumann unit's first output row leaves two cycles sooner after the start, and its assertion neumann_check_in_time checks in these runs that the monitor fields are taken before it. The filter application also runs at the 16 antennas and 4 layers of its layout (unit-apply_n16m4, in Verilator and the simulator) with seed 1 only, and this run is not counted in `make coverage` either.
- The gate-level run (`make gls`) covers one uplink test and one IRC test of two spans at 16 antennas on the whole-block netlist, without timing. The downlink path and the other top-level tests run in RTL only (Matane-MIMO Synthesis Results, section 9).
- The top-level tests outside TOP_SIM_TESTS run in Verilator alone, which is two-state and keeps the RAMs in registers. For them no check can see an unknown value, and the register-file model, whose unknown output stands for the undefined output of the macro, is not run. Every top-level test ran in the simulator as well until CI was brought within its time (Matane-MIMO Verification, section 8).
- The register files are simulated with the project's own model of them (dv/macros), because the Verilog model in the kit does not match the pins of its own LEF and Liberty views. The model drives X wherever those views leave the output undefined.
- The Gram queues read their head word again in every cycle that they wait, across all 19 register-file tiles of a row, and their ready inputs select the read address of every tile. The power cost of this and any share in the congestion of the full-size Gram layout were not measured (Design Review, row 49).
- Four arrays over 4,096 bits stay in registers: the filter banks, the former's Y slots and its L and T rows, and the Neumann unit's operand banks, because each is read many rows a cycle.
- The whole block after the review at the ports meets 2,083 ps by 12 ps in synthesis at 44f2a0b, under the 20 ps margin aimed at, on the term sums of a covariance lane, and fits the machine only on one thread (21.5 GB in 27 minutes; a run on two threads was stopped by the operating system at 24.3 GB), so `make synth` builds on one thread.
- The covariance factor unit and the whitening array are laid out at 16 antennas only (Matane-MIMO Synthesis Results, section 7.3).
- irc_neumann meets its filter-ready target of 450 cycles by 3 cycles (447 at 978d941), since the 256-beat reorder buffer of read master 1 lets the estimates of a span's first groups arrive sooner. With the 128-beat buffer group 2 took 457 cycles by the testbench's count, from the R handshake of a group's last estimate beat to the commit of its filter bank, and a count of that RTL from outside the testbench, with five other channel draws, gave 467 to 480 cycles. The testbench did not reproduce that count and the difference was not traced, so the margin is confirmed by one count only. The whitening array still sends B 271 cycles after the last H beat in the later groups of a span and 281 in the first, where the budget of the plan allows 200, and the former takes about 178 more (Whitening Array Arithmetic, section 10.3).
- The bit-true model's IRC-against-plain agreement at R = N0 I misses the LLR figure of the Matane-MIMO Interface, section 11.1, at N = 16, M = 8 and 30 dB (auto mode: an LLR excess of 1.50 over 2 + abs(LLR)/32, Cholesky 0.09). Each path lies within the table of the double path alone. The Whitening Array Arithmetic, section 9, attributes the difference to the independent roundings of A~ and A in the Gram array and the inverse, not to the bits of W that the rounded-up norm shift costs, and keeps the norm shift as it was, so the figure is unchanged at 07a042b (`make test-accuracy`). Rounding the norm shift to the nearest bit, or joining its fraction to the row energy, left the excess at 1.50 on a copy of the model (Design Review, row 57). The figure is in MODEL_KNOWN_FAILING and the test stays in.
- The bit-true model misses the SINR figure of its IRC accuracy sweep at 30 and 40 dB INR (`make test-accuracy`, irc_inr40_sinr_worst_db in MODEL_KNOWN_FAILING): one case of 705 lies 0.356 dB from the double path against 0.2 dB (Neumann k = 2, N = 16, M = 4, four interferers, INR and SNR 30 dB, no retried span), where the Matane-MIMO Interface, section 11.7, now sets the target up to 40 dB INR. A copy of the model that took the double-precision L^-1 of the same span, rounded to the same 18-bit output, met it, so the remaining error lies in the factorization of the Covariance Factor Arithmetic, sections 5 to 8. Its 18-bit inverse root scales each column of L by an error of about 2^-17. In a copy of the unit checker a 24-bit root took the worst whitening error of the sweep from 0.032 to 0.005, but it needs a second Newton step and a correction multiply in every lane, about 120 cycles more a span at N = 64, and was not built. L^-1 R L^-H lies within 0.060 of I against 1/16, and no span of the sweep fails up to 50 dB. From 30 dB the 16-bit covariance words (Matane-MIMO Interface, section 11.3) can be indefinite, and at 40 and 50 dB every span is factored after a retry with diagonal loading.
- The reported SINR of an IRC group, which also scales its LLRs, follows the span's covariance words and the loading of its retry, not the interference that the filter meets. In a probe of the model at 30 dB INR (N = 64, M = 4, two interferers, SNR 30 dB, cov_load_step 0x0040), spans of the true covariance retried once and reported 28.6 to 30.7 dB per layer and group where their filters reach 46.5 to 48.6 dB against the true covariance, and the span of an estimated covariance that passed attempt 0 reported 48.9 to 51.9 dB against 42.0 to 44.8 dB. At 20 dB INR the two lie within 0.28 dB of each other with the true covariance. The LLRs of such groups are scaled by about 18 dB too little or 9 dB too much. No test bounds this, because the agreement targets of the Matane-MIMO Interface, section 11.7, compare the SINR with the double path of the same words and loading.
- The whitening array takes 334 cycles for the first group of a span and 317 for the later ones at N = 64 whatever M, because the L^-1 buffer gives one row chunk per cycle and B takes N - 16c issues for chunk c, so an IRC job at N = 64 runs at most one group every 336 cycles, below the plain rate at group sizes under 6 (Matane-MIMO Interface, section 11.4).
- A group of a span whose factorization restarts, when it started before the restart, and the groups behind it wait for the new attempt and may exceed the IRC filter-ready bound (Matane-MIMO Interface, section 11.4). irc_retry_gating bounds them by one attempt more.
- The norm shift of the whitening array bounds the growth of W from the whitened filter by the smaller of the Frobenius and the 1-norm times infinity-norm bounds of L^-1, so W loses up to log2 of the square root of N bits where that bound is loose, which is the usual case with interferers.
- The L^-1 buffer ownership is proved at 16 antennas only, where the whitening array makes no pair issue, and the array frees a buffer with its span's last L^-1 read, before the last group's B, which the proof checks instead of a release after B (Matane-MIMO Formal Proofs, section 11).
- From about 30 dB INR the noise floor of a span's covariance lies within the rounding of its 16-bit words, so the covariance as delivered can be indefinite or its smallest pivots lie at the underflow limit, and the span is factored with the loading of a retry, which limits the rejection of IRC at those levels (Matane-MIMO Interface, section 11.3). A covariance whose pivots stay above that limit while a column of its L^-1 grows past 2^14 times its diagonal, such as a chain of nearly collinear rows, still saturates the covariance factor's working word. Its span then fails and its groups are detected as plain MMSE, flagged and counted, and the group report tells such a span from one that underflowed only when it saturated before attempt 2 (Covariance Factor Arithmetic, section 9). The widened covariance factor unit meets 2,083 ps at 16 antennas by 3 ps in its synthesis estimate, under the 20 ps margin aimed at, on the term sums of its lanes, and by 109.0 ps after layout. It was not synthesized at 64 antennas, nor the whole block with it, whose synthesis needed 22.7 GB before the unit grew by about half in cells at 16 antennas. The 18-bit inverse root of each pivot scales its column of L by an error of about 2^-17, which a pivot near the noise floor at 30 dB INR enlarges to about 2^-7 in the whitening, and a wider root was not built (Covariance Factor Arithmetic, section 7).
- Release 1.0 counts mutant 22 (the reset value of the former's drain_sel_q) as killed by unit-former, but the unmodified design failed that run as well. With seed 2 the simulator placed a bank claim of the product stage in the cycle of a job clear, and the testbench's bank model counted the claim, which the former and the filter banks both drop, so the next job was checked against the wrong banks. Every former row that seed 1 did not kill was therefore counted as killed by seed 2, and the mutant figures of release 1.0 for the former are not reliable. The bank model now drops such a claim. Mutant 22 cannot reach a port, because drain_sel_q is read only by a drain write, which always follows the block that loads it, and the row is proved equivalent from reset (dv/mutants/proved.tsv). After that change row 21 is killed by unit-former and row 22 survives it, as expected.
- The write engine's beat, strobe and WLAST properties are proved on a projection (one watched beat, one data bit, a one-word staging RAM model) and only to a bounded depth, and the 64-burst limit has no planted fault, because the smallest one needs 65 bursts (Matane-MIMO Formal Proofs, sections 4 and 5).
- At N = 16 and 32 read master 1 holds fewer bursts in flight than the 16 of the requirements in estimate-bound jobs against a 200-cycle memory: 6 and 12 in bursts_in_flight, and 8 and 15 in the inflight jobs of `make unit-dma`. The estimate walker can hold no more beats than the six H slots take, 96 at N = 16 and 192 at N = 32. At N = 64 read master 1 reaches 16 in bursts_in_flight (22 in unit-dma), and read master 0 reaches 16 in its sample-bound job. More H slots in the H buffer, the Gram array, the former and the whitening array would lift the bound at the smaller N, and were not built.
- The whole block's reset is not timed. Synthesis leaves the asynchronous reset net to layout unbuffered and keeps rst_ni as a false path, and the block is laid out only unit by unit, where recovery and removal from rst_ni are timed at each unit's own port from CTS on (Matane-MIMO Synthesis Results, section 7.1). In the unit layouts the exception also covers detailed placement, after the resizer has buffered the net, because the flow writes no new constraints before CTS.
- irc_factor_remaining and idle_random_init see a failed assertion through the simulators' stop at the first error, which `make test` keeps; with a raised error limit such a run would print PASS.
- A write beat can wait more than 8 cycles in the write engine when AW or W is back-pressured or 64 bursts await their B responses, so the 8-cycle flush of a partly filled LLR beat holds only while the write channels flow.
- The abort time bound (Matane-MIMO Interface, section 10.5) is proved for the scheduler's share only. The time the DMA takes to become quiet is checked in the DMA unit testbench with a strict memory and is not proved, and a cause that arrives before the job starts, while the geometry unit runs its 16 cycles, is not covered by the proof (Matane-MIMO Formal Proofs, section 9.3). abort_geometry checks that case at the ports in simulation, where the step can be located only to within one cycle (Matane-MIMO Verification, section 9).
- At the top level, erased_gain_column erases a weak channel column (a copy of layer 0's at 2^-7) whose gain column is not zero, and checks that the column is kept, bit for bit against the model and through a bound on the SINR of layer 0. The bound relies on the weak column being collinear with a kept layer, and the test asserts that it separates keeping the column from zeroing it only at M = 2, so in its k = 3 job the bit-exact comparison alone tells the two rules apart. No downlink output depends on the column, so its downlink job checks the erasure alone (Matane-MIMO Verification, section 9).
- At M = 16 and S of 2 or 4 the matrix stream limits the rate to one group every 257 cycles, so a full slot takes 422,671 cycles at S = 2 and 212,299 at S = 4 (Matane-MIMO Interface, section 7.4). The 230,000-cycle slot bound holds from S = 4, so it is not met at S = 2.
- The bank-turnover term of the interval (Matane-MIMO Interface, section 7.4) takes its claim-to-commit time at M <= 8 from an estimate that no run measures. The run matched.s2.m10 of `make test-throughput` measures 169.0 cycles against 167 derived, inside the 2% margin of the test.
- The throughput runs cover N = 64 with the memory at a fixed 200 cycles only. N of 16 and 32, other M and the random memory mode are not run.
- auto_rule and auto_mixed rely on the 1% tail of phi at N = 64, M = 2. A gain above 1 is seen only through mu_min, the expiry of a queued job only through its record, and the block is reset alone only where no burst is open (Matane-MIMO Verification, section 9).
- Soft-input parallel interference cancellation (PIC) is being built, and only its soft mapper exists (rtl/soft_mapper, Soft Mapper Arithmetic). mtn_mimo does not instantiate it. It is tested alone (`make unit-soft`, `make unit-sim-soft`) and linted alone (`make lint-units`). The prior walker, the column scaler, the cancellation matrix of the former, the cancellation in the filter application, the PIC terms of the SINR unit, the descriptor fields and checks of PIC and every top-level PIC test are not built. The template's pic_enable (word 8, bit 1) and prior_scale (word 6, bits 31:16) are decoded but read by no unit of the block, as the Matane-MIMO Interface, section 5.1, says. The mapper has no layout, equivalence proof or formal proof (the progress of the prior walker and the FIFO is unproved). Its three rows of the mutant table (44 to 46, drawn by dv/mutants/draw.sh) were each killed by unit-soft in a run of those rows at a98d5c4, and `make coverage` counts its unit test. Synthesized alone at a9a0440 (`SYNTH_FILE_LIST=rtl/soft_mapper/soft_mapper_lint.f make build/pnr/mtn_soft_mapper/synth.done`), it has 431,669 cells and still misses 2,083 ps by 63 ps by the estimate of the layout, on the variance add of a coordinate (square_low_q to var_o). At 2ea9e65 it had 447,829 cells and missed by 75 ps on the rounding add of a nested level of its moments. The path list of the same run gives the split products of the moments and of the group average 7 to 13 ps of slack, so these are next. At 131df98 the worst path was the Newton product of the Cholesky root path (mtn_chol_root), which the mapper uses unchanged, with a miss of 74 ps. The reference model has the soft mapper's bit-true and double paths and a decoder model that writes priors (`make test-model`), and none of the rest of PIC. No descriptor field gives the address of the priors yet, so the model's group functions take their base and stride as arguments, and the model is not compared with the unit testbench's own checker.
