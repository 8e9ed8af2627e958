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
  localparam int unsigned ValueWidth = 5;
  localparam int unsigned OutShiftWidth = 6;
  localparam int unsigned ExpWideWidth = 10;

  // Working word of L^-1, whose diagonal is the inverse root shifted by one.
  // A column may grow to 2^14 times its diagonal before it saturates.
  localparam int unsigned WideWidth = 32;
  localparam int unsigned WorkLimitWidth = WideWidth - 1;
  localparam int unsigned LowWidth = WideWidth - MantWidth;
  localparam int unsigned DiagShift = 1;

  // Products of a 24-bit own entry are formed from a signed high and an
  // unsigned low partial product
  localparam int unsigned HighProductWidth = 2 * MantWidth;
  localparam int unsigned LowProductWidth = MantWidth + LowWidth;
  localparam int unsigned HighPairWidth = HighProductWidth + 1;
  localparam int unsigned LowPairWidth = LowProductWidth + 1;
  localparam int unsigned HighTermWidth = HighPairWidth + 1;
  localparam int unsigned LowTermWidth = LowPairWidth + 1;
  localparam int unsigned TermWidth = HighProductWidth + LowWidth + 2;
  localparam int unsigned SumWidth = 56;

  // The term sum is added in two halves with the carry registered between
  // them, the lower half taking the low term and half of the high term
  localparam int unsigned SplitWidth = HighTermWidth / 2;
  localparam int unsigned TermLowWidth = LowWidth + SplitWidth;
  localparam int unsigned TermHighWidth = TermWidth - TermLowWidth;
  localparam int unsigned LowTopWidth = LowTermWidth - TermLowWidth;

  // Issue to column sum, in cycles
  localparam int unsigned SumStages = 9;

  // Attempt bound F(N) of factor_remaining_o
  localparam logic [CovRemainingWidth-1:0] RemainingN16 = 16'd448;
  localparam logic [CovRemainingWidth-1:0] RemainingN32 = 16'd864;
  localparam logic [CovRemainingWidth-1:0] RemainingN64 = 16'd1745;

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
    logic signed [WideWidth-1:0] q;
    logic signed [WideWidth-1:0] i;
  } cplx_wide_t;

  typedef struct packed {
    logic [LowWidth-1:0] q;
    logic [LowWidth-1:0] i;
  } cplx_low_t;

  typedef struct packed {
    logic signed [HighPairWidth-1:0] q;
    logic signed [HighPairWidth-1:0] i;
  } high_pair_t;

  typedef struct packed {
    logic signed [LowPairWidth-1:0] q;
    logic signed [LowPairWidth-1:0] i;
  } low_pair_t;

  typedef struct packed {
    logic signed [HighTermWidth-1:0] q;
    logic signed [HighTermWidth-1:0] i;
  } high_term_t;

  typedef struct packed {
    logic signed [LowTermWidth-1:0] q;
    logic signed [LowTermWidth-1:0] i;
  } low_term_t;

  typedef struct packed {
    logic signed [TermHighWidth-1:0] high;
    logic signed [LowTopWidth-1:0]   low_top;
    logic [TermLowWidth:0]           low;
  } term_half_t;

  typedef struct packed {
    term_half_t q;
    term_half_t i;
  } cplx_half_t;

  typedef struct packed {
    logic signed [TermWidth-1:0] q;
    logic signed [TermWidth-1:0] i;
  } cplx_term_t;

  typedef struct packed {
    logic signed [SumWidth-1:0] q;
    logic signed [SumWidth-1:0] i;
  } cplx_sum_t;

endpackage
