// =============================================================================
// mtn_soft_const.sv
// Group average, clamp, roots and reciprocals, one layer a cycle
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_const
  import mtn_pkg::*;
  import mtn_round_pkg::*;
  import mtn_chol_pkg::*;
  import mtn_soft_pkg::*;
  import mtn_soft_lut_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    input  logic         [LayerCountWidth-1:0] layers_i,
    input  logic                               sums_valid_i,
    input  group_sums_t                        sums_i,
    output logic                               sums_ready_o,
    output logic                               write_valid_o,
    output logic         [       SeqWidth-1:0] write_seq_o,
    output logic         [LayerIndexWidth-1:0] write_layer_o,
    output logic                               write_last_o,
    output logic         [     ScaleWidth-1:0] write_scale_o,
    output inv_const_t                         write_inv_o,
    output ratio_const_t                       write_ratio_o
);

  localparam int unsigned HighWidth = SumWidth - 9;
  localparam int unsigned LowWidth = 9;
  localparam int unsigned RecipShiftWidth = 5;
  localparam int unsigned AverageWidth = 26;
  localparam int unsigned SumAllWidth = 44;
  localparam int unsigned SquareWidth = 2 * ScaleWidth;
  localparam int unsigned ExpWidth = 8;
  localparam int unsigned CountMsbWidth = $clog2(ReCountWidth);

  // Table padded to a power of two, so no read can pass the end
  localparam int unsigned CountIndexWidth = ReCountWidth;
  typedef logic [CountWidth-1:0] count_table_t[2**CountIndexWidth];

  function automatic count_table_t pad_table();
    count_table_t padded;
    for (int e = 0; e < 2 ** CountIndexWidth; e++) begin
      padded[e] = (e < CountEntries) ? CountRecip[e] : '0;
    end
    return padded;
  endfunction

  localparam count_table_t CountTable = pad_table();

  // Layer, group and flags carried beside the arithmetic
  typedef struct packed {
    logic [SeqWidth-1:0]        seq;
    logic [LayerIndexWidth-1:0] layer;
    logic                       last;
  } slot_t;

  // ===========================================================================
  // Serializer
  // ===========================================================================

  logic                                     busy_q;
  logic [LayerIndexWidth-1:0]               layer_q;
  logic [       SeqWidth-1:0]               seq_q;
  logic [      MaxLayers-1:0][SumWidth-1:0] sums_q;
  logic [     CountWidth-1:0]               recip_q;
  logic [RecipShiftWidth-1:0]               shift_q;
  logic                                     issue_last;
  logic [  CountMsbWidth-1:0]               count_msb;

  assign issue_last   = busy_q && (LayerCountWidth'(layer_q) == layers_i - 1'b1);
  assign sums_ready_o = !busy_q || issue_last;

  always_comb begin
    count_msb = '0;
    for (int b = 0; b < ReCountWidth; b++) begin
      if (sums_i.count[b]) begin
        count_msb = CountMsbWidth'(b);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      layer_q <= '0;
    end else if (clear_i) begin
      busy_q  <= 1'b0;
      layer_q <= '0;
    end else if (sums_valid_i && sums_ready_o) begin
      busy_q  <= 1'b1;
      layer_q <= '0;
    end else if (issue_last) begin
      busy_q <= 1'b0;
    end else if (busy_q) begin
      layer_q <= layer_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sums_valid_i && sums_ready_o) begin
      seq_q   <= sums_i.seq;
      sums_q  <= sums_i.sums;
      recip_q <= CountTable[sums_i.count];
      shift_q <= RecipShiftWidth'(17 + count_msb);
    end
  end

  // ===========================================================================
  // Average in two partial products
  // ===========================================================================

  logic                        valid_0_q;
  slot_t                       slot_0_q;
  logic  [      HighWidth-1:0] high_0_q;
  logic  [       LowWidth-1:0] low_0_q;
  logic  [     CountWidth-1:0] recip_0_q;
  logic  [RecipShiftWidth-1:0] shift_0_q;

  always_ff @(posedge clk_i) begin
    slot_0_q  <= '{seq: seq_q, layer: layer_q, last: issue_last};
    high_0_q  <= sums_q[layer_q][SumWidth-1:LowWidth];
    low_0_q   <= sums_q[layer_q][LowWidth-1:0];
    recip_0_q <= recip_q;
    shift_0_q <= shift_q;
  end

  logic                             valid_1_q;
  slot_t                            slot_1_q;
  logic  [HighWidth+CountWidth-1:0] high_1_q;
  logic  [ LowWidth+CountWidth-1:0] low_1_q;
  logic  [     RecipShiftWidth-1:0] shift_1_q;

  always_ff @(posedge clk_i) begin
    slot_1_q  <= slot_0_q;
    high_1_q  <= high_0_q * recip_0_q;
    low_1_q   <= low_0_q * recip_0_q;
    shift_1_q <= shift_0_q;
  end

  // The sum of the parts fits 44 bits by range
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SelectWidth-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign product = select_add4(
      SelectWidth'(high_1_q) << LowWidth,
      SelectWidth'(low_1_q),
      SelectWidth'(1) << (shift_1_q - 1'b1),
      '0,
      2'b00
  );

  logic                        valid_sum_q;
  slot_t                       slot_sum_q;
  logic  [    SumAllWidth-1:0] sum_q;
  logic  [RecipShiftWidth-1:0] shift_sum_q;

  always_ff @(posedge clk_i) begin
    slot_sum_q  <= slot_1_q;
    sum_q       <= SumAllWidth'(product);
    shift_sum_q <= shift_1_q;
  end

  logic                     valid_2_q;
  slot_t                    slot_2_q;
  logic  [AverageWidth-1:0] average_2_q;
  // The average lies below 2^26 by range
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ SumAllWidth-1:0] shifted_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shifted_sum = sum_q >> shift_sum_q;

  always_ff @(posedge clk_i) begin
    slot_2_q    <= slot_sum_q;
    average_2_q <= AverageWidth'(shifted_sum);
  end

  // ===========================================================================
  // Clamp to [E_min, Es]
  // ===========================================================================

  logic                 valid_3_q;
  slot_t                slot_3_q;
  logic                 one_3_q;
  logic  [RhoWidth-1:0] rho_3_q;

  always_ff @(posedge clk_i) begin
    slot_3_q <= slot_2_q;
    one_3_q  <= (average_2_q >= AverageWidth'(RhoOne));
    if (average_2_q >= AverageWidth'(RhoOne)) begin
      rho_3_q <= RhoOne;
    end else if (average_2_q < AverageWidth'(RhoMin)) begin
      rho_3_q <= RhoMin;
    end else begin
      rho_3_q <= RhoWidth'(average_2_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_0_q   <= 1'b0;
      valid_1_q   <= 1'b0;
      valid_sum_q <= 1'b0;
      valid_2_q   <= 1'b0;
      valid_3_q   <= 1'b0;
    end else if (clear_i) begin
      valid_0_q   <= 1'b0;
      valid_1_q   <= 1'b0;
      valid_sum_q <= 1'b0;
      valid_2_q   <= 1'b0;
      valid_3_q   <= 1'b0;
    end else begin
      valid_0_q   <= busy_q;
      valid_1_q   <= valid_0_q;
      valid_sum_q <= valid_1_q;
      valid_2_q   <= valid_sum_q;
      valid_3_q   <= valid_2_q;
    end
  end

  // ===========================================================================
  // Roots of 4 rho, as a Cholesky pivot with 32 fraction bits
  // ===========================================================================

  logic                             root_valid;
  logic        [     MantWidth-1:0] root_sqrt;
  logic        [     RinvWidth-1:0] root_rsqrt;
  logic signed [    ShiftWidth-1:0] root_exp;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [RootShiftWidth-1:0] root_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  mtn_chol_root u_root (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .valid_i    (valid_3_q),
      .pivot_i    (AccWidth'(rho_3_q) << 18),
      .shift_o    (root_shift),
      .valid_o    (root_valid),
      .sqrt_o     (root_sqrt),
      .rsqrt_o    (root_rsqrt),
      .rsqrt_exp_o(root_exp)
  );

  slot_t [RootStages-1:0] slot_d;
  logic  [RootStages-1:0] one_d;

  always_ff @(posedge clk_i) begin
    slot_d <= {slot_d[RootStages-2:0], slot_3_q};
    one_d  <= {one_d[RootStages-2:0], one_3_q};
  end

  // ===========================================================================
  // 1/s from the inverse root
  // ===========================================================================

  logic                         valid_4_q;
  slot_t                        slot_4_q;
  logic                         one_4_q;
  logic        [ScaleWidth-1:0] scale_4_q;
  logic        [ScaleWidth-1:0] inv_mant_4_q;
  logic signed [  ExpWidth-1:0] inv_exp_4_q;
  logic        [ScaleWidth-1:0] inv_mant;
  logic signed [  ExpWidth-1:0] inv_exp;

  // nrm of the inverse root, which lies in [2^16, 2^18)
  always_comb begin
    if (root_rsqrt[RinvWidth-1]) begin
      inv_mant = root_rsqrt;
      inv_exp  = ExpWidth'(root_exp) + ExpWidth'(1);
    end else if (root_rsqrt[RinvWidth-2]) begin
      inv_mant = root_rsqrt << 1;
      inv_exp  = ExpWidth'(root_exp);
    end else begin
      inv_mant = root_rsqrt << 2;
      inv_exp  = ExpWidth'(root_exp) - ExpWidth'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    slot_4_q     <= slot_d[RootStages-1];
    one_4_q      <= one_d[RootStages-1];
    scale_4_q    <= root_sqrt;
    inv_mant_4_q <= inv_mant;
    inv_exp_4_q  <= inv_exp;
  end

  // ===========================================================================
  // Es / Ebar as the square of 1/s
  // ===========================================================================

  localparam int unsigned SquarePartWidth = ScaleWidth + SplitBit;

  logic                              valid_p_q;
  slot_t                             slot_p_q;
  logic                              one_p_q;
  logic        [     ScaleWidth-1:0] scale_p_q;
  logic        [     ScaleWidth-1:0] inv_mant_p_q;
  logic signed [       ExpWidth-1:0] inv_exp_p_q;
  logic        [SquarePartWidth-1:0] square_high_p_q;
  logic        [SquarePartWidth-1:0] square_low_p_q;

  always_ff @(posedge clk_i) begin
    slot_p_q        <= slot_4_q;
    one_p_q         <= one_4_q;
    scale_p_q       <= scale_4_q;
    inv_mant_p_q    <= inv_mant_4_q;
    inv_exp_p_q     <= inv_exp_4_q;
    square_high_p_q <= inv_mant_4_q * inv_mant_4_q[ScaleWidth-1:SplitBit];
    square_low_p_q  <= inv_mant_4_q * inv_mant_4_q[SplitBit-1:0];
  end

  logic                          valid_5_q;
  slot_t                         slot_5_q;
  logic                          one_5_q;
  logic        [ ScaleWidth-1:0] scale_5_q;
  logic        [ ScaleWidth-1:0] inv_mant_5_q;
  logic signed [   ExpWidth-1:0] inv_exp_5_q;
  logic        [SquareWidth-1:0] square_5_q;
  // The square of an 18-bit mantissa fits 36 bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [SelectWidth-1:0] square_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign square_sum = select_add(
      SelectWidth'(square_high_p_q) << SplitBit, SelectWidth'(square_low_p_q), 1'b0
  );

  always_ff @(posedge clk_i) begin
    slot_5_q     <= slot_p_q;
    one_5_q      <= one_p_q;
    scale_5_q    <= scale_p_q;
    inv_mant_5_q <= inv_mant_p_q;
    inv_exp_5_q  <= inv_exp_p_q;
    square_5_q   <= SquareWidth'(square_sum);
  end

  logic        [ScaleWidth-1:0] ratio_mant;
  logic signed [  ExpWidth-1:0] ratio_exp;

  // The square of a mantissa in [2^17, 2^18) lies in [2^34, 2^36)
  always_comb begin
    if (square_5_q[SquareWidth-1]) begin
      ratio_mant = ScaleWidth'(square_5_q >> 18);
      ratio_exp  = ExpWidth'(18) + (inv_exp_5_q <<< 1) - ExpWidth'(17);
    end else begin
      ratio_mant = ScaleWidth'(square_5_q >> 17);
      ratio_exp  = ExpWidth'(17) + (inv_exp_5_q <<< 1) - ExpWidth'(17);
    end
  end

  // ===========================================================================
  // Store write, exactly one at the ceiling
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_4_q     <= 1'b0;
      valid_p_q     <= 1'b0;
      valid_5_q     <= 1'b0;
      write_valid_o <= 1'b0;
    end else if (clear_i) begin
      valid_4_q     <= 1'b0;
      valid_p_q     <= 1'b0;
      valid_5_q     <= 1'b0;
      write_valid_o <= 1'b0;
    end else begin
      valid_4_q     <= root_valid;
      valid_p_q     <= valid_4_q;
      valid_5_q     <= valid_p_q;
      write_valid_o <= valid_5_q;
    end
  end

  always_ff @(posedge clk_i) begin
    write_seq_o   <= slot_5_q.seq;
    write_layer_o <= slot_5_q.layer;
    write_last_o  <= slot_5_q.last;
    if (one_5_q) begin
      write_scale_o <= ConstOne;
      write_inv_o   <= InvOne;
      write_ratio_o <= RatioOne;
    end else begin
      write_scale_o <= scale_5_q;
      write_inv_o   <= '{mant: inv_mant_5_q, exp: InvExpWidth'(inv_exp_5_q)};
      write_ratio_o <= '{mant: ratio_mant, exp: RatioExpWidth'(ratio_exp)};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(const_count_range,
              sums_valid_i |-> (sums_i.count != '0) && (sums_i.count <= ReCountWidth'(MaxRes)))
  `MTN_ASSERT(const_layers, busy_q |-> (layers_i != '0))
  `MTN_ASSERT(const_average_range, valid_2_q |-> (average_2_q < AverageWidth'(1 << 25)))
  `MTN_ASSERT(const_rsqrt_range, valid_4_q && !one_4_q |-> inv_mant_4_q[ScaleWidth-1])
  `MTN_ASSERT(const_inv_exp_range,
              valid_5_q && !one_5_q |-> (inv_exp_5_q >= 0) && (inv_exp_5_q <= 5))
  `MTN_ASSERT(const_ratio_exp_range,
              valid_5_q && !one_5_q |-> (ratio_exp >= 0) && (ratio_exp <= 10))
  `MTN_ASSERT(
      const_scale_range,
      valid_5_q && !one_5_q |-> (scale_5_q >= ScaleWidth'(1 << 12)) && (scale_5_q < ConstOne))
  `MTN_ASSERT(const_root_valid, root_valid |-> $past(valid_3_q, RootStages))
  `MTN_ASSERT_KNOWN(const_write_known, write_valid_o)

endmodule
