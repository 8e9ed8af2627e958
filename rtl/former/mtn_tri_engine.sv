// =============================================================================
// mtn_tri_engine.sv
// Sixty-four complex MACs forming scalar-times-row sums
// =============================================================================

`include "mtn_assert.svh"

module mtn_tri_engine
  import mtn_pkg::*;
  import mtn_former_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned MaxM = MaxLayers
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic                              in_valid_i,
    input  logic                              in_first_i,
    input  logic                              in_last_i,
    input  engine_tag_t                       in_tag_i,
    input  cplx18_t     [Terms-1:0]           in_coef_i,
    input  cplx18_t     [Terms-1:0][MaxM-1:0] in_rows_i,
    output logic                              out_valid_o,
    output engine_tag_t                       out_tag_o,
    output cplx_acc_t   [ MaxM-1:0]           out_sum_o
);

  localparam int unsigned Levels = $clog2(Terms);
  localparam int unsigned Stages = 3 + Levels;
  localparam int unsigned SumWidth = ProductWidth + 1 + Levels;

  typedef struct packed {
    logic [Stages-1:0]        valid;
    logic [Stages-1:0]        first;
    logic [Stages-1:0]        last;
    engine_tag_t [Stages-1:0] tag;
    logic                     out_valid;
    engine_tag_t              out_tag;
  } pipe_t;

  localparam pipe_t PipeIdle = '0;

  pipe_t    pipe_q;
  cplx_acc_t [MaxM-1:0] acc_q;

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= PipeIdle;
    end else if (clear_i) begin
      pipe_q <= PipeIdle;
    end else begin
      pipe_q.valid     <= {pipe_q.valid[Stages-2:0], in_valid_i};
      pipe_q.first     <= {pipe_q.first[Stages-2:0], in_first_i};
      pipe_q.last      <= {pipe_q.last[Stages-2:0], in_last_i};
      pipe_q.tag       <= {pipe_q.tag[Stages-2:0], in_tag_i};
      pipe_q.out_valid <= pipe_q.valid[Stages-1] && pipe_q.last[Stages-1];
      pipe_q.out_tag   <= pipe_q.tag[Stages-1];
    end
  end

  // ===========================================================================
  // Products and term sums
  // ===========================================================================

  logic [MaxM-1:0][     Terms-1:0][2*MantWidth-1:0] scalars;
  logic [MaxM-1:0][     Terms-1:0][2*MantWidth-1:0] entries;
  logic [MaxM-1:0][2*SumWidth-1:0]                  sums;

  always_comb begin
    for (int lane = 0; lane < MaxM; lane++) begin
      for (int term = 0; term < Terms; term++) begin
        scalars[lane][term] = in_coef_i[term];
        entries[lane][term] = in_rows_i[term][lane];
      end
    end
  end

  mtn_cmac #(
      .Outputs(MaxM),
      .SumTerms(Terms),
      .AWidth(MantWidth),
      .BWidth(MantWidth),
      .ConjB(1'b0),
      .SharedB(1'b0)
  ) u_cmac (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(in_valid_i),
      .a_i   (scalars),
      .b_i   (entries),
      .sum_o (sums)
  );

  // ===========================================================================
  // Accumulator
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (pipe_q.valid[Stages-1]) begin
      for (int lane = 0; lane < MaxM; lane++) begin
        logic signed [SumWidth-1:0] sum_re;
        logic signed [SumWidth-1:0] sum_im;
        sum_re = sums[lane][SumWidth-1:0];
        sum_im = sums[lane][2*SumWidth-1:SumWidth];
        if (pipe_q.first[Stages-1]) begin
          acc_q[lane].i <= AccWidth'(sum_re);
          acc_q[lane].q <= AccWidth'(sum_im);
        end else begin
          acc_q[lane].i <= AccWidth'(select_add(
              SelectWidth'(acc_q[lane].i), SelectWidth'(sum_re), 1'b0
          ));
          acc_q[lane].q <= AccWidth'(select_add(
              SelectWidth'(acc_q[lane].q), SelectWidth'(sum_im), 1'b0
          ));
        end
      end
    end
  end

  assign out_valid_o = pipe_q.out_valid;
  assign out_tag_o   = pipe_q.out_tag;
  assign out_sum_o   = acc_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(engine_known_valid, !$isunknown(in_valid_i))
  `MTN_ASSERT(engine_operands_known, in_valid_i |-> !$isunknown({in_coef_i, in_first_i, in_last_i}))
  `MTN_ASSERT(engine_out_known, out_valid_o |-> !$isunknown(out_sum_o))
  `MTN_COVER(engine_multi_chunk, in_valid_i && in_last_i && !in_first_i)

endmodule
