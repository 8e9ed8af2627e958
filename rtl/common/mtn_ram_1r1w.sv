// =============================================================================
// mtn_ram_1r1w.sv
// One-write one-read RAM wrapper with macro mapping
// =============================================================================

`include "mtn_assert.svh"

module mtn_ram_1r1w #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 128,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 write_en_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    input  logic                 read_en_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o
);

  localparam int unsigned Bits = Width * Depth;
  // Every tile is the 64x64 register file. The 128-word file of the kit has
  // its M4 power bars within 48 nm of its signal pins, which the router
  // cannot reach without spacing faults, so deeper RAMs take rows of 64.
  localparam int unsigned TileWidth = 64;
  localparam int unsigned TileDepth = 64;
  localparam int unsigned TileCols = (Width + TileWidth - 1) / TileWidth;
  localparam int unsigned TileRows = (Depth + TileDepth - 1) / TileDepth;
  localparam int unsigned TileAddr = $clog2(TileDepth);
  localparam int unsigned RowSel = (TileRows > 1) ? $clog2(TileRows) : 1;

`ifdef MTN_RAM_MACROS
  // A RAM shallower than a macro takes the low words of one row of tiles
  localparam bit UseMacros = (Bits > 4096) && ((Depth % 64 == 0) || (Depth < 64));
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flops

    logic [Width-1:0] storage_q[Depth];

    always_ff @(posedge clk_i) begin
      if (write_en_i) begin
        storage_q[write_addr_i] <= write_data_i;
      end
      // Depths that are not a power of two leave addresses past the end,
      // which read as zero rather than as an undefined value
      if (read_en_i) begin
        read_data_o <= (32'(read_addr_i) < Depth) ? storage_q[read_addr_i] : '0;
      end
    end

  end else begin : g_macros

    logic [TileCols*TileWidth-1:0] write_wide;
    logic [TileCols*TileWidth-1:0] read_wide       [TileRows];
    logic [            RowSel-1:0] read_row_q;
    logic [          TileAddr-1:0] write_tile_addr;
    logic [          TileAddr-1:0] read_tile_addr;

    assign write_tile_addr = TileAddr'(write_addr_i);
    assign read_tile_addr  = TileAddr'(read_addr_i);

    assign write_wide      = {{(TileCols * TileWidth - Width) {1'b0}}, write_data_i};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (read_en_i) begin
        read_row_q <= (TileRows > 1) ? RowSel'(read_addr_i >> TileAddr) : '0;
      end
    end

    for (genvar row = 0; row < TileRows; row++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = write_en_i &&
                         ((TileRows == 1) || (RowSel'(write_addr_i >> TileAddr) == RowSel'(row)));
      assign row_read  = read_en_i &&
                         ((TileRows == 1) || (RowSel'(read_addr_i >> TileAddr) == RowSel'(row)));

      for (genvar col = 0; col < TileCols; col++) begin : g_col
        fakeregfile_64x64 u_tile (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (row_read),
            .raddr_in (read_tile_addr),
            .rdata_out(read_wide[row][col*TileWidth+:TileWidth]),
            .wen_in   (row_write),
            .waddr_in (write_tile_addr),
            .wdata_in (write_wide[col*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end
    end

    assign read_data_o = (32'(read_row_q) < TileRows) ? read_wide[read_row_q][Width-1:0] : '0;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The register file gives no defined word for a read of the word written in
  // the same cycle, and read_data_o is valid only in the cycle after read_en_i.
  // The second rule cannot be checked here, and the flop path is stronger.
  `MTN_ASSERT(ram_write_in_range, write_en_i |-> (32'(write_addr_i) < Depth))
  `MTN_ASSERT(ram_read_in_range, read_en_i |-> (32'(read_addr_i) < Depth))
  `MTN_ASSERT(ram_no_collision, (write_en_i && read_en_i) |-> (write_addr_i != read_addr_i))
  `MTN_ASSERT_KNOWN(ram_write_en_known, write_en_i)
  `MTN_ASSERT_KNOWN(ram_read_en_known, read_en_i)

endmodule
