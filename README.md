# Matane-MIMO

Matane-MIMO is a massive-MIMO detector and precoder for 64T64R TDD cells,
written in SystemVerilog for one 480 MHz clock on ASAP7. In the uplink it
reads channel estimates and samples from shared memory over two 512-bit AXI4
read masters, forms an MMSE filter per subcarrier group with a Neumann-series
or an exact Cholesky inverse chosen per group, applies it to every resource
element and writes 8-bit max-log LLRs over a 512-bit AXI4 write master. In the
downlink it forms the regularized zero-forcing precoder of each group through
the same units, scales it to the programmed power and writes the antenna
samples. Software drives it through an APB4 register file.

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
   AXI rd0  +----+-------------------------------------+--------------^---+
  ---------->    | estimates                           | samples or   | LLRs, antenna
                 v                                     | symbols      | samples, reports
           +-----------+  A, G  +---------+  A  +----------+          |
           |   Gram    |------->| monitor |---->| Cholesky |--+       |
           | 136 PEs   |        |   phi,  |     +----------+  | L     |
           +-----+-----+        |  route  |---->+----------+  |       |
                 | H slots      +---------+ A,G |  Neumann |  |       |
           +-----v-----+             | G        +----+-----+  |       |
           |  H buffer |             v               | Y, K   v       |
           +-----+-----+        +--------------------v-----------+    |
                 +------------->|  former: L^-1, X, K, in-order  |    |
                                |  merge, W = Es X H^H or P^T    |    |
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
  for k = 1 (matched filter), 2 and 3, and the gain matrix of its groups.
- Cholesky array with two interleaved matrices, LUT-seeded square-root and
  inverse-square-root units, one Newton step, and retry with diagonal
  loading on pivot underflow.
- Filter former with a triangular stage, an in-order merge of Neumann and
  Cholesky groups, and a 128-MAC product stage.
- Filter application with three filter banks and 256 complex MACs, one RE
  every N/16 cycles in both directions.
- Post-equalization SINR of the applied filter in every mode, bias removal
  and 8-bit saturated max-log LLRs, packed into byte-exact records.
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

It runs `lint` (Verilator and slang over the shipped builds, and the
formatter's check of every RTL file), `test` (the
reference model's self-tests and accuracy checks, every unit testbench in
Verilator and the simulator, the top-level regression in the simulator with
its tests side by side, and a subset in Verilator), `elab` (the synthesis tool's check for latches, loops and
undriven or multiply driven nets), `coverage` (line and branch coverage in
Verilator), `formal` (the filter-bank proof at four antennas and two layers,
with a planted fault for each property) and `mutants` (the table of
deliberate test bugs in `dv/mutants/`, each applied to a copy of the RTL).
`make synth` synthesizes the full design and runs outside CI. Layout is not
set up yet.

## Measured results

The figures below were measured at the block's ports with the memory model
at a fixed 200-cycle latency returning in order, unless the table says
otherwise. Each names the make target that measured it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Use case 1 LLRs and group reports against the bit-true model | bit exact | bit exact, 5.9 M LLR bytes | `make use-case-1` |
| Use case 1 job cycles from the descriptor read | at most 230,000 | 186,227 | `make use-case-1` |
| Filter ready after the last estimate beat, Cholesky, every group | at most 1,000 | max 968, mean 930 | `make use-case-1` |
| RE latency, last sample beat to its last LLR byte, every RE | at most 64 | max 47, mean 45.3 | `make use-case-1` |
| RE latency with 2-byte records (M = 1, QPSK, group size 12) | at most 64 | max 47, mean 44.6 | `make test-top` |
| Cholesky interval and latency at M = 16 | interval 256 | interval 230, latency 485 | `make unit-chol` |
| Line and branch coverage of the RTL | 90% each | 99.1% lines, 97.9% branches | `make coverage` |
| Mutants (deliberate test bugs) killed | every one, at most two waived | 27 killed, 2 waived, 1 open, of 30 | `make mutants` |
| Bit-true SINR against the double path at 35 dB per-antenna SNR | within 0.2 dB | 0.24 to 0.52 dB | `make test-accuracy` |
| Whole-block synthesis slack at 2,083 ps | at least 0 | -248 ps (before the second attempt) | `make synth` |

## Known issues

Each line below is a feature not yet built, a missed target or a failing
check, with its reason. None of them fails `make ci`, and the failing checks
still run in it.

- Neumann inverse, matched filter, auto mode and the conditioning monitor are not built. Jobs that ask for them end with status UNSUPPORTED before any data moves.
- Downlink precoding and precoder normalization are not built. Downlink jobs end with status UNSUPPORTED.
- Abort, flush and deadline enforcement are not built. Their rules are fixed in the interface specification, section 10, the ABORT and FLUSH registers are not mapped, and deadlines are stored with each job but not counted.
- Timing is not met. The whole block missed 2,083 ps by 248 ps in `make synth`. After a second attempt the unit runs still miss on register paths by 49 to 210 ps (Matane-MIMO Synthesis Results, section 7), and the whole block was not synthesized again.
- Five arrays over 4,096 bits in the former and the Gram array are built from registers and must move behind the RAM wrapper before layout. Layout (make pnr) and the netlist equivalence check were not run.
- The bit-true SINR misses the double-precision path by up to 0.52 dB at 35 dB per-antenna SNR (N = 64, M = 16), against 0.2 dB. The former keeps about 13 bits in an intermediate of K. `make test-accuracy` prints this failure.
- Six of the eight filter-bank properties are proved only to a depth of 20 cycles. Their unbounded proofs time out after 30 minutes (`make formal-prove`, outside CI).
- The triangular stage of the former takes 272 cycles against its 250-cycle share of the filter-ready budget. The whole bound still holds.
- Use cases 3 and 4 (the accuracy sweep and downlink leakage and power) are not run, and throughput at group sizes 2, 4 and 6 is not measured.
- The write master uses one AXI ID, so reordered write responses are never exercised by the tests.
- Read master 1 sustains about 0.64 beat per cycle with its 128-beat reorder buffer. That covers the estimate load of 0.19 beat per cycle at N = 64.
- A write beat can wait more than 8 cycles in the write engine when AW is back-pressured or 64 bursts await their responses.
- Mutant 16 survives without a test or a finished proof. It changes the reset value of a register that is read only after it has been loaded, so it is believed equivalent, but its equivalence proof did not finish in 20 minutes. `make mutants` prints it as a known issue.
