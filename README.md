# Matane-MIMO

Matane-MIMO is a massive-MIMO uplink detector for 64T64R cells, written in
SystemVerilog for one 480 MHz clock on ASAP7. It reads channel estimates and
samples from shared memory over two 512-bit AXI4 read masters, forms an MMSE
filter per subcarrier group with an exact Cholesky inverse, applies it to
every resource element and writes 8-bit max-log LLRs over a 512-bit AXI4
write master. Software drives it through an APB4 register file.

## Block diagram

```
            APB4                                                irq
             |                                                   ^
     +-------v--------+      +----------------+                  |
     |   registers    |<---->|   scheduler    |------------------+
     +----------------+      +-------+--------+
                                     | job context, descriptor fetch
   AXI rd1  +------------------------v-------------------------------+
  ---------->  DMA  read engines, reorder buffers, walkers, writer   |---> AXI wr
   AXI rd0  +----+------------------------------+---------------^----+
  ---------->    | estimates                    | samples       | LLR beats, reports
                 v                              v               |
           +-----------+   A    +----------+  L, 1/Ljj  +-------+-----+
           |   Gram    |------->| Cholesky |----------->|   former    |
           | 136 PEs   |   G    +----------+            | L^-1, X, K, |
           |           |------------------------------->| W = Es X H^H|
           +-----+-----+                                +--+-------+--+
                 | H slots                   coefficients  |       | K, w_norm
           +-----v-----+                                   |       v
           |  H buffer |---------------------------------->|  +----------+
           +-----------+                          +--------v--+  SINR,   |
                                    samples ----->|   apply   |  demapper|
                                                  | 3 banks,  |->+ packer |
                                                  | 256 MACs  |  +----------+
                                                  +-----------+
```

## Features

- N of 16, 32 or 64 antennas and M of 1 to 16 layers per job, group size 2 to
  12, up to 3,276 subcarriers by 14 symbols, QPSK to 256-QAM per layer.
- Gram array of 136 complex PEs, one channel-estimate row per cycle, with
  block-floating-point normalization.
- Cholesky array with LUT-seeded square-root and inverse-square-root units,
  one Newton step, and retry with diagonal loading on pivot underflow.
- Filter former with a 64-MAC triangular stage and a 128-MAC product stage.
- Filter application with three filter banks and 256 complex MACs, one RE
  every N/16 cycles.
- Post-equalization SINR of the applied filter, bias removal and 8-bit
  saturated max-log LLRs, packed into byte-exact records.
- Eight staged job templates, a 16-entry job queue, a 32-entry completion
  FIFO with reservation at push, quiesce and drain.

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

It runs `lint` (Verilator and slang over the shipped builds), `test` (the
reference model's self-tests, every unit testbench in Verilator and the
simulator, the top-level regression in the simulator and a subset in
Verilator) and `elab` (the synthesis tool's check for latches, loops and
undriven or multiply driven nets). `make synth` synthesizes the full design
and runs outside CI.

## Measured results

MEASURED_RESULTS

## Known issues

KNOWN_ISSUES
