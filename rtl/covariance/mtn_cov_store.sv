// =============================================================================
// mtn_cov_store.sv
// Working store of L and L^-1 with the broadcast entry
// =============================================================================

`include "mtn_assert.svh"

module mtn_cov_store
  import mtn_pkg::*;
  import mtn_cov_pkg::*;
#(
    parameter  int unsigned MaxN      = MaxAntennas,
    localparam int unsigned Depth     = MaxN / 2,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        read_even_i,
    input  logic                        read_odd_i,
    input  logic        [AddrWidth-1:0] read_addr_i,
    input  logic                        write_i,
    input  logic        [StepWidth-1:0] write_word_i,
    input  cplx_wide_t  [     MaxN-1:0] write_data_i,
    input  logic                        bcast_i,
    input  logic        [StepWidth-1:0] bcast_step_i,
    input  logic                        bcast_term0_i,
    input  logic                        bcast_term1_i,
    output cplx_wide_t  [     MaxN-1:0] even_o,
    output cplx_wide_t  [     MaxN-1:0] odd_o,
    output cplx_bcast_t                 bcast0_o,
    output cplx_bcast_t                 bcast1_o
);

  localparam int unsigned LaneWidth = $clog2(MaxN);

  // Word k of lane i holds L_ik for k < i and L^-1 at row k, column i for
  // k >= i. Even words are in one bank, odd words in the other, so that
  // every lane reads two words per cycle.
  logic [AddrWidth-1:0] write_addr;

  assign write_addr = AddrWidth'(write_word_i >> 1);

  mtn_ram_1r1w #(
      .Width($bits(cplx_wide_t) * MaxN),
      .Depth(Depth)
  ) u_even (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (write_i && !write_word_i[0]),
      .write_addr_i(write_addr),
      .write_data_i(write_data_i),
      .read_en_i   (read_even_i),
      .read_addr_i (read_addr_i),
      .read_data_o (even_o)
  );

  mtn_ram_1r1w #(
      .Width($bits(cplx_wide_t) * MaxN),
      .Depth(Depth)
  ) u_odd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (write_i && write_word_i[0]),
      .write_addr_i(write_addr),
      .write_data_i(write_data_i),
      .read_en_i   (read_odd_i),
      .read_addr_i (read_addr_i),
      .read_data_o (odd_o)
  );

  // The broadcast entry L_ck is lane c's own entry of the same word, an
  // entry of L that fits 18 bits
  cplx_wide_t  bcast0_word;
  cplx_wide_t  bcast1_word;
  cplx_bcast_t bcast0_q;
  cplx_bcast_t bcast1_q;

  assign bcast0_word = even_o[LaneWidth'(bcast_step_i)];
  assign bcast1_word = odd_o[LaneWidth'(bcast_step_i)];

  always_ff @(posedge clk_i) begin
    if (bcast_i) begin
      bcast0_q.i <= bcast_term0_i ? BcastWidth'(bcast0_word.i) : '0;
      bcast0_q.q <= bcast_term0_i ? BcastWidth'(bcast0_word.q) : '0;
      bcast1_q.i <= bcast_term1_i ? BcastWidth'(bcast1_word.i) : '0;
      bcast1_q.q <= bcast_term1_i ? BcastWidth'(bcast1_word.q) : '0;
    end
  end

  assign bcast0_o = bcast0_q;
  assign bcast1_o = bcast1_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(store_step_fits, bcast_i |-> (32'(bcast_step_i) < MaxN))
  `MTN_ASSERT(store_write_fits, write_i |-> (32'(write_word_i) < MaxN))
  `MTN_ASSERT_KNOWN(store_write_known, write_i)
  `MTN_ASSERT(
      store_bcast0_narrow,
      (bcast_i && bcast_term0_i) |-> ((bcast0_word.i == WideWidth'(BcastWidth'(bcast0_word.i))) && (bcast0_word.q == WideWidth'(BcastWidth'(bcast0_word.q)))))
  `MTN_ASSERT(
      store_bcast1_narrow,
      (bcast_i && bcast_term1_i) |-> ((bcast1_word.i == WideWidth'(BcastWidth'(bcast1_word.i))) && (bcast1_word.q == WideWidth'(BcastWidth'(bcast1_word.q)))))

endmodule
