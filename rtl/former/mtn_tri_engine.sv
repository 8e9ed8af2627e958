// =============================================================================
// mtn_tri_engine.sv
// Sixty-four complex MACs forming scalar-times-row sums
// =============================================================================

`include "mtn_assert.svh"

module mtn_tri_engine
  import mtn_pkg::*;
  import mtn_former_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    in_valid_i,
    input  logic                    in_first_i,
    input  logic                    in_last_i,
    input  engine_tag_t             in_tag_i,
    input  cplx18_t     [Terms-1:0] in_coef_i,
    input  row18_t      [Terms-1:0] in_rows_i,
    output logic                    out_valid_o,
    output engine_tag_t             out_tag_o,
    output acc_row_t                out_sum_o
);

  localparam int unsigned Stages = 5;

  typedef struct packed {
    logic signed [ProductWidth-1:0] rr;
    logic signed [ProductWidth-1:0] qq;
    logic signed [ProductWidth-1:0] rq;
    logic signed [ProductWidth-1:0] qr;
  } partial_t;

  typedef struct packed {
    logic signed [PairWidth-1:0] q;
    logic signed [PairWidth-1:0] i;
  } cplx_pair_t;

  typedef struct packed {
    logic signed [PairWidth:0] q;
    logic signed [PairWidth:0] i;
  } cplx_level1_t;

  typedef struct packed {
    logic signed [PairWidth+1:0] q;
    logic signed [PairWidth+1:0] i;
  } cplx_level2_t;

  logic         [ Stages-1:0]            valid_q;
  logic         [ Stages-1:0]            first_q;
  logic         [ Stages-1:0]            last_q;
  engine_tag_t  [ Stages-1:0]            tag_q;

  cplx18_t      [  Terms-1:0]            coef_q;
  row18_t       [  Terms-1:0]            rows_q;
  partial_t     [  Terms-1:0][Lanes-1:0] partial_q;
  cplx_pair_t   [  Terms-1:0][Lanes-1:0] pair_q;
  cplx_level1_t [Terms/2-1:0][Lanes-1:0] level1_q;
  cplx_level2_t [  Lanes-1:0]            level2_q;
  acc_row_t                              acc_q;
  logic                                  out_valid_q;
  engine_tag_t                           out_tag_q;

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      first_q     <= '0;
      last_q      <= '0;
      tag_q       <= '0;
      out_valid_q <= 1'b0;
      out_tag_q   <= '0;
    end else if (clear_i) begin
      valid_q     <= '0;
      first_q     <= '0;
      last_q      <= '0;
      tag_q       <= '0;
      out_valid_q <= 1'b0;
      out_tag_q   <= '0;
    end else begin
      valid_q     <= {valid_q[Stages-2:0], in_valid_i};
      first_q     <= {first_q[Stages-2:0], in_first_i};
      last_q      <= {last_q[Stages-2:0], in_last_i};
      tag_q       <= {tag_q[Stages-2:0], in_tag_i};
      out_valid_q <= valid_q[Stages-1] && last_q[Stages-1];
      out_tag_q   <= tag_q[Stages-1];
    end
  end

  // ===========================================================================
  // Datapath
  // ===========================================================================

  // Operand registers
  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      coef_q <= in_coef_i;
      rows_q <= in_rows_i;
    end
  end

  // Products
  always_ff @(posedge clk_i) begin
    for (int term = 0; term < Terms; term++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        partial_q[term][lane].rr <= coef_q[term].i * rows_q[term][lane].i;
        partial_q[term][lane].qq <= coef_q[term].q * rows_q[term][lane].q;
        partial_q[term][lane].rq <= coef_q[term].i * rows_q[term][lane].q;
        partial_q[term][lane].qr <= coef_q[term].q * rows_q[term][lane].i;
      end
    end
  end

  // Complex combine
  always_ff @(posedge clk_i) begin
    for (int term = 0; term < Terms; term++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        pair_q[term][lane].i <= PairWidth'(select_add(
            SelectWidth'(partial_q[term][lane].rr), ~SelectWidth'(partial_q[term][lane].qq), 1'b1
        ));
        pair_q[term][lane].q <= PairWidth'(select_add(
            SelectWidth'(partial_q[term][lane].rq), SelectWidth'(partial_q[term][lane].qr), 1'b0
        ));
      end
    end
  end

  // Adder tree
  always_ff @(posedge clk_i) begin
    for (int pair = 0; pair < Terms / 2; pair++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        level1_q[pair][lane].i <= (PairWidth + 1)'(select_add(
            SelectWidth'(pair_q[2*pair][lane].i), SelectWidth'(pair_q[2*pair+1][lane].i), 1'b0
        ));
        level1_q[pair][lane].q <= (PairWidth + 1)'(select_add(
            SelectWidth'(pair_q[2*pair][lane].q), SelectWidth'(pair_q[2*pair+1][lane].q), 1'b0
        ));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      level2_q[lane].i <= (PairWidth + 2)'(select_add(
          SelectWidth'(level1_q[0][lane].i), SelectWidth'(level1_q[1][lane].i), 1'b0
      ));
      level2_q[lane].q <= (PairWidth + 2)'(select_add(
          SelectWidth'(level1_q[0][lane].q), SelectWidth'(level1_q[1][lane].q), 1'b0
      ));
    end
  end

  // Accumulator
  always_ff @(posedge clk_i) begin
    if (valid_q[Stages-1]) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (first_q[Stages-1]) begin
          acc_q[lane].i <= AccWidth'(level2_q[lane].i);
          acc_q[lane].q <= AccWidth'(level2_q[lane].q);
        end else begin
          acc_q[lane].i <= AccWidth'(select_add(
              SelectWidth'(acc_q[lane].i), SelectWidth'(level2_q[lane].i), 1'b0
          ));
          acc_q[lane].q <= AccWidth'(select_add(
              SelectWidth'(acc_q[lane].q), SelectWidth'(level2_q[lane].q), 1'b0
          ));
        end
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_tag_o   = out_tag_q;
  assign out_sum_o   = acc_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(engine_known_valid, !$isunknown(in_valid_i))
  `MTN_ASSERT(engine_operands_known, in_valid_i |-> !$isunknown({in_coef_i, in_first_i, in_last_i}))
  `MTN_ASSERT(engine_out_known, out_valid_o |-> !$isunknown(out_sum_o))
  `MTN_COVER(engine_multi_chunk, in_valid_i && in_last_i && !in_first_i)

endmodule
