// =============================================================================
// dma_tb_pkg.sv
// DMA testbench patterns and job settings
// =============================================================================

package dma_tb_pkg;

  import mtn_pkg::*;

  localparam int unsigned Latency = 200;
  localparam int unsigned HoldLimit = 8;
  localparam int unsigned AbortSlack = 9;
  localparam longint Watchdog = 400_000;
  localparam int unsigned SkidWait = 400;
  localparam int unsigned SkidAttempts = 8;

  // Cycles without a beat on any stream after which a job counts as hung
  localparam int unsigned StallCycles = 20_000;

  // Bursts that each read master must have in flight at once in the
  // estimate-bound job against the fixed latency
  localparam int unsigned MinBurstsInFlight = 16;

  // Clock period in time units, and the cycles from a covariance span
  // falling due to the point where no estimate burst may pass it
  localparam int unsigned ClockPeriod = 2;
  localparam int unsigned DueCycles = 2;

  // Group starts of a span that may still reach AR after a restart of its
  // factorization, one already admitted to the read engine and one on the
  // walker's handshake
  localparam int unsigned RestartStarts = 2;

  // A lead register written with zero acts as a lead of one beat
  function automatic int unsigned lead_beats(int unsigned lead);
    return (lead == 0) ? 1 : lead;
  endfunction

  // ===========================================================================
  // Memory patterns
  // ===========================================================================

  function automatic logic [31:0] pattern_word(logic [31:0] addr);
    return (addr * 32'h9e37_79b1) ^ 32'h5a17_c3e9;
  endfunction

  function automatic logic [AxiDataWidth-1:0] pattern_beat(logic [31:0] addr);
    logic [AxiDataWidth-1:0] beat;
    for (int word = 0; word < AxiDataWidth / 32; word++) begin
      beat[word*32+:32] = pattern_word(addr + 32'(4 * word));
    end
    return beat;
  endfunction

  function automatic logic [7:0] pattern_byte(logic [31:0] addr);
    logic [31:0] mix;
    mix = (addr * 32'h0101_0f1b) ^ (addr >> 11);
    return mix[15:8];
  endfunction

  // Read error injection, a function of the beat address and a per-job salt
  function automatic bit error_at(logic [31:0] addr, int unsigned salt);
    logic [31:0] mix;
    if (salt == 0) begin
      return 1'b0;
    end
    mix = ((addr >> 6) * 32'h2c9c_2d35) ^ salt;
    return (mix[13:8] == 6'd5);
  endfunction

  // Error responses limited to one address window
  function automatic bit error_within(logic [31:0] addr, int unsigned salt, logic [31:0] low,
                                      logic [31:0] high);
    return error_at(addr, salt) && (addr >= low) && (addr <= high);
  endfunction

  // Covariance beats of one span, counted row by row from the layout
  function automatic int unsigned covariance_beats(int unsigned antennas);
    int unsigned beats;
    beats = 0;
    for (int unsigned row = 0; row < antennas; row++) beats += (row + 16) / 16;
    return beats;
  endfunction

  // Group interval of the whitening array, 2 B_N + 13 cycles for B_N = 16,
  // 48 or 160 issues, taken up to the next multiple of 16
  function automatic int unsigned whiten_interval(int unsigned antennas);
    case (antennas)
      32:      return 112;
      64:      return 336;
      default: return 48;
    endcase
  endfunction

  // Least cycles between two group starts, 16M, or in an IRC job the longer
  // of 16M and the whitening interval
  function automatic int unsigned group_spacing(int unsigned antennas, int unsigned layers,
                                                bit irc);
    int unsigned spacing;
    spacing = 16 * layers;
    if (irc && (whiten_interval(antennas) > spacing)) spacing = whiten_interval(antennas);
    return spacing;
  endfunction

  // ===========================================================================
  // Job settings
  // ===========================================================================

  typedef struct {
    string         name;
    int unsigned   antennas;
    int unsigned   group_size;
    int unsigned   layers;
    int unsigned   symbols;
    int unsigned   subcarriers;
    int unsigned   record_bytes;
    logic [31:0]   sample_base;
    logic [31:0]   sample_stride;
    logic [31:0]   estimate_base;
    logic [31:0]   group_stride;
    logic [31:0]   output_base;
    logic [31:0]   output_stride;
    logic [31:0]   report_base;
    int unsigned   sample_lead;
    int unsigned   estimate_lead;
    inverse_mode_e mode;
    bit            fallback;
    bit            reorder;
    int unsigned   ready_pct;
    int unsigned   consume_pct;
    int unsigned   write_pct;
    int unsigned   flush_pct;
    int unsigned   error_salt;
    bit            write_error;
    bit            strict;
    logic [31:0]   error_low;
    logic [31:0]   error_high;
    bit            irc;
    int unsigned   span_length;
    logic [31:0]   covariance_base;
    logic [31:0]   span_stride;
    int unsigned   irc_lead;
    int unsigned   factor_lead;
    int unsigned   factor_min;
    int unsigned   factor_max;
    int unsigned   retry_per_mille;
    bit            retry_in_gate;
    bit            hold_ar_in_gate;
    int unsigned   cov_ready_pct;
  } job_cfg_t;

  // Engines whose AR or AW skid entry an abort must find full
  typedef struct packed {
    logic sample;
    logic estimate;
    logic write;
  } skid_set_t;

endpackage
