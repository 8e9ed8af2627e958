// =============================================================================
// mtn_neumann_pkg.sv
// Neumann unit widths, types and helpers
// =============================================================================

package mtn_neumann_pkg;

  import mtn_pkg::*;
  import mtn_round_pkg::*;

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int unsigned Contexts = 2;
  localparam int unsigned ProductWidth = 2 * MantWidth;
  localparam int unsigned AccWidth = 44;
  localparam int unsigned RWidth = 40;
  localparam int unsigned RecipWidth = 17;

  // ===========================================================================
  // Constants of the arithmetic description
  // ===========================================================================

  localparam logic signed [MantWidth-1:0] DiagFloor = 18'sd16;
  localparam logic [RecipWidth-1:0] RecipMax = '1;
  localparam logic [MsbWidth-1:0] TinyMsb = 5'd4;
  localparam int signed DiagShift = 32;
  localparam int signed OffShift = 16;
  localparam int signed RowTarget = 16;
  localparam int signed XShift = 17;
  localparam int signed YShift = 15;
  localparam int signed KBias = 16;

  // ===========================================================================
  // Types
  // ===========================================================================

  // Rows and matrices of the unit are sized by its own MaxM, so they are
  // declared in the modules

  typedef struct packed {
    logic signed [AccWidth-1:0] q;
    logic signed [AccWidth-1:0] i;
  } cplx_acc_t;

  typedef enum logic {
    PassSquare = 1'b0,
    PassGain   = 1'b1
  } pass_e;

  typedef struct packed {
    pass_e                      pass;
    logic [LayerIndexWidth-1:0] row;
  } array_tag_t;

endpackage
