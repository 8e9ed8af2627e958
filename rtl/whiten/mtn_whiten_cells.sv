// =============================================================================
// mtn_whiten_cells.sv
// Complex multiplier cells, 16 terms by 16 layers
// =============================================================================

`include "mtn_assert.svh"

module mtn_whiten_cells
  import mtn_pkg::*;
  import mtn_round_pkg::*;
  import mtn_whiten_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         load_i,
    input  logic                                         conj_i,
    input  logic                                         unit_i,
    input  logic                                         from_window_i,
    input  logic          [    Terms-1:0]                term_mask_i,
    input  logic          [MaxLayers-1:0]                layer_mask_i,
    input  row18_t                                       linv_i,
    input  beat16_t       [    Terms-1:0]                window_i,
    input  beat16_t                                      row_i,
    output cplx_combine_t [    Terms-1:0][MaxLayers-1:0] combine_o
);

  // ===========================================================================
  // Operand registers
  // ===========================================================================

  // Every cell has its own operands, so a shared coefficient does not fan out
  // into 64 multipliers. Synthesis would join the equal copies, so they are
  // kept.
  (* keep *) cplx18_t a_q[Terms][MaxLayers];
  (* keep *) cplx16_t b_q[Terms][MaxLayers];
  logic conj_op_q;
  logic conj_prod_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int t = 0; t < Terms; t++) begin
        for (int l = 0; l < MaxLayers; l++) begin
          if (!term_mask_i[t]) begin
            a_q[t][l] <= '0;
          end else if (unit_i) begin
            a_q[t][l] <= '{q: '0, i: MantWidth'(1)};
          end else begin
            a_q[t][l] <= linv_i[t];
          end
          if (!term_mask_i[t] || !layer_mask_i[l]) begin
            b_q[t][l] <= '0;
          end else if (from_window_i) begin
            b_q[t][l] <= window_i[t][l];
          end else begin
            b_q[t][l] <= row_i[l];
          end
        end
      end
      conj_op_q <= conj_i;
    end
    conj_prod_q <= conj_op_q;
  end

  // ===========================================================================
  // Products
  // ===========================================================================

  logic signed [ProductWidth-1:0] rr_q[Terms][MaxLayers];
  logic signed [ProductWidth-1:0] qq_q[Terms][MaxLayers];
  logic signed [ProductWidth-1:0] rq_q[Terms][MaxLayers];
  logic signed [ProductWidth-1:0] qr_q[Terms][MaxLayers];

  // The products load on every edge, and only the valid flags of the stages
  // behind them decide what is used
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < Terms; t++) begin
      for (int l = 0; l < MaxLayers; l++) begin
        rr_q[t][l] <= a_q[t][l].i * b_q[t][l].i;
        qq_q[t][l] <= a_q[t][l].q * b_q[t][l].q;
        rq_q[t][l] <= a_q[t][l].i * b_q[t][l].q;
        qr_q[t][l] <= a_q[t][l].q * b_q[t][l].i;
      end
    end
  end

  // ===========================================================================
  // Complex combine
  // ===========================================================================

  // a b for H~, conj(a) b for B. A subtracted product enters inverted with a
  // carry-in.
  always_ff @(posedge clk_i) begin
    for (int t = 0; t < Terms; t++) begin
      for (int l = 0; l < MaxLayers; l++) begin
        combine_o[t][l].i <= CombineWidth'(select_add(
            SelectWidth'(rr_q[t][l]),
            conj_prod_q ? SelectWidth'(qq_q[t][l]) : ~SelectWidth'(qq_q[t][l]),
            !conj_prod_q
        ));
        combine_o[t][l].q <= CombineWidth'(select_add(
            SelectWidth'(rq_q[t][l]),
            conj_prod_q ? ~SelectWidth'(qr_q[t][l]) : SelectWidth'(qr_q[t][l]),
            conj_prod_q
        ));
      end
    end
  end

  `MTN_ASSERT_KNOWN(cells_load_known, load_i)

endmodule
