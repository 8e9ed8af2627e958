// =============================================================================
// mtn_soft_pkg.sv
// Soft mapper widths, types and constants
// =============================================================================

package mtn_soft_pkg;

  import mtn_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned BeatBytes = AxiDataWidth / 8;
  localparam int unsigned ByteIndexWidth = $clog2(BeatBytes);
  localparam int unsigned RecordMaxBytes = 2 * BeatBytes;
  localparam int unsigned RecordWidth = $clog2(RecordMaxBytes) + 1;
  localparam int unsigned FirstByteWidth = $clog2(RecordMaxBytes);
  localparam int unsigned LayerBytes = 8;
  localparam int unsigned Levels = 4;
  localparam int unsigned SoftDepth = 768;
  localparam int unsigned SoftCountWidth = $clog2(SoftDepth + 1);
  localparam int unsigned SoftAddrWidth = $clog2(SoftDepth);
  localparam int unsigned StoreEntries = 10;
  localparam int unsigned StoreSlotWidth = $clog2(StoreEntries);
  localparam int unsigned StoreCountWidth = $clog2(StoreEntries + 1);
  localparam int unsigned SumGroups = 2;
  localparam int unsigned MaxRes = MaxGroupSize * MaxSymbols;
  localparam int unsigned ReCountWidth = $clog2(MaxRes + 1);
  localparam int unsigned CodeCount = 128;
  localparam int unsigned CodeWidth = $clog2(CodeCount);

  // ===========================================================================
  // Number formats
  // ===========================================================================

  // t = tanh(L / 2) with 16 fraction bits, |t| <= 2^16
  localparam int unsigned TWidth = 18;
  localparam int unsigned TFrac = 16;
  localparam int unsigned TMagWidth = 17;

  // Mean with 16 fraction bits, second moment, step and rounded mean
  localparam int unsigned MeanWidth = 22;
  localparam int unsigned MomentWidth = 26;
  localparam int unsigned StepWidth = 18;

  // Products split at this bit of one operand, each part in a stage of its own
  // before the parts are added with the rounding
  localparam int unsigned SplitBit = 9;
  localparam int unsigned PartWidth = 28;

  // Variance of a coordinate with 34 - 2q fraction bits
  localparam int unsigned VarWidth = 36;

  localparam int unsigned XbarWidth = 12;
  localparam int unsigned UnitWidth = 18;
  localparam int unsigned SumWidth = 25;
  localparam int unsigned ScaleWidth = 18;
  localparam int unsigned InvExpWidth = 3;
  localparam int unsigned RatioExpWidth = 4;

  localparam int signed XbarMax = 2047;

  // E_min = 2^-10 Es and the ceiling Es, in units of 2^-16 Es
  localparam int unsigned RhoWidth = 17;
  localparam logic [RhoWidth-1:0] RhoMin = RhoWidth'(64);
  localparam logic [RhoWidth-1:0] RhoOne = RhoWidth'(65536);
  localparam logic [ScaleWidth-1:0] ConstOne = ScaleWidth'(131072);

  // Job table fill: code magnitudes, then the index limit of the tanh table
  localparam int unsigned TanhIndexWidth = 12;
  localparam int unsigned ScaleMsbWidth = 4;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    logic signed [XbarWidth-1:0] q;
    logic signed [XbarWidth-1:0] i;
  } cplx12_t;

  typedef cplx12_t [MaxLayers-1:0] soft_symbol_t;

  localparam int unsigned SoftWidth = $bits(soft_symbol_t);

  typedef struct packed {
    logic [SeqWidth-1:0]       seq;
    logic                      first;
    logic                      last;
    logic [ByteIndexWidth-1:0] offset;
    logic [AxiDataWidth-1:0]   data;
  } prior_beat_t;

  typedef logic [MaxLayers-1:0][ScaleWidth-1:0] scale_consts_t;

  typedef struct packed {
    logic [ScaleWidth-1:0]  mant;
    logic [InvExpWidth-1:0] exp;
  } inv_const_t;

  typedef struct packed {
    logic [ScaleWidth-1:0]    mant;
    logic [RatioExpWidth-1:0] exp;
  } ratio_const_t;

  typedef inv_const_t [MaxLayers-1:0] inv_consts_t;
  typedef ratio_const_t [MaxLayers-1:0] ratio_consts_t;

  localparam inv_const_t InvOne = '{mant: ConstOne, exp: '0};
  localparam ratio_const_t RatioOne = '{mant: ConstOne, exp: '0};

  // Job fields latched at job start
  typedef struct packed {
    logic                                     pic;
    logic [LayerCountWidth-1:0]               layers;
    logic [MaxLayers-1:0][2:0]                bits;
    logic [MaxLayers-1:0][FirstByteWidth-1:0] first_byte;
    logic [RecordWidth-1:0]                   record_bytes;
    logic [GroupSizeWidth-1:0]                group_size;
    logic [GroupSizeWidth-1:0]                last_group_size;
    logic [SymbolWidth-1:0]                   symbols;
    logic [SeqWidth-1:0]                      last_group;
  } soft_job_t;

  // RE position carried with a record
  typedef struct packed {
    logic [SeqWidth-1:0] seq;
    logic                last_of_group;
  } soft_tag_t;

  // Group sums handed to the constant path
  typedef struct packed {
    logic [SeqWidth-1:0]                seq;
    logic [ReCountWidth-1:0]            count;
    logic [MaxLayers-1:0][SumWidth-1:0] sums;
  } group_sums_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Bits per coordinate, 1 to 4
  function automatic logic [2:0] coord_bits(modulation_e modulation);
    return {1'b0, modulation} + 3'd1;
  endfunction

endpackage
