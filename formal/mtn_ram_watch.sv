// =============================================================================
// mtn_ram_watch.sv
// Staging RAM model keeping one watched word
// =============================================================================

// Replaces mtn_ram_1r1w in the write-engine proof. Only the word at the
// watched address is stored, every other read returns a free value, so the
// model allows more behaviour than the RAM and a pass carries over to it.
module mtn_ram_1r1w #(
  parameter  int unsigned Width     = 64,
  parameter  int unsigned Depth     = 128,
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

  // free_addr and free_data are left undriven and made free by the proof
  // script. The watched address is taken from free_addr in the first cycle
  // and held, and the harness reads it to choose its watched beat.
  logic                 started_q = 1'b0;
  logic [AddrWidth-1:0] free_addr;
  logic [    Width-1:0] free_data;
  logic [AddrWidth-1:0] watch_addr_q;
  logic [    Width-1:0] word_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      watch_addr_q <= free_addr;
    end
    if (write_en_i && write_addr_i == watch_addr_q) begin
      word_q <= write_data_i;
    end
    if (read_en_i) begin
      read_data_o <= (read_addr_i == watch_addr_q) ? word_q : free_data;
    end
  end

  logic unused_reset;
  assign unused_reset = rst_ni;

endmodule
