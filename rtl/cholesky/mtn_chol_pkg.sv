// =============================================================================
// mtn_chol_pkg.sv
// Cholesky array widths and constants
// =============================================================================

package mtn_chol_pkg;

  import mtn_pkg::*;

  // Column sums carry 32 fraction bits
  localparam int unsigned AccWidth = 44;
  localparam int unsigned ProductWidth = 2 * MantWidth;
  localparam int unsigned PairWidth = ProductWidth + 1;
  localparam int unsigned MsbWidth = $clog2(AccWidth);
  localparam int unsigned RootShiftWidth = 4;
  localparam int unsigned AttemptWidth = 2;
  localparam int unsigned MaxAttempt = 2;
  localparam int unsigned RootStages = 9;

  // Pivots at or below 2^-12 of a_hat underflow
  localparam logic signed [AccWidth-1:0] PivotLimit = AccWidth'(1) << 20;

  typedef struct packed {
    logic signed [AccWidth-1:0] q;
    logic signed [AccWidth-1:0] i;
  } cplx_acc_t;

  typedef struct packed {
    logic signed [PairWidth-1:0] q;
    logic signed [PairWidth-1:0] i;
  } cplx_pair_t;

endpackage
