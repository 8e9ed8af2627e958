// =============================================================================
// mtn_dma_pkg.sv
// DMA internal types and sizes
// =============================================================================

package mtn_dma_pkg;

  import mtn_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned BurstBeatsWidth = $clog2(AxiMaxBurst + 1);
  localparam int unsigned PageBeats = AxiBoundary / AxiBeatBytes;
  localparam int unsigned PageBeatWidth = $clog2(PageBeats);
  localparam int unsigned BeatShift = $clog2(AxiBeatBytes);
  localparam int unsigned BeatAddrWidth = AxiAddrWidth - BeatShift;
  localparam int unsigned ChunkBeatsWidth = 7;
  localparam int unsigned GroupBeatsWidth = 10;
  localparam int unsigned BeatIndexWidth = 24;
  localparam int unsigned CovBeatsWidth = 8;

  localparam logic [AntennaIndexWidth:0] Antennas32 = 32;
  localparam logic [AntennaIndexWidth:0] Antennas64 = 64;

  localparam int unsigned Rob0Depth = 256;
  localparam int unsigned Rob1Depth = 256;
  localparam int unsigned ReadBursts = 64;
  localparam int unsigned StageDepth = 64;
  localparam int unsigned WriteBursts = 64;
  localparam int unsigned WriteIds = 4;

  // Oldest open beat age at which the write engine closes its burst
  localparam int unsigned CloseAge = 4;

  // Cycles per layer between the starts of two estimate groups, the
  // initiation interval of the matrix stream at 16 layers
  localparam int unsigned SpacingPerLayerShift = 4;
  localparam int unsigned SpacingWidth = LayerCountWidth + SpacingPerLayerShift;

  // ===========================================================================
  // Read request from a walker or the descriptor port
  // ===========================================================================

  typedef enum logic [1:0] {
    READ_DATA       = 2'd0,
    READ_DESCRIPTOR = 2'd1,
    READ_COVARIANCE = 2'd2
  } read_kind_e;

  typedef struct packed {
    logic [AxiAddrWidth-1:0]    addr;
    logic [BurstBeatsWidth-1:0] beats;
    read_kind_e                 kind;
  } read_req_t;

  // Write burst, closed and waiting for its AW
  typedef struct packed {
    logic [AxiAddrWidth-1:0]    addr;
    logic [BurstBeatsWidth-1:0] beats;
  } write_burst_t;

  // AR skid entry, the fields that change from burst to burst
  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [AxiLenWidth-1:0]  len;
  } ar_fields_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Beats from addr to the next 4 KB boundary, 1..64
  function automatic logic [PageBeatWidth:0] beats_to_page(logic [PageBeatWidth-1:0] page_offset);
    return (PageBeatWidth + 1)'(PageBeats) - {1'b0, page_offset};
  endfunction

  // Burst length: at most 16 beats, the chunk rest, and the page rest
  function automatic logic [BurstBeatsWidth-1:0] burst_beats(logic [PageBeatWidth-1:0] page_offset,
                                                             logic [ChunkBeatsWidth-1:0] remain);
    logic [ChunkBeatsWidth-1:0] limit;
    limit = ChunkBeatsWidth'(beats_to_page(page_offset));
    if (remain < limit) begin
      limit = remain;
    end
    if (limit > ChunkBeatsWidth'(AxiMaxBurst)) begin
      limit = ChunkBeatsWidth'(AxiMaxBurst);
    end
    return BurstBeatsWidth'(limit);
  endfunction

  // Covariance beats of one span, the lower triangle in rows of whole beats
  function automatic logic [CovBeatsWidth-1:0] cov_span_beats(logic [AntennaIndexWidth:0] antennas);
    case (antennas)
      Antennas32: return CovBeatsWidth'(48);
      Antennas64: return CovBeatsWidth'(160);
      default:    return CovBeatsWidth'(16);
    endcase
  endfunction

  // Group interval of the whitening array, 2 B_N + 13 cycles for B_N = 16,
  // 48 or 160 issues, taken up to the next multiple of 16
  function automatic logic [SpacingWidth-1:0] whiten_spacing(logic [AntennaIndexWidth:0] antennas);
    case (antennas)
      Antennas32: return SpacingWidth'(112);
      Antennas64: return SpacingWidth'(336);
      default:    return SpacingWidth'(48);
    endcase
  endfunction

endpackage
