// =============================================================================
// mtn_g_store.sv
// Gram G rows held in arrival order
// =============================================================================

`include "mtn_assert.svh"

module mtn_g_store
  import mtn_pkg::*;
  import mtn_former_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned MaxM = MaxLayers
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic                               g_valid_i,
    input  gram_row_t                          g_i,
    output logic                               g_ready_o,
    input  logic                               pop_i,
    output cplx18_t     [            MaxM-1:0] pop_row_o,
    output logic signed [   ExponentWidth-1:0] pop_exponent_o,
    output logic        [GStoreCountWidth-1:0] count_o
);

  localparam int unsigned AddrWidth = $clog2(GStoreDepth);
  localparam int unsigned EntryWidth = (MaxM * $bits(cplx18_t)) + ExponentWidth;

  logic [       AddrWidth-1:0] write_ptr_q;
  logic [       AddrWidth-1:0] read_ptr_q;
  logic [GStoreCountWidth-1:0] count_q;
  logic                        push;
  logic [      EntryWidth-1:0] write_entry;
  logic [      EntryWidth-1:0] read_entry;

  assign g_ready_o   = (count_q != GStoreCountWidth'(GStoreDepth));
  assign push        = g_valid_i && g_ready_o;
  assign write_entry = {g_i.g_exponent, g_i.g[MaxM-1:0]};
  assign count_o     = count_q;

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + GStoreCountWidth'(push) - GStoreCountWidth'(pop_i);
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  mtn_ram_1r1w #(
      .Width(EntryWidth),
      .Depth(GStoreDepth)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (push),
      .write_addr_i(write_ptr_q),
      .write_data_i(write_entry),
      .read_en_i   (pop_i),
      .read_addr_i (read_ptr_q),
      .read_data_o (read_entry)
  );

  assign pop_row_o      = read_entry[(MaxM*$bits(cplx18_t))-1:0];
  assign pop_exponent_o = read_entry[EntryWidth-1-:ExponentWidth];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(g_store_pop_nonempty, pop_i |-> (count_q != '0))
  `MTN_ASSERT(g_store_count_range, count_q <= GStoreCountWidth'(GStoreDepth))
  `MTN_ASSERT_KNOWN(g_store_known_valid, g_valid_i)
  `MTN_COVER(g_store_full, !g_ready_o && g_valid_i)

endmodule
