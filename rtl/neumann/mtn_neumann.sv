// =============================================================================
// mtn_neumann.sv
// Neumann series inverse, Y, K and layer shifts
// =============================================================================

`include "mtn_assert.svh"

module mtn_neumann
  import mtn_pkg::*;
  import mtn_neumann_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned        MaxM       = MaxLayers,
    parameter logic        [31:0] NoiseLevel = WhitenedNoise
) (
    input logic     clk_i,
    input logic     rst_ni,
    input job_ctx_t job_ctx_i,
    input logic     job_clear_i,

    input  logic      a_valid_i,
    input  gram_row_t a_i,
    output logic      a_ready_o,

    input  logic      g_valid_i,
    input  gram_row_t g_i,
    output logic      g_ready_o,

    input  logic         check_valid_i,
    input  group_check_t check_i,
    output logic         check_ready_o,

    output logic     inv_valid_o,
    output inv_row_t inv_o,
    input  logic     inv_ready_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned RowWidth = $clog2(MaxM);
  localparam int unsigned OutRows = 2 * MaxM;
  localparam int unsigned ReservedWidth = $clog2(OutRows + 1);

  if ((1 << $clog2(MaxM)) != MaxM || MaxM < 2 || MaxM > MaxLayers) begin : g_size_check
    $error("MaxM must be a power of two from 2 to MaxLayers");
  end

  typedef logic [1:0] terms_t;

  // Group and read control, reset and cleared to ControlIdle
  typedef struct packed {
    logic                       busy;
    logic                       check_taken;
    logic                       cur_ctx;
    logic                       grp_ctx;
    logic [ReservedWidth-1:0]   reserved;
    logic                       f_active;
    logic [LayerIndexWidth-1:0] f_read_row;
  } control_t;

  localparam control_t ControlIdle = '0;

  control_t                                          control_q;

  // ===========================================================================
  // A rows, reciprocals and G rows
  // ===========================================================================

  logic                                              ctx_ready;
  logic        [           MaxM-1:0]                 ctx_tiny;
  logic        [LayerCountWidth-1:0]                 ctx_rows;
  group_tag_t                                        ctx_tag;
  logic        [           MaxM-1:0][RecipWidth-1:0] ctx_rc;
  logic        [           MaxM-1:0][  MsbWidth-1:0] ctx_msb;
  logic                                              release_ctx;
  logic                                              f_read;
  logic                                              f_last_read;
  logic        [LayerIndexWidth-1:0]                 f_read_row;
  logic        [LayerCountWidth-1:0]                 f_read_m;
  logic                                              f_read_ctx;
  logic                                              start;
  cplx18_t     [           MaxM-1:0]                 a_row;
  logic                                              g_release;
  logic                                              g_full;
  cplx18_t     [           MaxM-1:0][      MaxM-1:0] g_bank;
  logic signed [  ExponentWidth-1:0]                 g_exp;

  mtn_neumann_load #(
      .MaxM(MaxM)
  ) u_load (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (job_clear_i),
      .a_valid_i   (a_valid_i),
      .a_i         (a_i),
      .a_ready_o   (a_ready_o),
      .g_valid_i   (g_valid_i),
      .g_i         (g_i),
      .g_ready_o   (g_ready_o),
      .select_ctx_i(control_q.cur_ctx),
      .ctx_ready_o (ctx_ready),
      .ctx_tiny_o  (ctx_tiny),
      .ctx_rows_o  (ctx_rows),
      .ctx_tag_o   (ctx_tag),
      .ctx_rc_o    (ctx_rc),
      .ctx_msb_o   (ctx_msb),
      .read_i      (f_read),
      .read_ctx_i  (f_read_ctx),
      .read_row_i  (RowWidth'(f_read_row)),
      .a_row_o     (a_row),
      .release_i   (release_ctx),
      .g_release_i (g_release),
      .g_full_o    (g_full),
      .g_bank_o    (g_bank),
      .g_exp_o     (g_exp)
  );

  // ===========================================================================
  // Group start
  // ===========================================================================

  logic         [LayerCountWidth-1:0]                 grp_m_q;
  terms_t                                             grp_terms_q;
  group_check_t                                       grp_check_q;
  logic                                               grp_failed_q;
  group_tag_t                                         grp_tag_q;
  group_flags_t                                       grp_flags_q;
  logic signed  [  ExponentWidth-1:0]                 grp_ea_q;
  logic signed  [  ExponentWidth-1:0]                 grp_eg_q;
  logic         [               15:0]                 grp_es_q;
  logic         [           MaxM-1:0][RecipWidth-1:0] grp_rc_q;
  logic         [           MaxM-1:0][  MsbWidth-1:0] grp_msb_q;
  logic         [           MaxM-1:0]                 grp_mask_q;
  logic         [           MaxM-1:0]                 grp_erased_q;
  logic         [           MaxM-1:0]                 ctx_mask;
  logic                                               ctx_failed;
  terms_t                                             job_terms;
  logic                                               last_push;
  logic                                               inv_pop;

  always_comb begin
    if (job_ctx_i.tmpl.inverse_mode == INV_MATCHED) begin
      job_terms = 2'd1;
    end else if (job_ctx_i.tmpl.neumann_terms == 2'd3) begin
      job_terms = 2'd3;
    end else begin
      job_terms = 2'd2;
    end
  end

  // The monitor fields are needed only at the first output row. They reach
  // the unit at most 15 cycles after the group's last A row, while the first
  // output row leaves at least 18 cycles after the start, so the start does
  // not wait for them.
  assign start = !control_q.busy && ctx_ready && g_full &&
                 (32'(control_q.reserved) + 32'(ctx_rows) <= OutRows);

  // The group fails only when every one of its layers is erased
  always_comb begin
    for (int lane = 0; lane < MaxM; lane++) begin
      ctx_mask[lane] = (LayerCountWidth'(lane) < ctx_rows);
    end
  end

  assign ctx_failed    = ((ctx_tiny | ~ctx_mask) == '1);
  assign check_ready_o = control_q.busy && !control_q.check_taken;
  assign inv_pop       = inv_valid_o && inv_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_q <= ControlIdle;
    end else if (job_clear_i) begin
      control_q <= ControlIdle;
    end else begin
      if (start) begin
        control_q.busy        <= 1'b1;
        control_q.check_taken <= 1'b0;
        control_q.cur_ctx     <= !control_q.cur_ctx;
        control_q.grp_ctx     <= control_q.cur_ctx;
      end else if (last_push) begin
        control_q.busy <= 1'b0;
      end
      if (check_valid_i && check_ready_o) begin
        control_q.check_taken <= 1'b1;
      end
      control_q.reserved <= control_q.reserved + (start ? ReservedWidth'(ctx_rows) : '0) -
          ReservedWidth'(inv_pop);

      if (f_last_read) begin
        control_q.f_active <= 1'b0;
      end else if (f_read) begin
        control_q.f_active   <= 1'b1;
        control_q.f_read_row <= f_read_row + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      grp_m_q            <= ctx_rows;
      grp_terms_q        <= job_terms;
      grp_failed_q       <= ctx_failed;
      grp_tag_q          <= ctx_tag;
      grp_flags_q        <= '0;
      grp_flags_q.failed <= ctx_failed;
      grp_flags_q.mode   <= (job_terms == 2'd1) ? INV_MATCHED : INV_NEUMANN;
      grp_ea_q           <= ctx_tag.exponent;
      grp_eg_q           <= g_exp;
      grp_es_q           <= job_ctx_i.tmpl.es;
      grp_msb_q          <= ctx_msb;
      grp_mask_q         <= ctx_mask;
      grp_erased_q       <= ctx_tiny & ctx_mask;
      for (int lane = 0; lane < MaxM; lane++) begin
        grp_rc_q[lane] <= ctx_mask[lane] ? ctx_rc[lane] : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_i && check_ready_o) begin
      grp_check_q <= check_i;
    end
  end

  // ===========================================================================
  // Reads of the A rows
  // ===========================================================================

  // Row 0 is read in the cycle of the start, row r from the row counter
  assign f_read      = start || control_q.f_active;
  assign f_read_row  = start ? '0 : control_q.f_read_row;
  assign f_last_read = f_read && (LayerCountWidth'(f_read_row) == f_read_m - 1'b1);
  assign f_read_m    = start ? ctx_rows : grp_m_q;
  assign f_read_ctx  = start ? control_q.cur_ctx : control_q.grp_ctx;
  assign release_ctx = f_last_read;

  // ===========================================================================
  // Rows of F and array operands
  // ===========================================================================

  logic                                        short_valid;
  logic        [LayerIndexWidth-1:0]           short_row;
  cplx18_t     [           MaxM-1:0]           short_s;
  logic signed [      MantWidth-1:0]           short_rc;
  cplx18_t     [           MaxM-1:0]           series_f;
  logic                                        y_early_valid;
  logic                                        y_valid;
  logic        [LayerIndexWidth-1:0]           y_row;
  cplx18_t     [           MaxM-1:0]           y_row_data;
  logic                                        issue_valid;
  array_tag_t                                  issue_tag;
  cplx18_t     [           MaxM-1:0][MaxM-1:0] issue_u;
  cplx18_t     [           MaxM-1:0][MaxM-1:0] issue_v;
  logic                                        array_valid;
  array_tag_t                                  array_tag;
  cplx_acc_t   [           MaxM-1:0]           array_p;

  mtn_neumann_operands #(
      .MaxM(MaxM)
  ) u_operands (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (job_clear_i),
      .layers_i       (grp_m_q),
      .terms_i        (grp_terms_q),
      .mask_i         (grp_mask_q),
      .rc_i           (grp_rc_q),
      .msb_i          (grp_msb_q),
      .read_i         (f_read),
      .read_row_i     (f_read_row),
      .a_row_i        (a_row),
      .short_valid_o  (short_valid),
      .short_row_o    (short_row),
      .short_s_o      (short_s),
      .short_rc_o     (short_rc),
      .series_row_i   (RowWidth'(array_tag.row)),
      .series_f_o     (series_f),
      .y_early_valid_i(y_early_valid),
      .y_valid_i      (y_valid),
      .y_row_i        (y_row),
      .y_i            (y_row_data),
      .g_bank_i       (g_bank),
      .g_release_o    (g_release),
      .issue_valid_o  (issue_valid),
      .issue_tag_o    (issue_tag),
      .issue_u_o      (issue_u),
      .issue_v_o      (issue_v)
  );

  // ===========================================================================
  // Product array
  // ===========================================================================

  mtn_neumann_array #(
      .MaxM(MaxM)
  ) u_array (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (job_clear_i),
      .issue_valid_i(issue_valid),
      .issue_tag_i  (issue_tag),
      .u_i          (issue_u),
      .v_i          (issue_v),
      .out_valid_o  (array_valid),
      .out_tag_o    (array_tag),
      .out_o        (array_p)
  );

  // ===========================================================================
  // Series, X and Y
  // ===========================================================================

  logic signed [ExpSumWidth-1:0] gain_c;
  logic signed [AmountWidth-1:0] gain_amount;

  mtn_neumann_series #(
      .MaxM(MaxM)
  ) u_series (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (job_clear_i),
      .rc_i           (grp_rc_q),
      .msb_i          (grp_msb_q),
      .ea_i           (grp_ea_q),
      .eg_i           (grp_eg_q),
      .es_i           (grp_es_q),
      .p_valid_i      (array_valid),
      .p_tag_i        (array_tag),
      .p_i            (array_p),
      .f_row_i        (series_f),
      .short_valid_i  (short_valid),
      .short_row_i    (short_row),
      .short_s_i      (short_s),
      .short_rc_i     (short_rc),
      .y_early_valid_o(y_early_valid),
      .y_valid_o      (y_valid),
      .y_row_o        (y_row),
      .y_o            (y_row_data),
      .gain_c_o       (gain_c),
      .gain_amount_o  (gain_amount)
  );

  // ===========================================================================
  // K, row energy and layer shift
  // ===========================================================================

  logic                              gain_valid;
  logic        [LayerIndexWidth-1:0] gain_row;
  cplx18_t     [           MaxM-1:0] gain_y;
  cplx18_t     [           MaxM-1:0] gain_k;
  logic signed [     ShiftWidth-1:0] gain_w_exp;
  logic signed [    AmountWidth-1:0] gain_shift;
  logic        [      MantWidth-1:0] gain_noise_mant;
  logic        [  NoiseExpWidth-1:0] gain_noise_exp;

  mtn_neumann_gain #(
      .MaxM      (MaxM),
      .NoiseLevel(NoiseLevel)
  ) u_gain (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (job_clear_i),
      .y_i             (y_row_data),
      .y_row_i         (y_row),
      .p_valid_i       (array_valid && (array_tag.pass == PassGain)),
      .p_row_i         (array_tag.row),
      .p_i             (array_p),
      .amount_i        (gain_amount),
      .c_i             (gain_c),
      .irc_i           (grp_tag_q.irc.irc),
      .out_valid_o     (gain_valid),
      .out_row_o       (gain_row),
      .out_y_o         (gain_y),
      .out_k_o         (gain_k),
      .out_w_exp_o     (gain_w_exp),
      .out_shift_o     (gain_shift),
      .out_noise_mant_o(gain_noise_mant),
      .out_noise_exp_o (gain_noise_exp)
  );

  // ===========================================================================
  // Output rows
  // ===========================================================================

  logic     push;
  inv_row_t push_row;

  assign push      = gain_valid;
  assign last_push = push && (LayerCountWidth'(gain_row) == grp_m_q - 1'b1);

  always_comb begin
    push_row                 = '0;
    push_row.tag             = grp_tag_q;
    push_row.tag.divergent   = grp_check_q.divergent;
    push_row.tag.fallback    = grp_check_q.fallback;
    push_row.tag.phi         = grp_check_q.phi;
    push_row.flags           = grp_flags_q;
    push_row.flags.divergent = grp_check_q.divergent;
    push_row.flags.fallback  = grp_check_q.fallback;
    push_row.row             = gain_row;
    push_row.last            = (LayerCountWidth'(gain_row) == grp_m_q - 1'b1);

    // An erased layer gets a zero row with the lowest exponent, so that it
    // never sets the common exponent of a downlink group. Its column of K is
    // kept, because a weak layer with a nonzero column of G still leaks into
    // the other layers and their SINR must count it.
    if (!grp_failed_q && grp_erased_q[RowWidth'(gain_row)]) begin
      push_row.w_exp = ShiftWidth'(WExpMin);
    end else if (!grp_failed_q) begin
      push_row.y[MaxM-1:0] = gain_y;
      push_row.k[MaxM-1:0] = gain_k;
      push_row.w_exp       = gain_w_exp;
      push_row.shift       = gain_shift;
      push_row.noise_mant  = gain_noise_mant;
      push_row.noise_exp   = gain_noise_exp;
    end
  end

  mtn_neumann_queue #(
      .Depth(OutRows)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .push_i     (push),
      .row_i      (push_row),
      .out_valid_o(inv_valid_o),
      .out_o      (inv_o),
      .out_ready_i(inv_ready_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(neumann_g_held, y_valid |-> g_full)
  `MTN_ASSERT(neumann_a_row_in_range,
              (a_valid_i && a_ready_o) |-> ({1'b0, a_i.row} < (LayerIndexWidth + 1)'(MaxM)))
  `MTN_ASSERT(neumann_g_row_in_range,
              (g_valid_i && g_ready_o) |-> ({1'b0, g_i.row} < (LayerIndexWidth + 1)'(MaxM)))
  `MTN_ASSERT(neumann_reserved, push |-> (control_q.reserved != '0))
  `MTN_ASSERT(neumann_busy_push, push |-> control_q.busy)
  `MTN_ASSERT(neumann_check_in_time, push |-> control_q.check_taken)
  `MTN_ASSERT_HANDSHAKE(neumann_inv, inv_valid_o, inv_ready_i || job_clear_i, inv_o)
  `MTN_ASSERT_KNOWN(neumann_inv_valid_known, inv_valid_o)

endmodule
