// =============================================================================
// mtn_cov_pkg.sv
// Covariance factor widths, constants and pipeline types
// =============================================================================

package mtn_cov_pkg;

  import mtn_pkg::*;

  // Steps and lanes are indexed up to MaxAntennas, counts need one bit more
  localparam int unsigned StepWidth = AntennaIndexWidth;
  localparam int unsigned CountWidth = AntennaIndexWidth + 1;

  localparam int unsigned WindowWidth = $clog2(Lanes);
  localparam int unsigned LoadWidth = 26;
  localparam int unsigned NormShiftWidth = 5;
  localparam int unsigned InitShiftWidth = 5;
  localparam int unsigned TermWidth = 2 * MantWidth + 2;
  localparam int unsigned ColumnHeadroom = 6;
  localparam int unsigned ValueWidth = 4;
  localparam int unsigned OutShiftWidth = 5;
  localparam int unsigned ExpWideWidth = 10;

  // Issue to column sum, the root units and the scaling, in cycles
  localparam int unsigned SumStages = 7;

  // Attempt bound F(N) of factor_remaining_o
  localparam logic [CovRemainingWidth-1:0] RemainingN16 = 16'd368;
  localparam logic [CovRemainingWidth-1:0] RemainingN32 = 16'd704;
  localparam logic [CovRemainingWidth-1:0] RemainingN64 = 16'd1520;

  // One issued pair of terms, k = 2 * pair and 2 * pair + 1 of step
  typedef struct packed {
    logic                 valid;
    logic [StepWidth-1:0] step;
    logic [StepWidth-1:0] term;
    logic                 term0;
    logic                 term1;
    logic                 first;
    logic                 last;
  } issue_t;

  typedef struct packed {
    logic signed [TermWidth-1:0] q;
    logic signed [TermWidth-1:0] i;
  } cplx_term_t;

endpackage
