// =============================================================================
// ram_tile_probe.sv
// Counts register-file tiles and their first accesses
// =============================================================================

module ram_tile_probe (
    input logic clk_i,
    input logic write_en_i,
    input logic read_en_i
);

  import ram_tb_pkg::*;

  bit written = 1'b0;
  bit read = 1'b0;

  initial begin
    tiles_built++;
  end

  always @(posedge clk_i) begin
    if (write_en_i === 1'b1 && !written) begin
      written = 1'b1;
      tiles_written++;
    end
    if (read_en_i === 1'b1 && !read) begin
      read = 1'b1;
      tiles_read++;
    end
  end

endmodule
