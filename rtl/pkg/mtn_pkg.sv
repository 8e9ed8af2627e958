// =============================================================================
// mtn_pkg.sv
// Shared types, parameters and field layouts
// =============================================================================

package mtn_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned MaxAntennas = 64;
  localparam int unsigned MaxLayers = 16;
  localparam int unsigned Lanes = 16;
  localparam int unsigned MaxSubcarriers = 3276;
  localparam int unsigned MaxSymbols = 14;
  localparam int unsigned MaxGroupSize = 12;
  localparam int unsigned MinGroupSize = 2;
  localparam int unsigned Templates = 8;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned CompletionDepth = 32;
  localparam int unsigned FilterBanks = 3;
  localparam int unsigned HSlots = 6;
  localparam int unsigned BankCoefs = MaxAntennas * MaxLayers;
  localparam int unsigned MaxSpanGroups = 16;
  localparam int unsigned LinvBuffers = 2;
  localparam int unsigned LinvChunks = MaxAntennas / Lanes;

  localparam int unsigned AntennaIndexWidth = $clog2(MaxAntennas);
  localparam int unsigned LayerIndexWidth = $clog2(MaxLayers);
  localparam int unsigned LayerCountWidth = $clog2(MaxLayers + 1);
  localparam int unsigned SubcarrierWidth = 12;
  localparam int unsigned SymbolWidth = 4;
  localparam int unsigned GroupSizeWidth = 4;
  localparam int unsigned SeqWidth = 12;
  localparam int unsigned JobIdWidth = 8;
  localparam int unsigned TagWidth = 16;
  localparam int unsigned TemplateIndexWidth = $clog2(Templates);
  localparam int unsigned BankWidth = 2;
  localparam int unsigned HSlotWidth = 3;
  localparam int unsigned ExponentWidth = 8;
  localparam int unsigned DeadlineWidth = 32;
  localparam int unsigned LeadWidth = 16;
  localparam int unsigned PhiWidth = 16;
  localparam int unsigned LayerShiftWidth = 8;
  localparam int unsigned SpanLengthWidth = 5;
  localparam int unsigned LinvChunkWidth = $clog2(LinvChunks);
  localparam int unsigned LinvBufferWidth = $clog2(LinvBuffers);
  localparam int unsigned CovRemainingWidth = 16;

  // ===========================================================================
  // Bus widths
  // ===========================================================================

  localparam int unsigned AxiAddrWidth = 32;
  localparam int unsigned AxiDataWidth = 512;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 6;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned AxiBeatBytes = AxiDataWidth / 8;
  localparam int unsigned AxiMaxBurst = 16;
  localparam int unsigned AxiBoundary = 4096;

  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // ===========================================================================
  // Number formats
  // ===========================================================================

  localparam int unsigned SampleWidth = 16;
  localparam int unsigned MantWidth = 18;
  localparam int unsigned CoefWidth = 16;
  localparam int unsigned ZWidth = 40;
  localparam int unsigned LlrWidth = 8;
  localparam int unsigned WnormWidth = 40;
  localparam int unsigned RinvWidth = 18;
  localparam int unsigned ShiftWidth = 7;
  // Exponent of the IRC noise term of a layer
  localparam int unsigned NoiseExpWidth = 12;

  // L, K and the normalized A are fixed point with this many fraction bits
  localparam int unsigned MatFrac = 16;

  // Layer shift of the inverse result (Filter Former Arithmetic, section 4.5),
  // used by the former and the Neumann unit alike
  localparam int signed SHeadroom = 14;
  localparam int signed WExpMin = -64;
  localparam int signed WExpMax = 63;
  localparam int signed AmountMin = -20;
  localparam int signed AmountMax = 60;

  localparam logic signed [MantWidth-1:0] Sat18Max = MantWidth'((1 << (MantWidth - 1)) - 1);

  // Noise level of the whitened channel in the Gram array's squared sample
  // units, Q24.8 as the template noise (Filter Former Arithmetic, section 12)
  localparam logic [31:0] WhitenedNoise = 32'h0040_0000;

  typedef struct packed {
    logic signed [SampleWidth-1:0] q;
    logic signed [SampleWidth-1:0] i;
  } cplx16_t;

  typedef struct packed {
    logic signed [MantWidth-1:0] q;
    logic signed [MantWidth-1:0] i;
  } cplx18_t;

  typedef struct packed {
    logic signed [ZWidth-1:0] q;
    logic signed [ZWidth-1:0] i;
  } cplx40_t;

  typedef cplx16_t [Lanes-1:0] beat16_t;
  typedef cplx18_t [Lanes-1:0] row18_t;

  // ===========================================================================
  // Run-time choices
  // ===========================================================================

  typedef enum logic {
    DIR_UPLINK   = 1'b0,
    DIR_DOWNLINK = 1'b1
  } direction_e;

  typedef enum logic [1:0] {
    ANT_16       = 2'd0,
    ANT_32       = 2'd1,
    ANT_64       = 2'd2,
    ANT_RESERVED = 2'd3
  } antennas_e;

  typedef enum logic [1:0] {
    MOD_QPSK   = 2'd0,
    MOD_16QAM  = 2'd1,
    MOD_64QAM  = 2'd2,
    MOD_256QAM = 2'd3
  } modulation_e;

  typedef enum logic [2:0] {
    INV_MATCHED  = 3'd0,
    INV_NEUMANN  = 3'd1,
    INV_CHOLESKY = 3'd2,
    INV_AUTO     = 3'd3
  } inverse_mode_e;

  typedef enum logic [3:0] {
    JOB_OK            = 4'd0,
    JOB_DESC_ERROR    = 4'd1,
    JOB_BUS_ERROR     = 4'd2,
    JOB_ABORTED       = 4'd3,
    JOB_DEADLINE_MISS = 4'd4,
    JOB_FLUSHED       = 4'd5,
    JOB_UNSUPPORTED   = 4'd6
  } job_status_e;

  // ===========================================================================
  // Job template (APB, eight of them, staged and committed)
  // ===========================================================================

  typedef struct packed {
    direction_e                  direction;
    antennas_e                   antennas;
    logic [LayerCountWidth-1:0]  layers;
    logic [GroupSizeWidth-1:0]   group_size;
    modulation_e [MaxLayers-1:0] modulation;
    inverse_mode_e               inverse_mode;
    logic [1:0]                  neumann_terms;
    logic                        fallback_enable;
    logic                        deadline_flag_only;
    logic [15:0]                 es;
    logic [31:0]                 noise;
    logic [15:0]                 load_step;
    logic [15:0]                 neumann_level;
    logic [15:0]                 neumann_tau;
    logic [15:0]                 llr_scale;
    logic [31:0]                 power_target;
    logic [15:0]                 mu_min;
    logic                        irc_enable;
    logic [SpanLengthWidth-1:0]  span_length;
    logic [15:0]                 cov_load_step;
    logic                        pic_enable;
    logic [15:0]                 prior_scale;
  } template_t;

  // ===========================================================================
  // Job descriptor (one 64-byte beat in memory)
  // ===========================================================================

  typedef struct packed {
    logic [SubcarrierWidth-1:0] first_subcarrier;
    logic [SubcarrierWidth-1:0] subcarrier_count;
    logic [SymbolWidth-1:0]     symbol_count;
    logic [AxiAddrWidth-1:0]    sample_base;
    logic [AxiAddrWidth-1:0]    sample_stride;
    logic [AxiAddrWidth-1:0]    estimate_base;
    logic [AxiAddrWidth-1:0]    group_stride;
    logic [AxiAddrWidth-1:0]    output_base;
    logic [AxiAddrWidth-1:0]    output_stride;
    logic [AxiAddrWidth-1:0]    report_base;
    logic [AxiAddrWidth-1:0]    covariance_base;
    logic [AxiAddrWidth-1:0]    span_stride;
  } descriptor_t;

  // Descriptor beat, 32-bit word offsets
  localparam int unsigned DescWordCount = 0;
  localparam int unsigned DescWordSymbols = 1;
  localparam int unsigned DescWordSampleBase = 2;
  localparam int unsigned DescWordSampleStr = 3;
  localparam int unsigned DescWordEstBase = 4;
  localparam int unsigned DescWordEstStr = 5;
  localparam int unsigned DescWordOutBase = 6;
  localparam int unsigned DescWordOutStr = 7;
  localparam int unsigned DescWordReportBase = 8;
  localparam int unsigned DescWordCovBase = 9;
  localparam int unsigned DescWordSpanStr = 10;

  // ===========================================================================
  // Job context, broadcast by the scheduler while a job runs
  // ===========================================================================

  typedef struct packed {
    logic [JobIdWidth-1:0]      job_id;
    logic [TagWidth-1:0]        tag;
    template_t                  tmpl;
    descriptor_t                desc;
    logic [AntennaIndexWidth:0] antenna_count;
    logic [SeqWidth-1:0]        group_count;
    logic [GroupSizeWidth-1:0]  last_group_size;
    logic [7:0]                 record_bytes;
  } job_ctx_t;

  // ===========================================================================
  // Pacing, published by the filter application
  // ===========================================================================

  typedef struct packed {
    logic [23:0]       beat_position;
    logic [SeqWidth:0] committed_groups;
    logic [SeqWidth:0] finished_groups;
  } pace_t;

  // ===========================================================================
  // Scheduler and registers
  // ===========================================================================

  typedef struct packed {
    logic [TagWidth-1:0]           tag;
    logic [TemplateIndexWidth-1:0] template_index;
    template_t                     tmpl;
    logic [DeadlineWidth-1:0]      deadline;
    logic [AxiAddrWidth-1:0]       descriptor_addr;
  } push_t;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    job_status_e         status;
    logic [11:0]         flags;
    logic [SeqWidth:0]   groups;
    logic [15:0]         retries;
    logic [15:0]         failures;
  } completion_t;

  // Completion flags
  localparam int unsigned FlagRetry = 0;
  localparam int unsigned FlagFailed = 1;
  localparam int unsigned FlagLowMu = 2;
  localparam int unsigned FlagDivergence = 3;
  localparam int unsigned FlagFallback = 4;
  localparam int unsigned FlagDeadlineLate = 5;
  localparam int unsigned FlagCovRetry = 6;
  localparam int unsigned FlagCovFailed = 7;


  // ===========================================================================
  // Control, status and events between registers and scheduler
  // ===========================================================================

  typedef struct packed {
    logic [LeadWidth-1:0] sample_lead;
    logic [LeadWidth-1:0] estimate_lead_cholesky;
    logic [LeadWidth-1:0] estimate_lead_neumann;
    logic [LeadWidth-1:0] irc_lead_cholesky;
    logic [LeadWidth-1:0] irc_lead_neumann;
    logic [LeadWidth-1:0] factor_lead;
    logic                 drain;
    logic                 quiesce;
  } ctrl_t;

  localparam logic [LeadWidth-1:0] SampleLeadDefault = 16'd208;
  localparam logic [LeadWidth-1:0] EstimateLeadCholeskyDefault = 16'd1400;
  localparam logic [LeadWidth-1:0] EstimateLeadNeumannDefault = 16'd736;
  localparam logic [LeadWidth-1:0] IrcLeadCholeskyDefault = 16'd1600;
  localparam logic [LeadWidth-1:0] IrcLeadNeumannDefault = 16'd936;
  localparam logic [LeadWidth-1:0] FactorLeadDefault = 16'd192;

  typedef struct packed {
    logic                busy;
    logic                drained;
    logic                quiesced;
    logic [4:0]          queue_count;
    logic [5:0]          outstanding;
    logic [TagWidth-1:0] running_tag;
  } sched_status_t;

  typedef struct packed {
    logic job_done;
    logic job_error;
    logic desc_error;
    logic read_error;
    logic write_error;
    logic deadline_miss;
    logic abort_ignored;
    logic fallback;
    logic retry;
    logic failure;
    logic cov_retry;
    logic cov_fallback;
  } events_t;

  // ===========================================================================
  // DMA streams
  // ===========================================================================

  // Covariance state of a group's span, set by the whitening array. irc is
  // set for a whitened group. A group of a failed span is not whitened.
  typedef struct packed {
    logic       irc;
    logic [1:0] cov_retries;
    logic       cov_failed;
  } irc_status_t;

  typedef struct packed {
    logic [SeqWidth-1:0]          seq;
    logic [AntennaIndexWidth-1:0] row;
    logic                         last;
    irc_status_t                  irc;
    beat16_t                      data;
  } est_beat_t;

  // Covariance beat, in memory order, from the covariance walker
  typedef struct packed {
    logic [SeqWidth-1:0] span;
    logic                last;
    beat16_t             data;
  } cov_beat_t;

  // An L^-1 buffer's contents, published by the covariance factor unit
  typedef struct packed {
    logic [SeqWidth-1:0]             span;
    logic signed [ExponentWidth-1:0] exponent;
    logic [1:0]                      retries;
    logic                            failed;
  } linv_info_t;

  // The H slot of one group of an IRC job is written, from the whitening
  // array. B = b * 2^exponent for a whitened group. norm_shift bounds the
  // growth of the filter amplitude from the whitened filter to the applied
  // one in bits, and is negative when the filter shrinks (Whitening Array
  // Arithmetic). An unwhitened group has both zero.
  typedef struct packed {
    logic [SeqWidth-1:0]             seq;
    logic [HSlotWidth-1:0]           slot;
    logic signed [ExponentWidth-1:0] exponent;
    logic signed [ExponentWidth-1:0] norm_shift;
  } bdone_t;

  // Write beat handed to the write engine, already aligned to memory
  typedef struct packed {
    logic [AxiAddrWidth-1:0] addr;
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    flush;
    logic                    last;
  } wr_beat_t;

  // ===========================================================================
  // Matrix stream, row-serial with valid and ready
  // ===========================================================================

  // divergent, fallback and phi are set by the conditioning monitor, zero before it
  typedef struct packed {
    logic [SeqWidth-1:0]             seq;
    logic                            last_group;
    logic [JobIdWidth-1:0]           job_id;
    logic signed [ExponentWidth-1:0] exponent;
    logic                            divergent;
    logic                            fallback;
    logic [PhiWidth-1:0]             phi;
    irc_status_t                     irc;
  } group_tag_t;

  // cov_retried and cov_failed are set only in the group events of the
  // demapper, from the group's irc_status_t
  typedef struct packed {
    logic          cov_retried;
    logic          cov_failed;
    logic [1:0]    retries;
    logic          failed;
    logic          erased;
    logic          divergent;
    logic          fallback;
    inverse_mode_e mode;
  } group_flags_t;

  // A = a * 2^tag.exponent and G = g * 2^g_exponent, both in squared sample units
  typedef struct packed {
    group_tag_t                      tag;
    logic signed [ExponentWidth-1:0] g_exponent;
    logic [LayerIndexWidth-1:0]      row;
    logic                            last;
    row18_t                          a;
    row18_t                          g;
  } gram_row_t;

  typedef struct packed {
    group_tag_t                   tag;
    group_flags_t                 flags;
    logic [LayerIndexWidth-1:0]   row;
    logic                         last;
    row18_t                       l;
    logic [RinvWidth-1:0]         rinv_mant;
    logic signed [ShiftWidth-1:0] rinv_exp;
  } chol_row_t;

  typedef struct packed {
    group_tag_t                 tag;
    group_flags_t               flags;
    logic [LayerIndexWidth-1:0] row;
    logic                       last;
    row18_t                     k;
  } gain_row_t;

  // Inverse result of one layer, handed to the product stage of the former.
  // Row i carries row i of Y = Es X and of K with the layer's exponent and
  // shift, in the formats of the Filter Former Arithmetic, section 4, and
  // the noise term of a whitened group (section 12).
  typedef struct packed {
    group_tag_t                 tag;
    group_flags_t               flags;
    logic [LayerIndexWidth-1:0] row;
    logic                       last;
    row18_t                     y;
    row18_t                     k;
    logic [ShiftWidth-1:0]      w_exp;
    logic [LayerShiftWidth-1:0] shift;
    logic [MantWidth-1:0]       noise_mant;
    logic [NoiseExpWidth-1:0]   noise_exp;
  } inv_row_t;

  // Product stage result for the per-group SINR
  typedef struct packed {
    group_tag_t                              tag;
    group_flags_t                            flags;
    logic [BankWidth-1:0]                    bank;
    logic [MaxLayers-1:0][ShiftWidth-1:0]    w_exp;
    logic [MaxLayers-1:0][WnormWidth-1:0]    w_norm;
    logic [MaxLayers-1:0][MantWidth-1:0]     noise_mant;
    logic [MaxLayers-1:0][NoiseExpWidth-1:0] noise_exp;
  } filter_info_t;

  // ===========================================================================
  // Filter banks
  // ===========================================================================

  localparam int unsigned CoefPerWrite = 8;
  localparam int unsigned CoefAddrWidth = $clog2(BankCoefs / CoefPerWrite);

  typedef struct packed {
    logic [BankWidth-1:0]       bank;
    logic [CoefAddrWidth-1:0]   addr;
    cplx16_t [CoefPerWrite-1:0] data;
  } coef_write_t;

  typedef struct packed {
    logic [MantWidth-1:0]         scale_mant;
    logic signed [ShiftWidth-1:0] scale_shift;
    logic [15:0]                  llr_mant;
    logic signed [ShiftWidth-1:0] llr_shift;
    logic                         erase;
  } layer_const_t;

  typedef struct packed {
    logic [SeqWidth-1:0]                  seq;
    logic                                 last_group;
    logic [MaxLayers-1:0][ShiftWidth-1:0] w_exp;
    layer_const_t [MaxLayers-1:0]         layer;
    logic [MantWidth-1:0]                 beta_mant;
    logic signed [ShiftWidth-1:0]         beta_shift;
  } group_const_t;

  typedef struct packed {
    logic [BankWidth-1:0] bank;
    group_const_t         consts;
  } commit_t;

  // ===========================================================================
  // RE stream
  // ===========================================================================

  typedef struct packed {
    logic [SymbolWidth-1:0]     symbol;
    logic [SubcarrierWidth-1:0] subcarrier;
    logic [SeqWidth-1:0]        seq;
    logic [BankWidth-1:0]       bank;
    logic                       last_of_chunk;
    logic                       last_of_group;
    logic                       last_of_job;
  } re_tag_t;

  typedef struct packed {
    re_tag_t                 tag;
    cplx40_t [MaxLayers-1:0] z;
  } re_out_t;

  // ===========================================================================
  // AXI4 channels
  // ===========================================================================

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [AxiLenWidth-1:0]  len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic [3:0]              cache;
    logic [2:0]              prot;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } axi_b_t;

  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize64 = 3'd6;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [3:0] bits_per_symbol(modulation_e modulation);
    return {1'b0, modulation, 1'b0} + 4'd2;
  endfunction

  // ===========================================================================
  // Conditioning monitor
  // ===========================================================================

  // Monitor fields of one group, handed to the Neumann unit
  typedef struct packed {
    logic                divergent;
    logic                fallback;
    logic [PhiWidth-1:0] phi;
  } group_check_t;

endpackage
