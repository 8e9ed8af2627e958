// =============================================================================
// mtn_sched_pkg.sv
// Scheduler states and descriptor decoding
// =============================================================================

package mtn_sched_pkg;

  import mtn_pkg::*;

  typedef enum logic [3:0] {
    SCHED_IDLE,
    SCHED_FETCH,
    SCHED_WAIT,
    SCHED_CHECK,
    SCHED_GEOMETRY,
    SCHED_START,
    SCHED_RUN,
    SCHED_ABORT,
    SCHED_FINISH
  } sched_state_e;

  localparam int unsigned RecordWidth = 8;
  localparam int unsigned DescWordWidth = 32;
  localparam int unsigned AlignBits = 6;

  function automatic logic [DescWordWidth-1:0] desc_word(logic [AxiDataWidth-1:0] beat,
                                                         int unsigned index);
    return beat[DescWordWidth*index+:DescWordWidth];
  endfunction

  function automatic descriptor_t decode_descriptor(logic [AxiDataWidth-1:0] beat);
    descriptor_t desc;
    desc.first_subcarrier = beat[DescWordWidth*DescWordCount+:SubcarrierWidth];
    desc.subcarrier_count = beat[DescWordWidth*DescWordCount+16+:SubcarrierWidth];
    desc.symbol_count     = beat[DescWordWidth*DescWordSymbols+:SymbolWidth];
    desc.sample_base      = desc_word(beat, DescWordSampleBase);
    desc.sample_stride    = desc_word(beat, DescWordSampleStr);
    desc.estimate_base    = desc_word(beat, DescWordEstBase);
    desc.group_stride     = desc_word(beat, DescWordEstStr);
    desc.output_base      = desc_word(beat, DescWordOutBase);
    desc.output_stride    = desc_word(beat, DescWordOutStr);
    desc.report_base      = desc_word(beat, DescWordReportBase);
    desc.covariance_base  = desc_word(beat, DescWordCovBase);
    desc.span_stride      = desc_word(beat, DescWordSpanStr);
    return desc;
  endfunction

  function automatic logic [AntennaIndexWidth:0] antennas_to_count(antennas_e antennas);
    unique case (antennas)
      ANT_16:  return (AntennaIndexWidth + 1)'(16);
      ANT_32:  return (AntennaIndexWidth + 1)'(32);
      ANT_64:  return (AntennaIndexWidth + 1)'(64);
      default: return '0;
    endcase
  endfunction

endpackage
