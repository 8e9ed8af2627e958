// =============================================================================
// mtn_whiten_pkg.sv
// Whitening array widths, issue tag and helpers
// =============================================================================

package mtn_whiten_pkg;

  import mtn_pkg::*;
  import mtn_round_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Terms = Lanes;
  localparam int unsigned TermIndexWidth = $clog2(Terms);

  // Products of an 18-bit L^-1 part and a 16-bit sample part
  localparam int unsigned ProductWidth = MantWidth + SampleWidth;
  localparam int unsigned CombineWidth = ProductWidth + 1;
  localparam int unsigned QuarterWidth = CombineWidth + 2;
  localparam int unsigned ChunkSumWidth = CombineWidth + 4;
  localparam int unsigned SumWidth = 41;

  // Norms of section 5.1 of the arithmetic, unsigned
  localparam int unsigned SquareWidth = 2 * MantWidth;
  localparam int unsigned ColumnWidth = 42;
  localparam int unsigned FrobeniusWidth = 47;
  localparam int unsigned SampleSquareWidth = 2 * SampleWidth;
  localparam int unsigned LayerNormWidth = 38;
  localparam int unsigned NormLengthWidth = 6;

  // Magnitude sums of section 5.3, unsigned. G - 1 < 2^48 is held whole, and
  // the row sum enters the product in two parts.
  localparam int unsigned PartAbsWidth = MantWidth;
  localparam int unsigned EntryAbsWidth = MantWidth + 1;
  localparam int unsigned AbsQuarterWidth = EntryAbsWidth + 2;
  localparam int unsigned AbsChunkWidth = EntryAbsWidth + 4;
  localparam int unsigned AbsSumWidth = 25;
  localparam int unsigned SplitWidth = 13;
  localparam int unsigned BoundWidth = 48;

  // H~ = 2^TildeScale H~_true, and b keeps BHeadroom bits below its bound
  localparam int signed TildeScale = 7;
  localparam int signed BHeadroom = 14;

  // Range of the norm shift over every input of the arithmetic
  localparam int signed NormShiftMin = -6;
  localparam int signed NormShiftMax = 17;

  localparam int unsigned OutDepth = 4;
  localparam int unsigned BdoneDepth = 2;

  // ===========================================================================
  // Issue tag
  // ===========================================================================

  // Rows 0 to PairRows - 1 of each diagonal block of L^-1 are kept, so that
  // row p of a block can share an issue with row 14 - p
  localparam int unsigned PairRows = 7;
  localparam int unsigned PairSplitWidth = $clog2(PairRows);
  localparam int unsigned BlockItems = 9;
  localparam int unsigned ItemWidth = $clog2(BlockItems);
  localparam int unsigned ItemStepWidth = LinvChunkWidth + 2;
  localparam int unsigned Slots = 2;

  // TILDE forms H~ rows from L^-1 and H, PASS moves an H row of a failed span
  // through the cells unchanged, BETA forms B from L^-1 and H~
  typedef enum logic [1:0] {
    ISSUE_TILDE = 2'd0,
    ISSUE_PASS  = 2'd1,
    ISSUE_BETA  = 2'd2
  } issue_mode_e;

  // row is n for TILDE and PASS, k for BETA. first loads the accumulators
  // (chunk 0 of a TILDE row, k = N - 1 of a BETA chunk). done marks the
  // issue that completes row n of H~ or row k of B. slot names the row sum
  // of a TILDE issue. A pair issue completes row pair_row from the kept
  // entries in terms 0 to split and row n from the read in the other terms,
  // mirrored, and both slots. kept_diag takes the diagonal chunk of row n
  // from the kept entries without a read. kept marks every TILDE issue of a
  // group that uses the kept rows, whose L^-1 norms are those of the span's
  // first group.
  typedef struct packed {
    logic                         valid;
    issue_mode_e                  mode;
    logic [AntennaIndexWidth-1:0] row;
    logic [LinvChunkWidth-1:0]    chunk;
    logic                         first;
    logic                         done;
    logic                         group_first;
    logic                         group_last;
    logic                         slot;
    logic                         pair;
    logic [PairSplitWidth-1:0]    split;
    logic [AntennaIndexWidth-1:0] pair_row;
    logic                         kept_diag;
    logic                         kept;
  } issue_t;

  // Place of an L^-1 read in its group. row_done marks the last chunk of a
  // row.
  typedef struct packed {
    logic [LinvChunkWidth-1:0] chunk;
    logic                      row_done;
    logic                      group_first;
    logic                      group_last;
  } linv_mark_t;

  typedef struct packed {
    logic signed [CombineWidth-1:0] q;
    logic signed [CombineWidth-1:0] i;
  } cplx_combine_t;

  typedef struct packed {
    logic signed [SumWidth-1:0] q;
    logic signed [SumWidth-1:0] i;
  } cplx_sum_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Operand shift of rnd(x, s), the rounding itself follows in the next stage
  function automatic logic signed [WideWidth-1:0] shift_operand(
      logic signed [SumWidth-1:0] value, logic signed [AmountWidth-1:0] amount);
    return align(WideWidth'(value), amount);
  endfunction

  function automatic logic signed [SampleWidth-1:0] clamp16(logic signed [WideWidth-1:0] value);
    if (value > WideWidth'((1 << (SampleWidth - 1)) - 1)) begin
      return SampleWidth'((1 << (SampleWidth - 1)) - 1);
    end else if (value < -WideWidth'(1 << (SampleWidth - 1))) begin
      return SampleWidth'(1 << (SampleWidth - 1));
    end
    return SampleWidth'(value);
  endfunction

  function automatic logic [AbsSumWidth-1:0] largest4(
      logic [AbsSumWidth-1:0] a, logic [AbsSumWidth-1:0] b, logic [AbsSumWidth-1:0] c,
      logic [AbsSumWidth-1:0] d);
    logic [AbsSumWidth-1:0] left;
    logic [AbsSumWidth-1:0] right;
    left  = (a >= b) ? a : b;
    right = (c >= d) ? c : d;
    return (left >= right) ? left : right;
  endfunction

  // bitlen of an unsigned norm, zero for zero
  function automatic logic [NormLengthWidth-1:0] norm_length(logic [WideWidth-1:0] value);
    return NormLengthWidth'(bit_length(value));
  endfunction

endpackage
