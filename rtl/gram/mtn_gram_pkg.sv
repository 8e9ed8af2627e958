// =============================================================================
// mtn_gram_pkg.sv
// Gram array widths and row metadata
// =============================================================================

package mtn_gram_pkg;

  import mtn_pkg::*;

  localparam int unsigned GramWidth = 40;
  localparam int unsigned PairWidth = 2 * SampleWidth + 1;
  localparam int unsigned AccLowWidth = 20;
  localparam int unsigned AccHighWidth = GramWidth - AccLowWidth;
  localparam int unsigned EsWidth = 16;
  localparam int unsigned NoiseWidth = 32;
  localparam int unsigned ScaledWidth = 56;
  localparam int unsigned ChunkWidth = 17;
  localparam int unsigned HighWidth = GramWidth - 2 * ChunkWidth;
  localparam int unsigned PreWidth = MantWidth + 3;
  localparam int unsigned Banks = 2;
  localparam int unsigned RowQueueDepth = 64;

  // A row is issued nine cycles before its credit returns, so nine credits
  // per port keep one row per cycle
  localparam int unsigned OutDepth = 9;

  // Noise enters X = es * G + noise * 2^7
  localparam int unsigned NoiseShift = 7;

  typedef struct packed {
    logic signed [GramWidth-1:0] q;
    logic signed [GramWidth-1:0] i;
  } cplx_gram_t;

  typedef struct packed {
    logic [1:0]                      ports;
    logic [LayerIndexWidth-1:0]      row;
    logic                            last;
    group_tag_t                      tag;
    logic signed [ExponentWidth-1:0] g_exponent;
    logic signed [ShiftWidth-1:0]    shift_a;
    logic signed [ShiftWidth-1:0]    shift_g;
  } row_meta_t;

  localparam int unsigned PortA = 0;
  localparam int unsigned PortG = 1;

endpackage
