// =============================================================================
// ram_tb_pkg.sv
// Tile counts shared by the RAM testbench probes
// =============================================================================

package ram_tb_pkg;

  int unsigned tiles_built = 0;
  int unsigned tiles_written = 0;
  int unsigned tiles_read = 0;

endpackage
