// =============================================================================
// mtn_soft_table.sv
// Job table of t per code magnitude
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_table
  import mtn_pkg::*;
  import mtn_soft_pkg::*;
  import mtn_soft_lut_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                clear_i,
    input  logic                                start_i,
    input  logic [         15:0]                scale_i,
    output logic                                ready_o,
    output logic [CodeCount-1:0][TMagWidth-1:0] table_o
);

  localparam int unsigned RecipWait = 6;
  localparam int unsigned WaitWidth = 3;
  localparam int unsigned FillWidth = CodeWidth + MantWidth;
  localparam int unsigned LastIndex = TanhEntries - 1;

  typedef enum logic [1:0] {
    TabIdle,
    TabRecip,
    TabFill,
    TabDone
  } table_e;

  table_e                     state_q;
  logic   [    WaitWidth-1:0] wait_q;
  logic   [    CodeWidth-1:0] code_q;
  logic                       zero_q;
  logic   [ScaleMsbWidth-1:0] scale_msb_q;
  logic   [    MantWidth-1:0] scale_mant_q;
  logic   [    MantWidth-1:0] recip;
  logic   [    MantWidth-1:0] nats_q;

  // ===========================================================================
  // Scale normalization
  // ===========================================================================

  logic   [ScaleMsbWidth-1:0] scale_msb;

  always_comb begin
    scale_msb = '0;
    for (int b = 0; b < 16; b++) begin
      if (scale_i[b]) begin
        scale_msb = ScaleMsbWidth'(b);
      end
    end
  end

  // Nats per code, 2^34 / (P << (17 - msb(P)))
  mtn_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(state_q == TabRecip && wait_q == '0),
      .x_i    (scale_mant_q),
      .y_o    (recip)
  );

  // ===========================================================================
  // Sequence
  // ===========================================================================

  logic fill_last;

  assign fill_last = (state_q == TabFill) && (code_q == CodeWidth'(CodeCount - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TabIdle;
      wait_q  <= '0;
      code_q  <= '0;
    end else if (clear_i) begin
      state_q <= TabIdle;
      wait_q  <= '0;
      code_q  <= '0;
    end else begin
      case (state_q)
        TabIdle: begin
          if (start_i) begin
            state_q <= TabRecip;
            wait_q  <= '0;
          end
        end
        TabRecip: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == WaitWidth'(RecipWait)) begin
            state_q <= TabFill;
            code_q  <= '0;
          end
        end
        TabFill: begin
          code_q <= code_q + 1'b1;
          if (fill_last) begin
            state_q <= TabDone;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == TabIdle && start_i) begin
      zero_q       <= (scale_i == '0);
      scale_msb_q  <= scale_msb;
      scale_mant_q <= MantWidth'({2'b00, scale_i} << (5'd17 - 5'(scale_msb)));
    end
    if (state_q == TabRecip && wait_q == WaitWidth'(RecipWait)) begin
      nats_q <= zero_q ? '0 : recip;
    end
  end

  // ===========================================================================
  // Fill pipeline: index, table, write
  // ===========================================================================

  logic [               1:0] valid_q;
  logic [     FillWidth-1:0] product_q;
  logic [     CodeWidth-1:0] code1_q;
  logic [     CodeWidth-1:0] code2_q;
  logic [TanhIndexWidth-1:0] index_q;
  logic [     FillWidth-1:0] rounded;

  assign rounded = (product_q + (FillWidth'(1) << scale_msb_q)) >> ({1'b0, scale_msb_q} + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ready_o <= 1'b0;
    end else if (clear_i) begin
      valid_q <= '0;
      ready_o <= 1'b0;
    end else begin
      valid_q <= {valid_q[0], state_q == TabFill};
      if (valid_q[1] && code2_q == CodeWidth'(CodeCount - 1)) begin
        ready_o <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    product_q <= FillWidth'(code_q) * FillWidth'(nats_q);
    code1_q <= code_q;
    code2_q <= code1_q;
    index_q   <= (rounded > FillWidth'(LastIndex)) ? TanhIndexWidth'(LastIndex) :
        TanhIndexWidth'(rounded);
    if (valid_q[1]) begin
      table_o[code2_q] <= TanhTable[index_q];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(table_start_idle, start_i |-> (state_q == TabIdle))
  `MTN_ASSERT(table_ready_done, ready_o |-> (state_q == TabDone))
  `MTN_ASSERT(table_zero_code, ready_o |-> (table_o[0] == '0))
  `MTN_ASSERT(table_fill_once, (fill_last && !clear_i) |=> (state_q == TabDone))
  `MTN_ASSERT_KNOWN(table_ready_known, ready_o)

endmodule
