// =============================================================================
// mtn_whiten_operands.sv
// Kept L^-1 rows and operand select of the cells
// =============================================================================

`include "mtn_assert.svh"

module mtn_whiten_operands
  import mtn_pkg::*;
  import mtn_whiten_pkg::*;
#(
    parameter int unsigned MaxN = MaxAntennas
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    // Issue whose reads return in this cycle
    input  issue_t                        tag_i,
    input  row18_t                        linv_i,
    input  beat16_t                       tilde_i,
    input  beat16_t                       copy_i       [MaxN],
    input  logic    [LayerCountWidth-1:0] layers_i,
    // Operands of the cells, one cycle later
    output logic                          load_o,
    output logic                          conj_o,
    output logic                          unit_o,
    output logic                          from_window_o,
    output logic    [          Terms-1:0] term_mask_o,
    output logic    [      MaxLayers-1:0] layer_mask_o,
    output row18_t                        linv_o,
    output beat16_t [          Terms-1:0] window_o,
    output beat16_t                       row_o
);

  localparam int unsigned Blocks = MaxN / Terms;
  localparam int unsigned CopyRowWidth = $clog2(MaxN);

  // ===========================================================================
  // Selects
  // ===========================================================================

  logic [    Terms-1:0] term_mask;
  logic [    Terms-1:0] from_kept;
  logic [MaxLayers-1:0] layer_mask;

  always_comb begin
    for (int t = 0; t < Terms; t++) begin
      if (tag_i.mode == ISSUE_PASS) begin
        term_mask[t] = (TermIndexWidth'(tag_i.row) == TermIndexWidth'(t));
      end else if (tag_i.pair) begin
        term_mask[t] = 1'b1;
      end else begin
        term_mask[t] = ({tag_i.chunk, TermIndexWidth'(t)} <= tag_i.row);
      end
      from_kept[t] = (tag_i.pair || tag_i.kept_diag) &&
                     (TermIndexWidth'(t) <= TermIndexWidth'(tag_i.split));
    end
    for (int l = 0; l < MaxLayers; l++) begin
      layer_mask[l] = (tag_i.mode != ISSUE_TILDE) || (LayerCountWidth'(l) < layers_i);
    end
  end

  logic                         pair_q;
  logic    [         Terms-1:0] from_kept_q;
  logic    [LinvChunkWidth-1:0] chunk_q;
  logic    [PairSplitWidth-1:0] split_q;
  row18_t                       linv_q;
  beat16_t                      tilde_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_o <= 1'b0;
    end else if (clear_i) begin
      load_o <= 1'b0;
    end else begin
      load_o <= tag_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_i.valid) begin
      conj_o        <= (tag_i.mode == ISSUE_BETA);
      unit_o        <= (tag_i.mode == ISSUE_PASS);
      from_window_o <= (tag_i.mode != ISSUE_BETA);
      term_mask_o   <= term_mask;
      layer_mask_o  <= layer_mask;
      pair_q        <= tag_i.pair;
      from_kept_q   <= from_kept;
      chunk_q       <= tag_i.chunk;
      split_q       <= tag_i.split;
      linv_q        <= linv_i;
      tilde_q       <= tilde_i;
    end
  end

  // ===========================================================================
  // Kept rows
  // ===========================================================================

  // Rows 0 to 6 of every diagonal block, entries 0 to the row, from the
  // diagonal reads of a group that does not use them. The group's span is
  // kept by the engine.
  cplx18_t kept_q[Blocks][PairRows][PairRows];
  logic    fill;

  assign fill = tag_i.valid && (tag_i.mode == ISSUE_TILDE) && !tag_i.kept && !tag_i.pair &&
                (tag_i.chunk == LinvChunkWidth'(tag_i.row >> TermIndexWidth)) &&
                (TermIndexWidth'(tag_i.row) < TermIndexWidth'(PairRows));

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < Blocks; b++) begin
      for (int r = 0; r < PairRows; r++) begin
        for (int e = 0; e <= r; e++) begin
          if (fill && (32'(tag_i.chunk) == b) && (TermIndexWidth'(tag_i.row) == TermIndexWidth'(r)))
          begin
            kept_q[b][r][e] <= linv_i[e];
          end
        end
      end
    end
  end

  cplx18_t kept_read[PairRows];

  always_comb begin
    for (int e = 0; e < PairRows; e++) begin
      kept_read[e] = '0;
      for (int b = 0; b < Blocks; b++) begin
        for (int r = e; r < PairRows; r++) begin
          if ((32'(chunk_q) == b) && (32'(split_q) == r)) begin
            kept_read[e] = kept_q[b][r][e];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Operands
  // ===========================================================================

  // A pair issue takes the kept row in terms 0 to split with H rows 16c + t,
  // and the read row mirrored in the others, entry 15 - t with H row
  // 16c + 15 - t. A kept diagonal chunk takes the kept row alone.
  always_comb begin
    for (int t = 0; t < Terms; t++) begin
      if (from_kept_q[t] && (t < PairRows)) begin
        linv_o[t] = kept_read[t%PairRows];
      end else if (pair_q) begin
        linv_o[t] = linv_q[Terms-1-t];
      end else begin
        linv_o[t] = linv_q[t];
      end
      if (pair_q && !from_kept_q[t]) begin
        window_o[t] = copy_i[CopyRowWidth'({chunk_q, TermIndexWidth'(Terms-1-t)})];
      end else begin
        window_o[t] = copy_i[CopyRowWidth'({chunk_q, TermIndexWidth'(t)})];
      end
    end
  end

  assign row_o = tilde_q;

  `MTN_ASSERT(
      operands_pair_chunk,
      (tag_i.valid && tag_i.pair) |-> (tag_i.chunk == LinvChunkWidth'(tag_i.row >> TermIndexWidth)))
  `MTN_ASSERT(operands_chunk_range, tag_i.valid |-> (32'(tag_i.chunk) < Blocks))
  `MTN_ASSERT(operands_pair_block, (tag_i.valid && tag_i.pair) |-> (tag_i.chunk != '0))
  `MTN_ASSERT(
      operands_kept_diagonal,
      (tag_i.valid && tag_i.kept_diag) |-> (tag_i.chunk == LinvChunkWidth'(tag_i.row >> TermIndexWidth)) && (TermIndexWidth'(tag_i.row) == TermIndexWidth'(tag_i.split)))

endmodule
