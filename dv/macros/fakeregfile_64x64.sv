// =============================================================================
// fakeregfile_64x64.sv
// Simulation model of the 64x64 register-file macro
// =============================================================================

module fakeregfile_64x64 (
  input  logic        rclk,
  input  logic        wclk,
  input  logic        ren_in,
  input  logic [5:0]  raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wen_in,
  input  logic [5:0]  waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  logic [63:0] storage [64];
  logic        collision;

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      storage[waddr_in] <= (storage[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The kit's views state neither a hold of the output nor the result of a
  // read of the word being written, so both read as X. The collision test
  // takes wclk and rclk as one clock, as the RAM wrapper ties them.
  assign collision = (wen_in !== 1'b0) && ((waddr_in == raddr_in) !== 1'b0);

  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b1) begin
      rdata_out <= 'x;
    end else if (collision) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= storage[raddr_in];
    end
  end

endmodule
