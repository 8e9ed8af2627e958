// =============================================================================
// mtn_cmac.sv
// Complex multiply and adder tree, one register per step
// =============================================================================

`include "mtn_assert.svh"

module mtn_cmac
  import mtn_former_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter  int unsigned Outputs      = 16,
    parameter  int unsigned SumTerms     = 4,
    parameter  int unsigned AWidth       = 18,
    parameter  int unsigned BWidth       = 18,
    parameter  bit          ConjB        = 1'b0,
    parameter  bit          SharedB      = 1'b0,
    parameter  bit          WideLevels   = 1'b0,
    localparam int unsigned PartialWidth = AWidth + BWidth,
    localparam int unsigned Levels       = $clog2(SumTerms),
    localparam int unsigned SumWidth     = PartialWidth + 1 + Levels
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             load_i,
    input  logic [Outputs-1:0][  SumTerms-1:0][2*AWidth-1:0] a_i,
    input  logic [Outputs-1:0][  SumTerms-1:0][2*BWidth-1:0] b_i,
    output logic [Outputs-1:0][2*SumWidth-1:0]               sum_o
);

  localparam int unsigned BCopies = SharedB ? 1 : Outputs;

  typedef struct packed {
    logic signed [PartialWidth-1:0] rr;
    logic signed [PartialWidth-1:0] qq;
    logic signed [PartialWidth-1:0] rq;
    logic signed [PartialWidth-1:0] qr;
  } partial_t;

  typedef struct packed {
    logic signed [SumWidth-1:0] q;
    logic signed [SumWidth-1:0] i;
  } cplx_sum_t;

  // ===========================================================================
  // Operand registers
  // ===========================================================================

  // Every multiplier has its own operand registers, which keeps the fan-out
  // of a shared scalar off the multiply path. Synthesis would join the copies
  // that load the same value, so they are kept.
  (* keep *)logic signed [AWidth-1:0] a_re_q[Outputs][SumTerms];
  (* keep *)logic signed [AWidth-1:0] a_im_q[Outputs][SumTerms];
  (* keep *)logic signed [BWidth-1:0] b_re_q[BCopies][SumTerms];
  (* keep *)logic signed [BWidth-1:0] b_im_q[BCopies][SumTerms];

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int out = 0; out < Outputs; out++) begin
        for (int term = 0; term < SumTerms; term++) begin
          a_re_q[out][term] <= a_i[out][term][AWidth-1:0];
          a_im_q[out][term] <= a_i[out][term][2*AWidth-1:AWidth];
        end
      end
      for (int copy = 0; copy < BCopies; copy++) begin
        for (int term = 0; term < SumTerms; term++) begin
          b_re_q[copy][term] <= b_i[copy][term][BWidth-1:0];
          b_im_q[copy][term] <= b_i[copy][term][2*BWidth-1:BWidth];
        end
      end
    end
  end

  // ===========================================================================
  // Products
  // ===========================================================================

  partial_t partial_q[Outputs][SumTerms];

  always_ff @(posedge clk_i) begin
    for (int out = 0; out < Outputs; out++) begin
      for (int term = 0; term < SumTerms; term++) begin
        partial_q[out][term].rr <= a_re_q[out][term] * b_re_q[SharedB?0 : out][term];
        partial_q[out][term].qq <= a_im_q[out][term] * b_im_q[SharedB?0 : out][term];
        partial_q[out][term].rq <= a_re_q[out][term] * b_im_q[SharedB?0 : out][term];
        partial_q[out][term].qr <= a_im_q[out][term] * b_re_q[SharedB?0 : out][term];
      end
    end
  end

  // ===========================================================================
  // Complex combine and adder tree
  // ===========================================================================

  localparam int unsigned Addends = 2 * SumTerms;
  localparam int unsigned Stages = cmac_stages(SumTerms, WideLevels);

  if (WideLevels) begin : g_wide
    cplx_sum_t wide_q[Stages][Outputs][Addends/4];

    // Four addends per level. The first level takes the four partial
    // products of two terms, and a subtracted product enters inverted with
    // a carry-in.
    always_ff @(posedge clk_i) begin
      for (int out = 0; out < Outputs; out++) begin
        for (int node = 0; node < Addends / 4; node++) begin
          if (ConjB) begin
            wide_q[0][out][node].i <= SumWidth'(select_add4(
                SelectWidth'(partial_q[out][2*node].rr),
                SelectWidth'(partial_q[out][2*node].qq),
                SelectWidth'(partial_q[out][2*node+1].rr),
                SelectWidth'(partial_q[out][2*node+1].qq),
                2'b00
            ));
            wide_q[0][out][node].q <= SumWidth'(select_add4(
                SelectWidth'(partial_q[out][2*node].qr),
                ~SelectWidth'(partial_q[out][2*node].rq),
                SelectWidth'(partial_q[out][2*node+1].qr),
                ~SelectWidth'(partial_q[out][2*node+1].rq),
                2'b11
            ));
          end else begin
            wide_q[0][out][node].i <= SumWidth'(select_add4(
                SelectWidth'(partial_q[out][2*node].rr),
                ~SelectWidth'(partial_q[out][2*node].qq),
                SelectWidth'(partial_q[out][2*node+1].rr),
                ~SelectWidth'(partial_q[out][2*node+1].qq),
                2'b11
            ));
            wide_q[0][out][node].q <= SumWidth'(select_add4(
                SelectWidth'(partial_q[out][2*node].rq),
                SelectWidth'(partial_q[out][2*node].qr),
                SelectWidth'(partial_q[out][2*node+1].rq),
                SelectWidth'(partial_q[out][2*node+1].qr),
                2'b00
            ));
          end
        end
      end
      for (int stage = 1; stage < Stages; stage++) begin
        for (int out = 0; out < Outputs; out++) begin
          for (int node = 0; node < (Addends >> (2 * stage + 2)); node++) begin
            wide_q[stage][out][node].i <= SumWidth'(select_add4(
                SelectWidth'(wide_q[stage-1][out][4*node].i),
                SelectWidth'(wide_q[stage-1][out][4*node+1].i),
                SelectWidth'(wide_q[stage-1][out][4*node+2].i),
                SelectWidth'(wide_q[stage-1][out][4*node+3].i),
                2'b00
            ));
            wide_q[stage][out][node].q <= SumWidth'(select_add4(
                SelectWidth'(wide_q[stage-1][out][4*node].q),
                SelectWidth'(wide_q[stage-1][out][4*node+1].q),
                SelectWidth'(wide_q[stage-1][out][4*node+2].q),
                SelectWidth'(wide_q[stage-1][out][4*node+3].q),
                2'b00
            ));
          end
          // Two nodes left over end the tree with a plain add
          if ((Addends >> (2 * stage)) == 2) begin
            wide_q[stage][out][0].i <= SumWidth'(select_add(
                SelectWidth'(wide_q[stage-1][out][0].i),
                SelectWidth'(wide_q[stage-1][out][1].i),
                1'b0
            ));
            wide_q[stage][out][0].q <= SumWidth'(select_add(
                SelectWidth'(wide_q[stage-1][out][0].q),
                SelectWidth'(wide_q[stage-1][out][1].q),
                1'b0
            ));
          end
        end
      end
    end

    always_comb begin
      for (int out = 0; out < Outputs; out++) begin
        sum_o[out] = wide_q[Stages-1][out][0];
      end
    end
  end else begin : g_pairs
    cplx_sum_t tree_q[Levels+1][Outputs][SumTerms];

    // One process writes every level, because the levels share one array
    always_ff @(posedge clk_i) begin
      for (int out = 0; out < Outputs; out++) begin
        for (int term = 0; term < SumTerms; term++) begin
          if (ConjB) begin
            tree_q[0][out][term].i <= SumWidth'(select_add(
                SelectWidth'(partial_q[out][term].rr), SelectWidth'(partial_q[out][term].qq), 1'b0
            ));
            tree_q[0][out][term].q <= SumWidth'(select_add(
                SelectWidth'(partial_q[out][term].qr), ~SelectWidth'(partial_q[out][term].rq), 1'b1
            ));
          end else begin
            tree_q[0][out][term].i <= SumWidth'(select_add(
                SelectWidth'(partial_q[out][term].rr), ~SelectWidth'(partial_q[out][term].qq), 1'b1
            ));
            tree_q[0][out][term].q <= SumWidth'(select_add(
                SelectWidth'(partial_q[out][term].rq), SelectWidth'(partial_q[out][term].qr), 1'b0
            ));
          end
        end
      end
      for (int level = 1; level <= Levels; level++) begin
        for (int out = 0; out < Outputs; out++) begin
          for (int node = 0; node < (SumTerms >> level); node++) begin
            tree_q[level][out][node].i <= SumWidth'(select_add(
                SelectWidth'(tree_q[level-1][out][2*node].i),
                SelectWidth'(tree_q[level-1][out][2*node+1].i),
                1'b0
            ));
            tree_q[level][out][node].q <= SumWidth'(select_add(
                SelectWidth'(tree_q[level-1][out][2*node].q),
                SelectWidth'(tree_q[level-1][out][2*node+1].q),
                1'b0
            ));
          end
        end
      end
    end

    always_comb begin
      for (int out = 0; out < Outputs; out++) begin
        sum_o[out] = tree_q[Levels][out][0];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  if ((SumTerms != (1 << Levels)) || (SumWidth > SelectWidth)) begin : g_bad_size
    $error("mtn_cmac: SumTerms must be a power of two and the sum must fit the split adder");
  end

  `MTN_ASSERT_KNOWN(cmac_load_known, load_i)

endmodule
