// =============================================================================
// mtn_hbuf.sv
// Six-slot channel estimate buffer
// =============================================================================

`include "mtn_assert.svh"

module mtn_hbuf
  import mtn_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            write_en_i,
    input  logic    [       HSlotWidth-1:0] write_slot_i,
    input  logic    [AntennaIndexWidth-1:0] write_row_i,
    input  beat16_t                         write_data_i,
    input  logic                            read_en_i,
    input  logic    [       HSlotWidth-1:0] read_slot_i,
    input  logic    [AntennaIndexWidth-1:0] read_row_i,
    output beat16_t                         read_data_o
);

  localparam int unsigned Depth = HSlots * MaxAntennas;
  localparam int unsigned AddrWidth = $clog2(Depth);

  logic [AddrWidth-1:0] write_addr;
  logic [AddrWidth-1:0] read_addr;

  // Slot times 64 is a shift, so the address is a concatenation
  assign write_addr = {write_slot_i, write_row_i};
  assign read_addr  = {read_slot_i, read_row_i};

  mtn_ram_1r1w #(
      .Width($bits(beat16_t)),
      .Depth(Depth)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (write_en_i),
      .write_addr_i(write_addr),
      .write_data_i(write_data_i),
      .read_en_i   (read_en_i),
      .read_addr_i (read_addr),
      .read_data_o (read_data_o)
  );

  `MTN_ASSERT(hbuf_write_slot_range, write_en_i |-> (write_slot_i < HSlotWidth'(HSlots)))
  `MTN_ASSERT(hbuf_read_slot_range, read_en_i |-> (read_slot_i < HSlotWidth'(HSlots)))
  `MTN_ASSERT_KNOWN(hbuf_write_en_known, write_en_i)
  `MTN_ASSERT_KNOWN(hbuf_read_en_known, read_en_i)

endmodule
