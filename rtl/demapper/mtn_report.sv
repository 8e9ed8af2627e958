// =============================================================================
// mtn_report.sv
// Group report beat and its queue
// =============================================================================

`include "mtn_assert.svh"

module mtn_report
  import mtn_pkg::*;
  import mtn_demap_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic         [AxiAddrWidth-1:0]               report_base_i,
    input  logic                                          push_i,
    input  group_tag_t                                    tag_i,
    input  group_flags_t                                  flags_i,
    input  logic         [   MaxLayers-1:0]               erase_mask_i,
    input  logic         [   MaxLayers-1:0][SinrCode-1:0] sinr_i,
    output logic                                          space_o,

    output logic     wr_rep_valid_o,
    output wr_beat_t wr_rep_o,
    input  logic     wr_rep_ready_i,
    output logic     last_done_o
);

  localparam int unsigned Depth = 2;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned SinrByte = 16;
  localparam int unsigned IrcByte = 48;

  wr_beat_t                   beat;
  logic     [BeatBytes*8-1:0] data;
  logic     [ CountWidth-1:0] count;
  logic                       push_ready;

  // Beat layout
  always_comb begin
    data        = '0;
    data[15:0]  = 16'(tag_i.seq);
    data[18:16] = flags_i.mode;
    data[19]    = flags_i.fallback;
    data[21:20] = flags_i.retries;
    data[22]    = flags_i.failed;
    data[23]    = flags_i.divergent;
    data[31:24] = tag_i.exponent;
    data[47:32] = erase_mask_i;
    data[63:48] = tag_i.phi;
    for (int i = 0; i < MaxLayers; i++) begin
      data[(SinrByte+2*i)*8+:SinrCode] = sinr_i[i];
    end
    data[IrcByte*8]      = tag_i.irc.irc;
    data[IrcByte*8+1+:2] = tag_i.irc.cov_retries;
    data[IrcByte*8+3]    = tag_i.irc.cov_failed;
  end

  assign beat.addr  = report_base_i + AxiAddrWidth'({tag_i.seq, 6'b0});
  assign beat.data  = data;
  assign beat.strb  = '1;
  assign beat.flush = 1'b1;
  assign beat.last  = tag_i.last_group;

  assign space_o    = (count < CountWidth'(Depth));

  mtn_fifo #(
      .Width($bits(wr_beat_t)),
      .Depth(Depth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (push_i),
      .in_ready_o (push_ready),
      .in_data_i  (beat),
      .out_valid_o(wr_rep_valid_o),
      .out_ready_i(wr_rep_ready_i),
      .out_data_o (wr_rep_o),
      .count_o    (count)
  );

  assign last_done_o = wr_rep_valid_o && wr_rep_ready_i && wr_rep_o.last;

  `MTN_ASSERT(report_no_overflow, push_i |-> push_ready)
  `MTN_ASSERT_HANDSHAKE(report_out, wr_rep_valid_o, wr_rep_ready_i, wr_rep_o)
  `MTN_ASSERT_KNOWN(report_valid_known, wr_rep_valid_o)

endmodule
