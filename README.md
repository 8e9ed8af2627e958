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

Release 1.0 of Matane-MIMO is commit bbd50bc, tagged v1.0, and its VERSION
register reads 0x00010000. It contains every feature of the first release of the
requirements, as listed under Features: uplink detection and downlink
precoding at every N, M, group size, modulation and inverse mode, the
latency and throughput bounds, the registers, the job queue with its
deadlines, abort, flush and drain, and the sign-off runs of synthesis,
layout, equivalence and gate-level simulation with the figures and misses
given below. Interference-rejection combining and the other later work of
the requirements are not part of it.

Since the release, interference-rejection combining (IRC) has been added
as the first item of the later work, with its own specification, reference
model paths and tests, and signed off: the whole block with IRC meets the
clock in synthesis, its two new units and the units it changed are laid
out, the new modules of the whole-block netlist are proved equal to the
RTL and an IRC job runs bit exact at gate level. The figures and the
misses are given below.
VERSION still reads 1.0, and no release has been cut with IRC.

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

It runs `lint` (Verilator and slang over the shipped builds and over the
units with size parameters alone at the reduced sizes of UNIT_SIZES, and
the formatter's check of every RTL file), `test` (the
reference model's self-tests and accuracy checks, every unit testbench in
Verilator and the simulator, the top-level regression in the simulator with
its tests side by side and its RAMs built from the register-file model, and
a subset in Verilator with its RAMs in registers), `elab` (the synthesis
tool's check for latches, loops and undriven or multiply driven nets, over
the block and the same reduced units), `coverage` (line and branch coverage and
the cover points of the test plan, over every top-level test in Verilator),
`formal` (the proofs of the filter banks at four antennas and
two layers, of the completion FIFO, of the write engine, of the order of
the former's group merge, of the scheduler's share of the abort time
bound and of the ownership of the L^-1 buffers by the covariance factor
unit and the whitening array at 16 antennas, with a planted fault for each
property) and `mutants` (the table of
deliberate test bugs in `dv/mutants/`, each applied to a copy of the RTL,
and the equivalence proofs of the rows that no test can kill).
`make synth` synthesizes the full design and runs outside CI, as does
`make test-throughput`, which runs 45 full slots three at a time, four of
them IRC slots.

`make pnr` lays out each unit of the block on its own, from synthesis of
the unit to GDS with the OpenROAD flow's scripts on the router, counts
unrouted nets, proves the routed netlist equal to the unit's RTL with the
equivalence checker and prints one line of figures per unit
(`syn/pnr_report.py`). `make pnr-<unit>` runs one unit, for example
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
runs every top-level test named in the table.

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
| IRC filter ready, Neumann k = 2, fallback disabled, every group (irc_neumann) | at most 450 | max 476 (3 of 546 groups above 450, all at the start of the job), mean 445.1 | `make test-top` | a385f73 |
| L^-1 of a 64 x 64 covariance ready after its last beat, without retry | at most 2,300 | 1,744 (worst 1,745) | `make unit-cov` | 7db5c96 |
| IRC against plain MMSE at R = N0 I, every mode, top level (irc_identity) | section 11.1 table | no LLR outside the table, SINR within 0.02 dB | `make test-top` | a385f73 |
| IRC against plain MMSE at R = N0 I, N/M >= 2, every mode, bit-true model | section 11.1 table | SINR within 0.056 dB, same modes and masks, LLR excess over the table 1.50 at N = 16, M = 8 (known issue) | `make test-accuracy` | 504f3c9 |
| Bit-true IRC SINR against the double IRC path, N in {16, 32, 64}, M in {2, 4, 8, 16}, N/M >= 2, 1, 2 or 4 interferers up to 20 dB INR, SNR up to 30 dB | within 0.2 dB | within 0.066 dB | `make test-accuracy` | 504f3c9 |
| Mean SINR of IRC above plain MMSE, N = 64, M = 4, two interferers at 20 dB INR, SNR 10 dB, both against the true covariance | at least 10 dB | 17.99 dB (26.88 against 8.89 dB) | `make test-accuracy` | 504f3c9 |
| Whitening array, last H beat to last H~ beat and to its slot message, N = 64, M = 16 | reported | 110 and 279 cycles | `make unit-whiten` | cfafd78 |
| Abort of an IRC job to the next job's descriptor read (irc_abort) | at most 328 and 336 | 312 and 216 | `make test-top` | a385f73 |
| L^-1 buffer ownership of the covariance factor unit and the whitening array at 16 antennas | proved, faults caught | unbounded k-induction, 9 of 9 planted faults caught | `make formal` | 795a526 |
| Whitening array laid out at 16 antennas, every net routed, no DRC violation, no negative slack, routed netlist proved equal | passes | 1,187,727 cells, +47.5 ps WC, +8.1 ps hold BC, equivalence pass, 34 minutes, 12.9 GB | `make pnr-mtn_whiten` | daf2c13 |
| Line and branch coverage of the RTL with the IRC units and tests, every unit and top-level test | 90% each | 98.5% lines, 93.7% branches | `make coverage` | 8614b40 |
| Cover points of the test plan with the 8 IRC points | every bin hit | 155 of 155 bins in 32 points | `make coverage` | 8614b40 |
| Mutants with the 7 rows of the IRC units, every row against its test | every one, at most two waived | 36 killed, 2 waived (2 and 43), 3 proved equivalent (16, 22 and 39; their proofs rerun at cbb0d91 in 39, 342 and 63 s), of 41 | `make mutants` | 8614b40 |
| Covariance factor unit laid out at 16 antennas, as above | passes | 377,416 cells, +115.3 ps WC, +4.6 ps hold BC, equivalence pass, 14 minutes, 6.4 GB | `make pnr-mtn_covariance` | 480c73d |
| Whole-block synthesis with IRC, slack at 2,083 ps by the estimate of the layout | at least 0 | 6 ps (6,817,289 cells, 942,805 registers, 980,408 um^2), 24 minutes and 22.7 GB alone on the machine with two threads; 38 ps at 39a7729, before the layout changes of the DMA, Gram array and former | `make synth` | a283063 |
| New modules of the whole-block netlist proved equal to the RTL | proved or listed | mtn_covariance (1,214,638 cells, 1,063 s) and mtn_whiten (1,148,645 cells, 1,253 s) pass at 64 antennas, as do the top, hbuf, scheduler, registers, monitor, DMA, Cholesky, demapper and Gram array; normalizer, former, Neumann unit and filter application not run (known issue) | `make equiv` | a283063 |
| IRC job on the whole-block netlist with cell models, from unknown values (gls_irc: N = 16, two spans, span 1 retried once) | bit exact, control outputs known | bit exact, control outputs known on all 2,728 cycles after reset, 44 s, 13.8 GB; gls_uplink also bit exact | `make gls` | a283063 |
| Units laid out again with the port delays counted from the clock at their registers, every unit but the covariance factor unit and the whitening array | passes | 12 of 12 pass, the former with +218.2 ps at WC | `make pnr` | table below |
| Continuous integration on a clean clone with an empty HOME, with IRC | passes | passes in 67 minutes (4,048 s, four jobs, beside equivalence proofs on the machine), 33 of 33 planted formal faults caught | `.ci/run` (`make ci`) | 8614b40 |

The figures of the table above that `make ci` measures come from one run of the CI script on a clean clone of the release commit bbd50bc, which took 69 minutes with four jobs while other builds shared the machine. The others come from the targets and commits named with them. The RTL of release 1.0 is that of 6509552. It differs from 2a09c8b, where the block was synthesized, proved and simulated at gate level, in assertions, covers, elaboration checks of the parameters, line breaks and the package of one type, and in no logic. The commits after 6509552 change documents, testbenches and scripts only.

The unit layouts of `make pnr` are listed below with the size each unit was laid out at and its cell count (Matane-MIMO Synthesis Results, section 7.2). Every row routes every net with no DRC violation, meets hold at BC with no slew or capacitance violation, and has its routed netlist proved equal to the RTL at its size. Every row meets setup at WC. Every row but the covariance factor unit and the whitening array comes from a layout of the RTL of a283063 with the port delays counted from the clock at a register of the unit, which follows the built clock tree (Matane-MIMO Synthesis Results, section 7.1). The rows of those two units keep their earlier layouts, whose port delays count from the ideal clock edge.

| Unit | Size | Cells | WNS WC (ps) | Hold BC (ps) | Make target | Commit |
|---|---|---|---|---|---|---|
| mtn_registers | full | 25,981 | +678.0 | +33.1 | `make pnr-mtn_registers` | fb008f0 |
| mtn_scheduler | full | 24,365 | +434.9 | +23.9 | `make pnr-mtn_scheduler` | fb008f0 |
| mtn_monitor | full | 43,524 | +207.3 | +19.8 | `make pnr-mtn_monitor` | fb008f0 |
| mtn_normalizer | full | 103,347 | +203.2 | +21.3 | `make pnr-mtn_normalizer` | fb008f0 |
| mtn_cholesky | full | 187,960 | +204.1 | +20.0 | `make pnr-mtn_cholesky` | fb008f0 |
| mtn_apply | N = 16, M = 4 | 215,146 | +200.9 | +22.7 | `make pnr-mtn_apply` | fb008f0 |
| mtn_dma | full | 75,415 | +182.4 | +11.3 | `make pnr-mtn_dma` | fb008f0 |
| mtn_hbuf | full | 10,943 | +1,100.5 | +21.2 | `make pnr-mtn_hbuf` | fb008f0 |
| mtn_demapper | full | 417,295 | +189.8 | +15.2 | `make pnr-mtn_demapper` | fb008f0 |
| mtn_gram | M = 8 | 187,774 | +194.0 | +22.5 | `make pnr-mtn_gram` | fb008f0 |
| mtn_former | M = 8 | 552,882 | +218.2 | +20.0 | `make pnr-mtn_former` | fb008f0 |
| mtn_neumann | M = 8 | 347,678 | +163.5 | +16.4 | `make pnr-mtn_neumann` | fb008f0 |
| mtn_covariance | N = 16 | 377,416 | +115.3 | +4.6 | `make pnr-mtn_covariance` | 480c73d |
| mtn_whiten | N = 16 | 1,187,727 | +47.5 | +8.1 | `make pnr-mtn_whiten` | daf2c13 |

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
spans of 1 to 8 groups, come from `make test-throughput` at 504f3c9. A
span adds the fetch and factorization of its covariance, about 2,105
cycles at N = 64, so the target interval is the larger of 336 cycles and
2,105 divided by the span length (Matane-MIMO Interface, section 11.7).
The slot bound of 230,000 cycles applies from spans of 8 groups.

| Span (groups) | Target interval | Interval | Job cycles |
|---|---|---|---|
| 1 | 2,105 | 2,115.0 | 1,156,914 |
| 2 | 1,053 | 1,057.5 | 579,884 |
| 4 | 527 | 528.0 | 292,244 |
| 8 | 336 | 348.4 (above the 2% margin, known issue) | 194,067 |

## Known issues

Each line below is a feature not yet built, a missed target or a failing
check, with its reason. None of them fails `make ci`.

- Layout (`make pnr`) passes for every unit, six of them only at reduced sizes: the filter application at 16 antennas and 4 layers, the covariance factor unit and the whitening array at 16 antennas, and the Neumann unit, the former and the Gram array at 8 layers. At full size the Gram array of release 1.0 left global routing congested beside the register files of its queue (one run), the Neumann unit was stopped twice for lack of memory beside other layouts, and the former missed hold by 10.0 ps at WC with 71 max-slew violations in the better of two runs, before the slew repair (Matane-MIMO Synthesis Results, sections 7.2 and 7.4).
- The covariance factor unit and the whitening array were not laid out again after the port delays of the layout constraints were moved from the ideal clock edge to the clock at a register of the unit. Their layouts therefore still pad every input path by the latency of the clock tree for hold, and give it that latency for setup (Matane-MIMO Synthesis Results, section 7.4).
- A unit layout takes the neighbour's register at the mean clock latency of the unit's own registers, with the port budgets of 10% of the period and 50 ps. Skew between units in the block's clock tree is not covered by the unit layouts, and the whole block is not laid out.
- The whole-block netlist of `make synth` at 2a09c8b is not proved equal to the RTL (`make equiv`, Matane-MIMO Synthesis Results, section 8.3). The top module and the units hbuf, scheduler, registers, monitor, DMA, Cholesky, demapper and Gram array pass, and the filter application passes from reset. The normalizer gave no answer in an hour without a reset and again from reset, with the same 10,736 points undecided as in three earlier attempts. The former found no register relation in an hour and ran out of a 14 GB budget from reset after 2,434 s, and the Neumann unit ran out of its hour from reset. These three are proved only at the reduced sizes of their layouts (Matane-MIMO Synthesis Results, section 7.2).
- The Neumann unit, the former and the Gram array run at their reduced layer counts (unit-neumann_m8, unit-neumann_m4, unit-former_m8, unit-gram_m8 and unit-gram_m4, in Verilator and the simulator) with seed 1 only, and these runs are not counted in `make coverage`. At reduced size the Neumann unit's first output row leaves two cycles sooner after the start, and its assertion neumann_check_in_time checks in these runs that the monitor fields are taken before it. The filter application also runs at the 16 antennas and 4 layers of its layout (unit-apply_n16m4, in Verilator and the simulator) with seed 1 only, and this run is not counted in `make coverage` either.
- The gate-level run (`make gls`) covers one uplink test and one IRC test of two spans at 16 antennas on the whole-block netlist, without timing. The downlink path and the other top-level tests run in RTL only (Matane-MIMO Synthesis Results, section 9).
- The register files are simulated with the project's own model of them (dv/macros), because the Verilog model in the kit does not match the pins of its own LEF and Liberty views. The model drives X wherever those views leave the output undefined.
- The Gram queues read their head word again in every cycle that they wait, across all 19 register-file tiles of a row, and their ready inputs select the read address of every tile. The power cost of this and any share in the congestion of the full-size Gram layout were not measured (Design Review, row 49).
- Four arrays over 4,096 bits stay in registers: the filter banks, the former's Y slots and its L and T rows, and the Neumann unit's operand banks, because each is read many rows a cycle.
- The sign-off of interference-rejection combining leaves these gaps. The whole block with IRC meets 2,083 ps by 6 ps at a283063, under the 20 ps margin aimed at, on a Neumann operand path that had 40 ps at 39a7729, and its synthesis needs 22.7 GB of the machine's 24 GB on two threads (a run on four threads was stopped at 24.3 GB). The covariance factor unit and the whitening array are laid out at 16 antennas only. On the whole-block netlist of a283063 the top, hbuf, scheduler, registers, monitor, DMA, Cholesky array, demapper, Gram array, covariance factor unit and whitening array are proved equal to the RTL; the normalizer, former, Neumann unit and filter application were not run on it for lack of time (Matane-MIMO Synthesis Results, section 8.3).
- The IRC slot with spans of 8 groups sustains one group every 348.4 cycles against the 336 of its target, 3.7% above, in one run of `make test-throughput` (listed in TOP_KNOWN_FAILING). Its job of 194,067 cycles meets the slot bound. The cause was not measured. The covariance of each span takes read master 1 for its 160 beats ahead of the estimates, which is the likely share.
- IRC Neumann k = 2 misses its filter-ready target of 450 cycles at the start of a slot: in irc_neumann groups 0 to 2 take up to 476 cycles, after two attempts (the group spacing of the whitening array and FACTOR_LEAD 192), while the mean is 445.1. The whitening array sends B 279 cycles after the last H beat, where the budget of the plan allows 200, because H~ and B take 160 issues each of its 256 MACs at N = 64. irc_neumann is in TOP_KNOWN_FAILING.
- The bit-true model's IRC-against-plain agreement at R = N0 I misses the LLR figure of the Matane-MIMO Interface, section 11.1, at N = 16, M = 8 and 30 dB (auto mode: an LLR excess of 1.50 over 2 + abs(LLR)/32, Cholesky 0.09). Each path lies within the table of the double path alone. The IRC filter keeps fewer bits of W where the whitening array's norm shift rounds a growth of 2^-0.52 up to 0 (Whitening Array Arithmetic, section 5.3). The figure is in MODEL_KNOWN_FAILING and the test stays in.
- The whitening array takes 333 cycles a group at N = 64 whatever M, so an IRC job at N = 64 runs at most one group every 336 cycles, below the plain rate at group sizes under 6 (Matane-MIMO Interface, section 11.4).
- A group of a span whose factorization restarts, when it started before the restart, and the groups behind it wait for the new attempt and may exceed the IRC filter-ready bound (Matane-MIMO Interface, section 11.4). irc_retry_gating bounds them by one attempt more.
- The norm shift of the whitening array bounds the growth of W from the whitened filter by the smaller of the Frobenius and the 1-norm times infinity-norm bounds of L^-1, so W loses up to log2 of the square root of N bits where that bound is loose, which is the usual case with interferers.
- The L^-1 buffer ownership is proved at 16 antennas only, and the whitening array frees a buffer with its span's last L^-1 read, before the last group's B, which the proof checks instead of a release after B (Matane-MIMO Formal Proofs, section 11).
- A column of the covariance factor's working L^-1 that grows more than 2^7 over its diagonal saturates without a flag, which interferers about 36 dB over the noise reach. No test reaches the 24-bit saturation or the output clamp of the Covariance Factor Arithmetic.
- Release 1.0 counts mutant 22 (the reset value of the former's drain_sel_q) as killed by unit-former, but the unmodified design failed that run as well. With seed 2 the simulator placed a bank claim of the product stage in the cycle of a job clear, and the testbench's bank model counted the claim, which the former and the filter banks both drop, so the next job was checked against the wrong banks. Every former row that seed 1 did not kill was therefore counted as killed by seed 2, and the mutant figures of release 1.0 for the former are not reliable. The bank model now drops such a claim. Mutant 22 cannot reach a port, because drain_sel_q is read only by a drain write, which always follows the block that loads it, and the row is proved equivalent from reset (dv/mutants/proved.tsv). After that change row 21 is killed by unit-former and row 22 survives it, as expected.
- The write engine's beat, strobe and WLAST properties are proved on a projection (one watched beat, one data bit, a one-word staging RAM model) and only to a bounded depth, and the 64-burst limit has no planted fault, because the smallest one needs 65 bursts (Matane-MIMO Formal Proofs, sections 4 and 5).
- Read master 1 sustains about 0.64 beat per cycle with its 128-beat reorder buffer. That covers the estimate load of 0.19 beat per cycle at N = 64.
- A write beat can wait more than 8 cycles in the write engine when AW or W is back-pressured or 64 bursts await their B responses, so the 8-cycle flush of a partly filled LLR beat holds only while the write channels flow.
- The abort time bound (Matane-MIMO Interface, section 10.5) is proved for the scheduler's share only. The time the DMA takes to become quiet is checked in the DMA unit testbench with a strict memory and is not proved, and a cause that arrives before the job starts, while the geometry unit runs its 16 cycles, is not covered by the proof (Matane-MIMO Formal Proofs, section 9.3). abort_geometry checks that case at the ports in simulation, where the step can be located only to within one cycle (Matane-MIMO Verification, section 9).
- At the top level, erased_gain_column erases a weak channel column (a copy of layer 0's at 2^-7) whose gain column is not zero, and checks that the column is kept, bit for bit against the model and through a bound on the SINR of layer 0. The bound relies on the weak column being collinear with a kept layer, and the test asserts that it separates keeping the column from zeroing it only at M = 2, so in its k = 3 job the bit-exact comparison alone tells the two rules apart. No downlink output depends on the column, so its downlink job checks the erasure alone (Matane-MIMO Verification, section 9).
- At M = 16 and S of 2 or 4 the matrix stream limits the rate to one group every 257 cycles, so a full slot takes 422,671 cycles at S = 2 and 212,299 at S = 4 (Matane-MIMO Interface, section 7.4). The 230,000-cycle slot bound holds from S = 4, so it is not met at S = 2.
- The bank-turnover term of the interval (Matane-MIMO Interface, section 7.4) takes its claim-to-commit time at M <= 8 from an estimate that no run measures. The run matched.s2.m10 of `make test-throughput` measures 169.0 cycles against 167 derived, inside the 2% margin of the test.
- The throughput runs cover N = 64 with the memory at a fixed 200 cycles only. N of 16 and 32, other M and the random memory mode are not run.
- auto_rule and auto_mixed rely on the 1% tail of phi at N = 64, M = 2. A gain above 1 is seen only through mu_min, the expiry of a queued job only through its record, and the block is reset alone only where no burst is open (Matane-MIMO Verification, section 9).
