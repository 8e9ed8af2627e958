// =============================================================================
// mtn_cov_rbuf.sv
// Kept covariance of one span and lane window fills
// =============================================================================

`include "mtn_assert.svh"

module mtn_cov_rbuf
  import mtn_pkg::*;
  import mtn_cov_pkg::*;
#(
    parameter  int unsigned MaxN  = MaxAntennas,
    localparam int unsigned Banks = MaxN / Lanes
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             clear_i,
    input  logic                             accept_i,
    input  logic        [    CountWidth-1:0] count_i,
    input  logic                             cov_valid_i,
    input  cov_beat_t                        cov_i,
    output logic                             cov_ready_o,
    output logic                             full_o,
    output logic        [      SeqWidth-1:0] span_o,
    output logic signed [   SampleWidth-1:0] diag_max_o,
    output logic signed [ ExponentWidth-1:0] span_exp_o,
    input  logic                             release_i,
    input  logic                             fill_start_i,
    input  logic        [LinvChunkWidth-1:0] fill_chunk_i,
    output logic                             fill_busy_o,
    output logic        [          MaxN-1:0] win_write_o,
    output beat16_t     [         Banks-1:0] win_data_o
);

  localparam int unsigned BankAddrWidth = $clog2(Lanes * Banks);
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  // ===========================================================================
  // Beat position
  // ===========================================================================

  logic                             take;
  logic                             full_q;
  logic        [     StepWidth-1:0] row_q;
  logic        [LinvChunkWidth-1:0] chunk_q;
  logic        [ BankAddrWidth-1:0] addr_q;
  logic        [LinvChunkWidth-1:0] row_chunks;
  logic        [     StepWidth-1:0] last_row;
  logic                             row_end;
  logic                             span_end;
  logic        [LinvChunkWidth-1:0] bank;
  logic signed [   SampleWidth-1:0] diag_word;
  logic signed [   SampleWidth-1:0] diag_max_q;
  logic signed [ ExponentWidth-1:0] span_exp_q;
  logic        [      SeqWidth-1:0] span_q;
  logic                             started_q;

  assign take        = cov_valid_i && cov_ready_o;
  assign cov_ready_o = accept_i && !full_q;
  assign row_chunks  = LinvChunkWidth'(row_q >> WindowWidth);
  assign last_row    = StepWidth'(count_i - 1'b1);
  assign row_end     = (chunk_q == row_chunks);
  assign span_end    = row_end && (row_q == last_row);
  assign bank        = LinvChunkWidth'(row_q >> WindowWidth);
  assign diag_word   = cov_i.data[row_q[WindowWidth-1:0]].i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q     <= 1'b0;
      started_q  <= 1'b0;
      row_q      <= '0;
      chunk_q    <= '0;
      addr_q     <= '0;
      span_q     <= '0;
      diag_max_q <= SampleMin;
      span_exp_q <= '0;
    end else if (clear_i) begin
      full_q     <= 1'b0;
      started_q  <= 1'b0;
      row_q      <= '0;
      chunk_q    <= '0;
      addr_q     <= '0;
      span_q     <= '0;
      diag_max_q <= SampleMin;
      span_exp_q <= '0;
    end else if (release_i) begin
      full_q     <= 1'b0;
      started_q  <= 1'b0;
      diag_max_q <= SampleMin;
    end else if (take) begin
      started_q <= 1'b1;
      if (!started_q) begin
        span_q     <= cov_i.span;
        span_exp_q <= cov_i.data[Lanes-1].i[ExponentWidth-1:0];
      end
      if (row_end && (diag_word > diag_max_q)) begin
        diag_max_q <= diag_word;

      end
      if (span_end) begin
        full_q  <= 1'b1;
        row_q   <= '0;
        chunk_q <= '0;
        addr_q  <= '0;
      end else if (row_end) begin
        row_q   <= row_q + 1'b1;
        chunk_q <= '0;
        addr_q  <= ((row_q[WindowWidth-1:0] == '1) ? '0 : addr_q + 1'b1);
      end else begin
        chunk_q <= chunk_q + 1'b1;
        addr_q  <= addr_q + 1'b1;
      end
    end
  end

  assign full_o     = full_q;
  assign span_o     = span_q;
  assign diag_max_o = diag_max_q;
  assign span_exp_o = span_exp_q;

  // ===========================================================================
  // Fill sequence
  // ===========================================================================

  // Every bank reads the same row of its own lane group in the same cycle
  logic                      fill_q;
  logic                      fill_data_q;
  logic [   WindowWidth-1:0] fill_row_q;
  logic [   WindowWidth-1:0] fill_data_row_q;
  logic [LinvChunkWidth-1:0] fill_chunk_q;
  logic [    CountWidth-1:0] fill_banks;

  assign fill_banks = count_i >> WindowWidth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q          <= 1'b0;
      fill_data_q     <= 1'b0;
      fill_row_q      <= '0;
      fill_data_row_q <= '0;
      fill_chunk_q    <= '0;
    end else if (clear_i) begin
      fill_q          <= 1'b0;
      fill_data_q     <= 1'b0;
      fill_row_q      <= '0;
      fill_data_row_q <= '0;
      fill_chunk_q    <= '0;
    end else begin
      if (fill_start_i) begin
        fill_q       <= 1'b1;
        fill_row_q   <= '0;
        fill_chunk_q <= fill_chunk_i;
      end else if (fill_q) begin
        fill_row_q <= fill_row_q + 1'b1;
        if (fill_row_q == '1) begin
          fill_q <= 1'b0;
        end
      end
      fill_data_q     <= fill_q;
      fill_data_row_q <= fill_row_q;
    end
  end

  assign fill_busy_o = fill_q || fill_data_q;

  // ===========================================================================
  // Banks
  // ===========================================================================

  for (genvar g = 0; g < Banks; g++) begin : g_bank
    localparam int unsigned Depth = Lanes * (g + 1);
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic                 write;
    logic                 read;
    logic [AddrWidth-1:0] read_addr;
    logic                 used;

    assign used      = (LinvChunkWidth'(g) >= fill_chunk_q) && (CountWidth'(g) < fill_banks);
    assign write     = take && (bank == LinvChunkWidth'(g));
    assign read      = fill_q && used;
    assign read_addr = AddrWidth'(fill_row_q) * AddrWidth'(g + 1) + AddrWidth'(fill_chunk_q);

    mtn_ram_1r1w #(
        .Width($bits(beat16_t)),
        .Depth(Depth)
    ) u_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .write_en_i  (write),
        .write_addr_i(AddrWidth'(addr_q)),
        .write_data_i(cov_i.data),
        .read_en_i   (read),
        .read_addr_i (read_addr),
        .read_data_o (win_data_o[g])
    );

    for (genvar r = 0; r < Lanes; r++) begin : g_strobe
      assign win_write_o[g*Lanes+r] = fill_data_q && used && (fill_data_row_q == WindowWidth'(r));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT_KNOWN(rbuf_ready_known, cov_ready_o)
  `MTN_ASSERT(rbuf_last_matches, take |-> (cov_i.last == span_end))
  `MTN_ASSERT(rbuf_one_span, (take && started_q) |-> (cov_i.span == span_q))
  `MTN_ASSERT(rbuf_count_fits, accept_i |-> ((count_i <= CountWidth'(MaxN)) && (count_i != '0)))
  `MTN_ASSERT(rbuf_no_fill_while_loading, fill_start_i |-> full_q)
  `MTN_ASSERT(rbuf_release_full, release_i |-> full_q)
  `MTN_ASSERT(rbuf_fill_idle, fill_start_i |-> !fill_q)
  `MTN_ASSERT_HANDSHAKE(rbuf_in, cov_valid_i, cov_ready_o || clear_i, cov_i)

endmodule
