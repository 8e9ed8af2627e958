===========================
Matane-MIMO Verification
===========================

1. Testbench
============

The top-level testbench drives the block only through its ports. An APB
master writes templates and pushes jobs, an AXI slave memory serves both read
masters and the write master from the reference model's memory image, and a
tracker watches every port handshake. A scoreboard checks each completion
record as software pops it, then runs the bit-true C model over the job and
compares every LLR and report byte with the image. The testbench is plain
SystemVerilog with classes and tasks and runs in Verilator and in the team's
simulator from one file list (dv/tb/tb.f, which includes rtl/mtn_mimo.f).

The components are listed below.

.. table:: Testbench components

   ==================== ==========================================================
   File                 Role
   ==================== ==========================================================
   tb_top.sv            clock, resets, block, components, watchdog, test dispatch
   mtn_apb_bfm.sv       APB4 master: read, write, expected PSLVERR
   mtn_axi_mem.sv       AXI4 slave for rd0, rd1 and wr over the memory image
   mtn_axi_rd_port.sv   one read port of the memory
   mtn_tracker.sv       traffic counts and latency measurements at the ports
   mtn_tb_pkg.sv        model imports, register map, shared run state
   mtn_job.sv           template, descriptor, memory layout and scenario of a job
   mtn_scoreboard.sv    completion records, reports and model comparison
   mtn_test_lib.svh     job helpers (template load, push, collect)
   mtn_tests.svh        the tests
   ==================== ==========================================================

A test is chosen with ``+TEST=name`` and its random choices with
``+SEED=n``. Stimulus that is drawn in SystemVerilog (geometry, layout,
memory timing) comes from a small generator of the testbench's own, so a
seed gives the same case in every simulator. Channels, symbols and noise are
drawn by the model from the job's seed. Every run that reaches the end of its
test prints one line that starts with ``PASS:`` or ``FAIL:``, and a failing
run ends with ``$fatal`` and a non-zero exit.

2. Memory Model
===============

The memory model runs in one of two modes. The fixed mode returns the first
beat of every read burst exactly 200 cycles after its address handshake and
every write response 200 cycles after the last beat of its burst. It serves
bursts in order and never deasserts a ready. It is the mode of every figure
in section 4. The random mode draws a latency per burst from 20 cycles up to
a bound of 100 to 500 cycles, returns bursts of different IDs in any order
with read data interleaved between them, and keeps bursts of one ID in order.
It also drops every ready and every response valid at random, with a duty of
40% to 95%. The random test draws the bound and the duty from its seed.
Error responses (SLVERR) are injected on every burst that touches a chosen
address range.

The model checks the following rules on every burst, and any violation fails
the test:

* AxLEN is at most 15, AxSIZE is 64 bytes and AxBURST is INCR;
* the address is beat aligned and the burst does not cross a 4 KB boundary;
* WLAST is set on the last beat of its burst and on no other;
* strobes are known, and every strobed byte carries known data;
* a valid that is not taken keeps its payload until the ready.

Write data may arrive ahead of its address. Data reaches the image through
the model's beat functions, so each byte written is counted.

3. Checks on Every Test
=======================

Each test runs the checks below on every job it pushes.

.. table:: Checks on every job

   ======================== =================================================
   Check                    How it is made
   ======================== =================================================
   Bit-exact outputs        the model compares every LLR and report byte of
                            each OK job with the image
   Written exactly once     the model finds every requested byte written
                            once, and the testbench accounts for the bytes of
                            other jobs written since the counts were cleared
   Nothing written on error a job refused by its descriptor, its mode or a
                            descriptor read error has no byte of its records
                            or reports written
   Completion record        tag known, status as the model expects, groups,
                            retries, failures and flags 0 to 2 as the model
                            predicts, deadline flag clear
   Pivots positive or       per group report, the retries add up to the
   flagged                  record, the failed groups add up to the record,
                            and every LLR of a failed group is zero
   Deadline                 the cycle at which the record is seen, less the
                            cycle of the push, is at most the pushed deadline
   Watchdog                 the test fails when it runs past its own cycle
                            budget
   Ports in reset           pready, every AXI valid and every AXI ready are
                            low while rst_ni is low
   APB timing               every access completes without a wait state
   ======================== =================================================

A group without the failed flag has been factorized with positive pivots in
the model, and the bit-exact comparison then shows that the block agrees.
The deadline check uses the poll of COMPLETION_COUNT, which sees a record up
to about 20 cycles late, so it can only err on the strict side.

4. Measurements
===============

Measurements are taken at the ports with the memory in the fixed mode and
are printed as ``MEASURE name value limit PASS|FAIL``. Each measurement and
its limit are listed below.

.. table:: Measurements

   ================== ======================================= ======= =========
   Name               From, to                                Limit   Test
   ================== ======================================= ======= =========
   job_cycles         descriptor AR handshake on rd1, rising  230,000 use_case_1
                      edge of irq_o (JOB_DONE enabled)
   filter_ready_max   last estimate beat of the group on rd1, 1,000   use_case_1
   and _mean          the group's filter commit
   re_latency_max     last sample beat of the RE on rd0, the  64      use_case_1,
   and _mean          W handshake of the beat carrying the            m1_qpsk_s12
                      last byte of its LLR record
   ================== ======================================= ======= =========

Read beats are mapped back to addresses through the outstanding bursts of
their ID, and write beats through the write bursts in the order in which
their addresses were accepted on AW. The RE and
group of an address follow from the descriptor layout of the interface
specification. The filter commit is the only internal signal that the
testbench reads (commit_valid_i of the filter application, named once in
tb_top.sv). Commits are counted in group order.

5. Tests
========

The tests are listed below. All except use_case_1 form the default
regression, with random on the fixed seeds 1 to 8.

.. table:: Tests

   ================= ==================================================== =========================================
   Test              Stimulus                                             Checks beyond section 3
   ================= ==================================================== =========================================
   smoke             N 16, M 2, S 6, QPSK, T 2, K 24, Cholesky            job cycles printed
   use_case_1        N 64, M 16, 256-QAM, S 6, T 14, K 3,276, fixed       the three measurements of section 4
                     memory
   random            three jobs queued back to back, N, M, S, per-layer   none
                     modulation, T 1 to 3, first subcarrier, K up to 3S
                     with a short last group, skewed bases and padded
                     strides, reports on or off, random memory
   es_half           Es 0.5, noiseless, N 16, M 4, 64-QAM                 no LLR sign error against the symbols
   m1_qpsk_s12       N 64, M 1, QPSK, S 12, fixed memory                  RE latency with 2-byte records
   collinear         layers 0 and 1 share a channel, SNR 60 dB            at least one retry or failed group
   zero_column       channel of layer 1 all zero                          erased flag, mask bit 1 in every report,
                                                                          every LLR of layer 1 zero
   saturate_256qam   strong noiseless channel, 256-QAM                    a quarter or more of the LLRs at +-127
   template_commit   template 0 rewritten and committed, and then staged  each queued job runs with its pushed
                     without commit, while jobs that use it are queued    snapshot, staging reads back, live copy
                                                                          and COMMIT not readable
   queue_full        16 jobs behind a running one, then 17 unread         17th push refused with PUSH_REFUSED and
                     records and 15 more pushes                           QUEUED unchanged, push refused at 32
                                                                          reservations, accepted after one pop
   desc_errors       each descriptor check failing alone, downlink,       DESC_ERROR, UNSUPPORTED or BUS_ERROR,
                     Neumann, read error on the descriptor                no sample, estimate or write burst, IRQ
                                                                          bit, counters, then a good job
   bus_errors        SLVERR on one sample beat, then on one LLR write     BUS_ERROR, READ_ERROR or WRITE_ERROR,
                                                                          ERROR_COUNT, then a good job
   reset_mid_traffic reset of block and memory while LLRs are written;    reset values, fresh job passes, no open
                     QUIESCE with a job queued, then reset of the block   burst at QUIESCED, queued job not
                     alone                                                started
   apb_after_reset   APB access in the first cycle after each of three    read, write and refused access served
                     resets                                               normally
   random_init       smoke from a random initial state                    as smoke
   ================= ==================================================== =========================================

The random start of random_init comes from the run options (section 6). The
release runs uplink Cholesky jobs only, so desc_errors expects UNSUPPORTED
for a downlink job and a Neumann job.

6. Running
==========

The model is compiled as C and linked into the testbench. From the
repository root, Verilator builds one binary for every test:

.. code-block:: sh

   mkdir -p build/tb/model && (cd build/tb/model && \
     for f in ../../../dv/model/*.c; do gcc -O2 -c -I../../../dv/model "$f"; done && \
     ar rcs libmtn_model.a *.o)
   verilator --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
     --x-initial unique --top-module tb_top \
     -f dv/tb/tb.f "$PWD/build/tb/model/libmtn_model.a" -LDFLAGS -lm \
     --Mdir build/tb/obj -j 2 -o tb
   build/tb/obj/tb +TEST=smoke +SEED=1

random_init adds ``+verilator+rand+reset+2``. The library path is absolute
because the link runs in the object folder. The commands of the team's
simulator are kept in tools/. A run is judged by its exit code, because an
assertion of the block can stop it before its verdict line.
