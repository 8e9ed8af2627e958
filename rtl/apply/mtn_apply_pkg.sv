// =============================================================================
// mtn_apply_pkg.sv
// Filter application internal types
// =============================================================================

package mtn_apply_pkg;

  import mtn_pkg::*;

  // At most four slices per RE (N/16)
  localparam int unsigned SliceWidth = 2;
  localparam int unsigned ModeWidth = 2;

  // Width of the beat position in pace_t
  localparam int unsigned PositionWidth = 24;

  // Widths through the array
  localparam int unsigned ProductWidth = 2 * SampleWidth;
  localparam int unsigned TermWidth = ProductWidth + 1;

  typedef enum logic [2:0] {
    BANK_FREE      = 3'd0,
    BANK_CLAIMED   = 3'd1,
    BANK_COMMITTED = 3'd2,
    BANK_ACTIVE    = 3'd3,
    BANK_DRAINING  = 3'd4
  } bank_state_e;

  // One slice of an RE on its way through the array
  typedef struct packed {
    logic                  valid;
    logic [SliceWidth-1:0] slice;
    logic                  last_slice;
    re_tag_t               tag;
  } slice_meta_t;

  typedef struct packed {
    logic signed [TermWidth-1:0] q;
    logic signed [TermWidth-1:0] i;
  } term_t;

endpackage
