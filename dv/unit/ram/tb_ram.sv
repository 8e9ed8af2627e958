// =============================================================================
// tb_ram.sv
// RAM wrapper unit testbench
// =============================================================================

module tb_ram;

  import ram_tb_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam realtime ClockPeriod = 2ns;
  localparam int unsigned CycleLimit = 40_000;

`ifdef MTN_RAM_MACROS
  localparam bit Macros = 1'b1;
`else
  localparam bit Macros = 1'b0;
`endif

  // Shapes of the design's RAMs, then edge shapes. tiles is the number of
  // 64x64 register files expected under MTN_RAM_MACROS, and 0 where the RAM
  // stays in registers.
  localparam int unsigned Shapes = 21;

  typedef struct packed {
    int unsigned width;
    int unsigned depth;
    int unsigned tiles;
  } shape_t;

  // verilog_format: off
  localparam shape_t ShapeTable[Shapes] = '{
      // H buffer, reorder buffers, write stage
      '{ 512, 384, 48},
      '{ 512, 256, 32},
      '{ 512, 128, 16},
      '{ 576,  64,  9},
      // Gram queue, monitor, Neumann queue, G store, Neumann A rows
      '{1212,  64, 19},
      '{ 636,  32, 10},
      '{1228,  32, 20},
      '{ 584,  64, 10},
      '{ 576,  32,  9},
      // Part columns, several rows, shallow and odd depths
      '{  72, 384, 12},
      '{ 128, 256,  8},
      '{ 200, 128,  8},
      '{ 100,  48,  2},
      '{  72, 192,  6},
      '{  65,  64,  2},
      '{  64, 448,  7},
      // Too small to map
      '{ 100,  32,  0},
      '{  64,  64,  0},
      '{  32, 128,  0},
      // Deeper than a tile but not a whole number of rows
      '{ 100,  96,  0},
      '{ 100, 100,  0}
  };
  // verilog_format: on

  function automatic int unsigned expected_tiles();
    int unsigned total = 0;
    for (int shape = 0; shape < Shapes; shape++) begin
      total += Macros ? ShapeTable[shape].tiles : 0;
    end
    return total;
  endfunction

  // ===========================================================================
  // Clock, reset and checkers
  // ===========================================================================

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  int unsigned              seed;
  logic        [Shapes-1:0] done;
  int unsigned              errors       [Shapes];
  int unsigned              reads        [Shapes];

  always #(ClockPeriod / 2) clk = ~clk;

  for (genvar shape = 0; shape < Shapes; shape++) begin : g_shape
    ram_check #(
        .Width(ShapeTable[shape].width),
        .Depth(ShapeTable[shape].depth),
        .Index(shape),
        .Tiles(Macros ? ShapeTable[shape].tiles : 0)
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .seed_i  (seed),
        .done_o  (done[shape]),
        .errors_o(errors[shape]),
        .reads_o (reads[shape])
    );
  end

`ifdef MTN_RAM_MACROS
  bind fakeregfile_64x64 ram_tile_probe u_probe (
      .clk_i     (wclk),
      .write_en_i(wen_in),
      .read_en_i (ren_in)
  );
`endif

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int unsigned total_errors;
    int unsigned total_reads;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (Macros) begin
      $display("tb_ram: seed %0d, RAMs over 4,096 bits built from register files", seed);
    end else begin
      $display("tb_ram: seed %0d, every RAM built from registers", seed);
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);

    total_errors = 0;
    total_reads  = 0;
    for (int shape = 0; shape < Shapes; shape++) begin
      total_errors += errors[shape];
      total_reads += reads[shape];
    end

    $display("tb_ram: %0d tiles built, %0d written, %0d read, %0d expected", tiles_built,
             tiles_written, tiles_read, expected_tiles());
    if (tiles_built != expected_tiles() || tiles_written != expected_tiles() ||
        tiles_read != expected_tiles()) begin
      total_errors++;
      $error("tb_ram: tile count differs from the shapes");
    end

    $display("tb_ram: %0d reads checked over %0d RAMs", total_reads, Shapes);
    if (total_errors != 0) begin
      $fatal(1, "tb_ram: FAIL with %0d errors", total_errors);
    end
    $display("tb_ram: PASS");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $fatal(1, "tb_ram: FAIL, %0d cycles without every RAM done", CycleLimit);
  end

endmodule
