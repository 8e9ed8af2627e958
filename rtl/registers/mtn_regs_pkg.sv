// =============================================================================
// mtn_regs_pkg.sv
// Register map, fields and template decoding
// =============================================================================

package mtn_regs_pkg;

  import mtn_pkg::*;

  // ===========================================================================
  // Register offsets
  // ===========================================================================

  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegVersion = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegStatus = 12'h00C;
  localparam logic [ApbAddrWidth-1:0] RegIrqEnable = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegIrqStatus = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegSampleLead = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegEstimateLead = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegPushConfig = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegPushDeadline = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegPushDescriptor = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegAbort = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] RegCompletionCount = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegCompletionWord0 = 12'h034;
  localparam logic [ApbAddrWidth-1:0] RegCompletionWord1 = 12'h038;
  localparam logic [ApbAddrWidth-1:0] RegCompletionWord2 = 12'h03C;
  localparam logic [ApbAddrWidth-1:0] RegCompletionPop = 12'h040;
  localparam logic [ApbAddrWidth-1:0] RegJobCount = 12'h044;
  localparam logic [ApbAddrWidth-1:0] RegErrorCount = 12'h048;
  localparam logic [ApbAddrWidth-1:0] RegRetryCount = 12'h04C;
  localparam logic [ApbAddrWidth-1:0] RegFailureCount = 12'h050;
  localparam logic [ApbAddrWidth-1:0] RegFallbackCount = 12'h054;
  localparam logic [ApbAddrWidth-1:0] RegDeadlineMissCount = 12'h058;
  localparam logic [ApbAddrWidth-1:0] RegCovRetryCount = 12'h05C;
  localparam logic [ApbAddrWidth-1:0] RegCovFallbackCount = 12'h060;
  localparam logic [ApbAddrWidth-1:0] RegIrcLead = 12'h064;
  localparam logic [ApbAddrWidth-1:0] RegFactorLead = 12'h068;

  localparam logic [ApbDataWidth-1:0] IdValue = 32'h4D54_4E31;
  localparam logic [ApbDataWidth-1:0] VersionValue = 32'h0001_0001;

  // Templates
  localparam int unsigned TemplateWords = 9;
  localparam int unsigned TemplateWordWidth = $clog2(TemplateWords);
  localparam int unsigned TemplateCommitWord = 15;

  // ===========================================================================
  // Decoded register select
  // ===========================================================================

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_CTRL,
    SEL_STATUS,
    SEL_IRQ_ENABLE,
    SEL_IRQ_STATUS,
    SEL_SAMPLE_LEAD,
    SEL_ESTIMATE_LEAD,
    SEL_PUSH_CONFIG,
    SEL_PUSH_DEADLINE,
    SEL_PUSH_DESCRIPTOR,
    SEL_ABORT,
    SEL_COMPLETION_COUNT,
    SEL_COMPLETION_WORD0,
    SEL_COMPLETION_WORD1,
    SEL_COMPLETION_WORD2,
    SEL_COMPLETION_POP,
    SEL_JOB_COUNT,
    SEL_ERROR_COUNT,
    SEL_RETRY_COUNT,
    SEL_FAILURE_COUNT,
    SEL_FALLBACK_COUNT,
    SEL_DEADLINE_MISS_COUNT,
    SEL_COV_RETRY_COUNT,
    SEL_COV_FALLBACK_COUNT,
    SEL_IRC_LEAD,
    SEL_FACTOR_LEAD,
    SEL_TEMPLATE_WORD,
    SEL_TEMPLATE_COMMIT
  } reg_sel_e;

  // ===========================================================================
  // Field positions
  // ===========================================================================

  // CTRL
  localparam int unsigned CtrlDrainBit = 0;
  localparam int unsigned CtrlQuiesceBit = 1;
  localparam int unsigned CtrlFlushBit = 2;

  // STATUS
  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusDrainedBit = 1;
  localparam int unsigned StatusQuiescedBit = 2;
  localparam int unsigned StatusQueuedLsb = 8;
  localparam int unsigned StatusReservedLsb = 16;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IrqBits = 10;
  localparam int unsigned IrqJobDone = 0;
  localparam int unsigned IrqJobError = 1;
  localparam int unsigned IrqPushRefused = 2;
  localparam int unsigned IrqDescError = 3;
  localparam int unsigned IrqReadError = 4;
  localparam int unsigned IrqWriteError = 5;
  localparam int unsigned IrqDrained = 6;
  localparam int unsigned IrqQuiesced = 7;
  localparam int unsigned IrqAbortIgnored = 8;
  localparam int unsigned IrqDeadlineMiss = 9;

  // ESTIMATE_LEAD, IRC_LEAD and PUSH_CONFIG
  localparam int unsigned LeadNeumannLsb = 16;
  localparam int unsigned PushTagLsb = 16;

  // ===========================================================================
  // Template decoding
  // ===========================================================================

  typedef logic [TemplateWords-1:0][ApbDataWidth-1:0] template_words_t;

  function automatic template_t decode_template(template_words_t words);
    template_t tmpl;
    tmpl.direction          = direction_e'(words[0][0]);
    tmpl.antennas           = antennas_e'(words[0][2:1]);
    tmpl.layers             = words[0][7:3];
    tmpl.group_size         = words[0][11:8];
    tmpl.inverse_mode       = inverse_mode_e'(words[0][14:12]);
    tmpl.neumann_terms      = words[0][16:15];
    tmpl.fallback_enable    = words[0][17];
    tmpl.deadline_flag_only = words[0][18];
    for (int layer = 0; layer < MaxLayers; layer++) begin
      tmpl.modulation[layer] = modulation_e'(words[1][2*layer+:2]);
    end
    tmpl.es            = words[2][15:0];
    tmpl.noise         = words[3];
    tmpl.load_step     = words[4][15:0];
    tmpl.mu_min        = words[4][31:16];
    tmpl.neumann_level = words[5][15:0];
    tmpl.neumann_tau   = words[5][31:16];
    tmpl.llr_scale     = words[6][15:0];
    tmpl.power_target  = words[7];
    tmpl.irc_enable    = words[8][0];
    tmpl.span_length   = words[8][12:8];
    tmpl.cov_load_step = words[8][31:16];
    tmpl.pic_enable    = words[8][1];
    tmpl.prior_scale   = words[6][31:16];
    return tmpl;
  endfunction

endpackage
