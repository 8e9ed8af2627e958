// =============================================================================
// mtn_norm_samples.sv
// Antenna sample scaling, rounding and write beats
// =============================================================================

`include "mtn_assert.svh"

module mtn_norm_samples
  import mtn_pkg::*;
  import mtn_norm_pkg::*;
#(
    localparam int unsigned Stages = 7
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     clear_i,
    input logic     start_i,
    input job_ctx_t job_ctx_i,

    // Antenna blocks from the filter application
    input  logic                          re_valid_i,
    input  re_out_t                       re_i,
    input  logic         [BlockWidth-1:0] re_block_i,
    input  logic                          re_last_block_i,
    output logic                          re_ready_o,
    input  group_const_t                  bank_const_i        [FilterBanks],
    output logic                          bank_release_valid_o,
    output logic         [ BankWidth-1:0] bank_release_o,

    // Sample beats
    output logic     wr_valid_o,
    output wr_beat_t wr_o,
    input  logic     wr_ready_i
);

  localparam int unsigned ChunkWidth = 16;
  localparam int unsigned BlockBytes = AxiBeatBytes;

  typedef struct packed {
    logic [AxiAddrWidth-1:0] addr;
    logic                    flush;
    logic                    last;
  } beat_tag_t;

  typedef struct packed {
    logic signed [ShiftedWidth-1:0] q;
    logic signed [ShiftedWidth-1:0] i;
  } shifted_t;

  typedef struct packed {
    logic signed [ScaledWidth-1:0] q;
    logic signed [ScaledWidth-1:0] i;
  } scaled_t;

  typedef struct packed {
    logic signed [HighProd-1:0] q;
    logic signed [HighProd-1:0] i;
  } high_prod_t;

  typedef struct packed {
    logic [LowProd-1:0] q;
    logic [LowProd-1:0] i;
  } low_prod_t;

  // v_high * beta_mant in two partial products, at bit 9 of the mantissa
  typedef struct packed {
    logic signed [HighWidth+MantHigh:0] q;
    logic signed [HighWidth+MantHigh:0] i;
  } part_high_t;

  typedef struct packed {
    logic signed [HighWidth+SplitLow:0] q;
    logic signed [HighWidth+SplitLow:0] i;
  } part_low_t;

  typedef struct packed {
    logic signed [HighWidth-1:0] q;
    logic signed [HighWidth-1:0] i;
  } upper_t;

  // ===========================================================================
  // Flow
  // ===========================================================================

  logic                   active_q;
  logic                   advance;
  logic                   re_take;
  logic      [Stages-1:0] valid_q;
  beat_tag_t              beat_tag_q[Stages];

  // No block is taken while the unit is in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // The whole pipe moves when its output register is free or taken
  assign advance    = !valid_q[Stages-1] || wr_ready_i;
  assign re_ready_o = advance && active_q;
  assign re_take    = re_valid_i && re_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-2:0], re_take};
    end
  end

  // ===========================================================================
  // Beat addresses
  // ===========================================================================

  logic      [AxiAddrWidth-1:0] beat_addr_q;
  logic      [AxiAddrWidth-1:0] chunk_start_q;
  logic      [AxiAddrWidth-1:0] group_start_q;
  logic      [AxiAddrWidth-1:0] stride_q;
  logic      [  ChunkWidth-1:0] chunk_length_q;
  logic      [  ChunkWidth-1:0] chunk_next;
  beat_tag_t                    entry;

  assign chunk_next = chunk_length_q + ChunkWidth'(BlockBytes);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_addr_q    <= '0;
      chunk_start_q  <= '0;
      group_start_q  <= '0;
      stride_q       <= '0;
      chunk_length_q <= '0;
    end else if (start_i) begin
      beat_addr_q    <= job_ctx_i.desc.output_base;
      chunk_start_q  <= job_ctx_i.desc.output_base;
      group_start_q  <= job_ctx_i.desc.output_base;
      stride_q       <= job_ctx_i.desc.output_stride;
      chunk_length_q <= '0;
    end else if (re_take) begin
      if (re_last_block_i && re_i.tag.last_of_group) begin
        beat_addr_q    <= group_start_q + AxiAddrWidth'(chunk_next);
        chunk_start_q  <= group_start_q + AxiAddrWidth'(chunk_next);
        group_start_q  <= group_start_q + AxiAddrWidth'(chunk_next);
        chunk_length_q <= '0;
      end else if (re_last_block_i && re_i.tag.last_of_chunk) begin
        beat_addr_q    <= chunk_start_q + stride_q;
        chunk_start_q  <= chunk_start_q + stride_q;
        chunk_length_q <= '0;
      end else begin
        beat_addr_q    <= beat_addr_q + AxiAddrWidth'(BlockBytes);
        chunk_length_q <= chunk_next;
      end
    end
  end

  assign entry.addr  = beat_addr_q;
  assign entry.flush = re_last_block_i && re_i.tag.last_of_chunk;
  assign entry.last  = re_last_block_i && re_i.tag.last_of_job;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      beat_tag_q[0] <= entry;
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        beat_tag_q[stage] <= beat_tag_q[stage-1];
      end
    end
  end

  // ===========================================================================
  // Bank constants and release
  // ===========================================================================

  // The constants are read once as the block enters and travel with it, so
  // the bank is free once the group's last block is in. The multiplier input
  // is copied per lane and kept, because one register reached 96 multipliers
  // and its fan-out missed the clock.
  logic         [ BetaWidth-1:0] mant0_q;
  logic         [ BetaWidth-1:0] mant1_q;
  (* keep *)logic         [ BetaWidth-1:0] mant2_q         [Lanes];
  logic signed  [ShiftWidth-1:0] shift0_q;
  group_const_t                  entry_const;
  logic                          release_valid_q;
  logic         [ BankWidth-1:0] release_bank_q;

  always_comb begin
    unique case (re_i.tag.bank)
      2'd1:    entry_const = bank_const_i[1];
      2'd2:    entry_const = bank_const_i[2];
      default: entry_const = bank_const_i[0];
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      mant0_q  <= BetaWidth'(entry_const.beta_mant);
      shift0_q <= entry_const.beta_shift;
      mant1_q  <= mant0_q;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        mant2_q[lane] <= mant1_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
      release_bank_q  <= '0;
    end else if (clear_i) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= re_take && re_last_block_i && re_i.tag.last_of_group;
      release_bank_q  <= re_i.tag.bank;
    end
  end

  assign bank_release_valid_o = release_valid_q;
  assign bank_release_o       = release_bank_q;

  // ===========================================================================
  // Scaling
  // ===========================================================================

  cplx40_t    [Lanes-1:0] acc0_q;
  shifted_t   [Lanes-1:0] shifted1_q;
  scaled_t    [Lanes-1:0] scaled2_q;
  part_high_t [Lanes-1:0] part_high3_q;
  part_low_t  [Lanes-1:0] part_low3_q;
  low_prod_t  [Lanes-1:0] low3_q;
  high_prod_t [Lanes-1:0] high4_q;
  low_prod_t  [Lanes-1:0] low4_q;
  upper_t     [Lanes-1:0] upper5_q;
  logic       [Lanes-1:0] carry_i5_q;
  logic       [Lanes-1:0] carry_q5_q;
  cplx16_t    [Lanes-1:0] sample6_q;

  // Stage 0, the block
  always_ff @(posedge clk_i) begin
    if (advance) begin
      acc0_q <= re_i.z[Lanes-1:0];
    end
  end

  // Stage 1, shift by beta_shift - 1 with a 28-bit clamp
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        shifted1_q[lane].i <= shift_half(acc0_q[lane].i, shift0_q);
        shifted1_q[lane].q <= shift_half(acc0_q[lane].q, shift0_q);
      end
    end
  end

  // Stage 2, last rounding bit and sat27
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        scaled2_q[lane].i <= round_half(shifted1_q[lane].i);
        scaled2_q[lane].q <= round_half(shifted1_q[lane].q);
      end
    end
  end

  // Stage 3, v * beta_mant in 18 x 9 partial products
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        part_high3_q[lane].i <= $signed(
            scaled2_q[lane].i[ScaledWidth-1:SplitLow]
        ) * $signed(
            {1'b0, mant2_q[lane][BetaWidth-1:SplitLow]}
        );
        part_high3_q[lane].q <= $signed(
            scaled2_q[lane].q[ScaledWidth-1:SplitLow]
        ) * $signed(
            {1'b0, mant2_q[lane][BetaWidth-1:SplitLow]}
        );
        part_low3_q[lane].i <= $signed(
            scaled2_q[lane].i[ScaledWidth-1:SplitLow]
        ) * $signed(
            {1'b0, mant2_q[lane][SplitLow-1:0]}
        );
        part_low3_q[lane].q <= $signed(
            scaled2_q[lane].q[ScaledWidth-1:SplitLow]
        ) * $signed(
            {1'b0, mant2_q[lane][SplitLow-1:0]}
        );
        low3_q[lane].i <= scaled2_q[lane].i[SplitLow-1:0] * mant2_q[lane];
        low3_q[lane].q <= scaled2_q[lane].q[SplitLow-1:0] * mant2_q[lane];
      end
    end
  end

  // Stage 4, v_high * beta_mant
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        high4_q[lane].i <= (HighProd'(part_high3_q[lane].i) <<< SplitLow) +
                           HighProd'(part_low3_q[lane].i);
        high4_q[lane].q <= (HighProd'(part_high3_q[lane].q) <<< SplitLow) +
                           HighProd'(part_low3_q[lane].q);
        low4_q[lane] <= low3_q[lane];
      end
    end
  end

  // Stage 5, the carry of the low 18 bits into the rounded result. With
  // the rounding constant 2^26 the low addend is (low >> 9) | 2^17.
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        upper5_q[lane].i <= HighWidth'($signed(high4_q[lane].i) >>> CarryBits);
        upper5_q[lane].q <= HighWidth'($signed(high4_q[lane].q) >>> CarryBits);
        carry_i5_q[lane] <= carry_out(
            high4_q[lane].i[CarryBits-1:0], low4_q[lane].i[LowProd-1:SplitLow]
        );
        carry_q5_q[lane] <= carry_out(
            high4_q[lane].q[CarryBits-1:0], low4_q[lane].q[LowProd-1:SplitLow]
        );
      end
    end
  end

  // Stage 6, sat16 into the write beat
  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        sample6_q[lane].i <= sat_sample(
            (HighWidth + 1)'(upper5_q[lane].i) + (HighWidth + 1)'(carry_i5_q[lane])
        );
        sample6_q[lane].q <= sat_sample(
            (HighWidth + 1)'(upper5_q[lane].q) + (HighWidth + 1)'(carry_q5_q[lane])
        );
      end
    end
  end

  // Carry out of high[17:0] + ((low >> 9) | 2^17)
  function automatic logic carry_out(logic [CarryBits-1:0] high_low, logic [CarryBits-2:0] low_top);
    logic [CarryBits:0] sum;
    sum = (CarryBits + 1)'(high_low) + (CarryBits + 1)'({1'b1, low_top});
    return sum[CarryBits];
  endfunction

  assign wr_valid_o = valid_q[Stages-1];
  assign wr_o.addr  = beat_tag_q[Stages-1].addr;
  assign wr_o.data  = AxiDataWidth'(sample6_q);
  assign wr_o.strb  = '1;
  assign wr_o.flush = beat_tag_q[Stages-1].flush;
  assign wr_o.last  = beat_tag_q[Stages-1].last;

  // ===========================================================================
  // Checks
  // ===========================================================================

  // The hold checks excuse a clear, which empties the pipe
  `MTN_ASSERT(samples_out_hold, wr_valid_o && !wr_ready_i && !clear_i |=> (wr_valid_o && $stable
                                (wr_o)) || clear_i)
  `MTN_ASSERT_KNOWN(samples_ready_known, re_ready_o)
  `MTN_ASSERT_KNOWN(samples_release_known, bank_release_valid_o)
  `MTN_ASSERT(samples_bank_range, re_take |-> 32'(re_i.tag.bank) < FilterBanks)
  `MTN_ASSERT(samples_mant_range, re_take |-> entry_const.beta_mant < MantWidth'(1 << BetaWidth))
  `MTN_COVER(samples_stall, re_valid_i && !re_ready_o)

`ifndef SYNTHESIS
  // Incremental beat address against the direct product
  logic [AxiAddrWidth-1:0] expected_addr;
  assign expected_addr = job_ctx_i.desc.output_base
                       + AxiAddrWidth'(re_i.tag.symbol) * job_ctx_i.desc.output_stride
                       + AxiAddrWidth'(re_i.tag.subcarrier) * AxiAddrWidth'({job_ctx_i.antenna_count, 2'b0})
                       + AxiAddrWidth'({re_block_i, 6'b0});

  always_ff @(posedge clk_i) begin
    if (rst_ni && re_take && !start_i) begin
      samples_address :
      assert (beat_addr_q == expected_addr)
      else $error("sample beat address %08h, expected %08h", beat_addr_q, expected_addr);
    end
  end
`endif

endmodule
