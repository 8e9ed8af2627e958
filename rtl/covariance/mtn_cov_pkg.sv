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

  // Entries of L, with 22 fraction bits, are the broadcast operand
  localparam int unsigned BcastWidth = 24;
  localparam int unsigned BcastLowWidth = BcastWidth - MantWidth;

  // The product of an own entry and the broadcast entry is formed from the
  // upper 18 and lower 14 bits of the one times the upper 18 and lower 6
  // bits of the other. The four kinds of partial product are summed apart
  // over the pair and the two MACs, and brought together in the term sum.
  localparam int unsigned HhWidth = 2 * MantWidth;
  localparam int unsigned HlWidth = MantWidth + BcastLowWidth;
  localparam int unsigned LhWidth = LowWidth + MantWidth;
  localparam int unsigned LlWidth = LowWidth + BcastLowWidth + 1;
  localparam int unsigned HhPairWidth = HhWidth + 1;
  localparam int unsigned HlPairWidth = HlWidth + 1;
  localparam int unsigned LhPairWidth = LhWidth + 1;
  localparam int unsigned LlPairWidth = LlWidth + 1;
  localparam int unsigned HhTermWidth = HhWidth + 2;
  localparam int unsigned HlTermWidth = HlWidth + 2;
  localparam int unsigned LhTermWidth = LhWidth + 2;
  localparam int unsigned LlTermWidth = LlWidth + 2;
  localparam int unsigned TermWidth = WideWidth + BcastWidth + 2;
  localparam int unsigned SumWidth = 64;

  // Pivots carry 44 fraction bits, the root path takes 32 of them
  localparam int unsigned PivotWidth = 56;
  localparam int unsigned PivotDropBits = 12;
  localparam logic signed [PivotWidth-1:0] PivotLimitWide = PivotWidth'(64'(1) << 32);

  // The four parts of a term are added in two stages, the lower 30 bits and
  // their carry of up to two bits first
  localparam int unsigned TermLowWidth = 30;
  localparam int unsigned TermHighWidth = TermWidth - TermLowWidth;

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
    logic signed [BcastWidth-1:0] q;
    logic signed [BcastWidth-1:0] i;
  } cplx_bcast_t;

  typedef struct packed {
    logic signed [HhPairWidth-1:0] q;
    logic signed [HhPairWidth-1:0] i;
  } hh_pair_t;

  typedef struct packed {
    logic signed [HlPairWidth-1:0] q;
    logic signed [HlPairWidth-1:0] i;
  } hl_pair_t;

  typedef struct packed {
    logic signed [LhPairWidth-1:0] q;
    logic signed [LhPairWidth-1:0] i;
  } lh_pair_t;

  typedef struct packed {
    logic signed [LlPairWidth-1:0] q;
    logic signed [LlPairWidth-1:0] i;
  } ll_pair_t;

  typedef struct packed {
    hh_pair_t hh;
    hl_pair_t hl;
    lh_pair_t lh;
    ll_pair_t ll;
  } part_pair_t;

  typedef struct packed {
    struct packed {
      logic signed [HhTermWidth-1:0] q;
      logic signed [HhTermWidth-1:0] i;
    } hh;
    struct packed {
      logic signed [HlTermWidth-1:0] q;
      logic signed [HlTermWidth-1:0] i;
    } hl;
    struct packed {
      logic signed [LhTermWidth-1:0] q;
      logic signed [LhTermWidth-1:0] i;
    } lh;
    struct packed {
      logic signed [LlTermWidth-1:0] q;
      logic signed [LlTermWidth-1:0] i;
    } ll;
  } part_term_t;

  typedef struct packed {
    logic signed [TermHighWidth-1:0] high;
    logic [TermLowWidth+1:0]         low;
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
