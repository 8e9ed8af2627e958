// =============================================================================
// mtn_neumann_array.sv
// Row-times-matrix product, one row per cycle
// =============================================================================

`include "mtn_assert.svh"

module mtn_neumann_array
  import mtn_pkg::*;
  import mtn_neumann_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned MaxM = MaxLayers
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input logic                            issue_valid_i,
    input array_tag_t                      issue_tag_i,
    input cplx18_t    [MaxM-1:0][MaxM-1:0] u_i,
    input cplx18_t    [MaxM-1:0][MaxM-1:0] v_i,

    output logic                  out_valid_o,
    output array_tag_t            out_tag_o,
    output cplx_acc_t  [MaxM-1:0] out_o
);

  localparam int unsigned ArrayAddends = 2 * MaxM;
  localparam int unsigned ArrayLevels = ($clog2(ArrayAddends) + 1) / 2;
  localparam int unsigned Stages = ArrayLevels + 1;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [AccWidth-1:0] sum_t;

  logic       [Stages-1:0] valid_q;
  array_tag_t              tag_q       [     Stages];

  product_t                product_rr_q[       MaxM] [MaxM];
  product_t                product_qq_q[       MaxM] [MaxM];
  product_t                product_rq_q[       MaxM] [MaxM];
  product_t                product_qr_q[       MaxM] [MaxM];
  sum_t                    tree_i_q    [ArrayLevels] [MaxM] [ArrayAddends/4];
  sum_t                    tree_q_q    [ArrayLevels] [MaxM] [ArrayAddends/4];

  // ===========================================================================
  // Control
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], issue_valid_i} & {Stages{!clear_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= issue_tag_i;
    for (int stage = 1; stage < Stages; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
  end

  // ===========================================================================
  // Products, u_m times v_mj
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < MaxM; lane++) begin
      for (int term = 0; term < MaxM; term++) begin
        product_rr_q[lane][term] <= u_i[lane][term].i * v_i[term][lane].i;
        product_qq_q[lane][term] <= u_i[lane][term].q * v_i[term][lane].q;
        product_rq_q[lane][term] <= u_i[lane][term].i * v_i[term][lane].q;
        product_qr_q[lane][term] <= u_i[lane][term].q * v_i[term][lane].i;
      end
    end
  end

  // ===========================================================================
  // Complex combine and adder tree
  // ===========================================================================

  // The first level takes the four partial products of two terms, with the
  // subtracted products inverted and their carries entered below
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < MaxM; lane++) begin
      for (int node = 0; node < ArrayAddends / 4; node++) begin
        tree_i_q[0][lane][node] <= AccWidth'(select_add4(
            SelectWidth'(product_rr_q[lane][2*node]),
            ~SelectWidth'(product_qq_q[lane][2*node]),
            SelectWidth'(product_rr_q[lane][2*node+1]),
            ~SelectWidth'(product_qq_q[lane][2*node+1]),
            2'b11
        ));
        tree_q_q[0][lane][node] <= AccWidth'(select_add4(
            SelectWidth'(product_rq_q[lane][2*node]),
            SelectWidth'(product_qr_q[lane][2*node]),
            SelectWidth'(product_rq_q[lane][2*node+1]),
            SelectWidth'(product_qr_q[lane][2*node+1]),
            2'b00
        ));
      end
      for (int level = 1; level < ArrayLevels; level++) begin
        for (int node = 0; node < (ArrayAddends >> (2 * level + 2)); node++) begin
          tree_i_q[level][lane][node] <= AccWidth'(select_add4(
              SelectWidth'(tree_i_q[level-1][lane][4*node]),
              SelectWidth'(tree_i_q[level-1][lane][4*node+1]),
              SelectWidth'(tree_i_q[level-1][lane][4*node+2]),
              SelectWidth'(tree_i_q[level-1][lane][4*node+3]),
              2'b00
          ));
          tree_q_q[level][lane][node] <= AccWidth'(select_add4(
              SelectWidth'(tree_q_q[level-1][lane][4*node]),
              SelectWidth'(tree_q_q[level-1][lane][4*node+1]),
              SelectWidth'(tree_q_q[level-1][lane][4*node+2]),
              SelectWidth'(tree_q_q[level-1][lane][4*node+3]),
              2'b00
          ));
        end
        if ((ArrayAddends >> (2 * level)) == 2) begin
          tree_i_q[level][lane][0] <= AccWidth'(select_add(
              SelectWidth'(tree_i_q[level-1][lane][0]),
              SelectWidth'(tree_i_q[level-1][lane][1]),
              1'b0
          ));
          tree_q_q[level][lane][0] <= AccWidth'(select_add(
              SelectWidth'(tree_q_q[level-1][lane][0]),
              SelectWidth'(tree_q_q[level-1][lane][1]),
              1'b0
          ));
        end
      end
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  assign out_valid_o = valid_q[Stages-1];
  assign out_tag_o   = tag_q[Stages-1];

  always_comb begin
    for (int lane = 0; lane < MaxM; lane++) begin
      out_o[lane].i = tree_i_q[ArrayLevels-1][lane][0];
      out_o[lane].q = tree_q_q[ArrayLevels-1][lane][0];
    end
  end

  `MTN_ASSERT_KNOWN(array_valid_known, out_valid_o)

endmodule
