// =============================================================================
// mtn_neumann_load.sv
// A rows, diagonal reciprocals and G rows
// =============================================================================

`include "mtn_assert.svh"

module mtn_neumann_load
  import mtn_pkg::*;
  import mtn_neumann_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned MaxM = MaxLayers,
    localparam int unsigned RowWidth = $clog2(MaxM)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic      a_valid_i,
    input  gram_row_t a_i,
    output logic      a_ready_o,

    input  logic      g_valid_i,
    input  gram_row_t g_i,
    output logic      g_ready_o,

    input  logic                                             select_ctx_i,
    output logic                                             ctx_ready_o,
    output logic       [           MaxM-1:0]                 ctx_tiny_o,
    output logic       [LayerCountWidth-1:0]                 ctx_rows_o,
    output group_tag_t                                       ctx_tag_o,
    output logic       [           MaxM-1:0][RecipWidth-1:0] ctx_rc_o,
    output logic       [           MaxM-1:0][  MsbWidth-1:0] ctx_msb_o,

    input  logic                   read_i,
    input  logic                   read_ctx_i,
    input  logic    [RowWidth-1:0] read_row_i,
    output cplx18_t [    MaxM-1:0] a_row_o,
    input  logic                   release_i,

    input  logic                                      g_release_i,
    output logic                                      g_full_o,
    output cplx18_t     [         MaxM-1:0][MaxM-1:0] g_bank_o,
    output logic signed [ExponentWidth-1:0]           g_exp_o
);

  localparam int unsigned ARamDepth = Contexts * MaxM;
  localparam int unsigned RecipLatency = 6;

  // ===========================================================================
  // A rows and diagonal reciprocals
  // ===========================================================================

  // Load control, reset and cleared to ControlIdle
  typedef struct packed {
    logic                       load_ctx;
    logic [LayerIndexWidth-1:0] load_row;
    logic [Contexts-1:0]        full;
    logic [Contexts-1:0]        ready;
  } control_t;

  localparam control_t ControlIdle = '0;

  control_t                          control_q;
  group_tag_t                        tag_q           [      Contexts];
  logic        [LayerCountWidth-1:0] rows_q          [      Contexts];
  logic        [     RecipWidth-1:0] rc_q            [      Contexts] [MaxM];
  logic        [       MsbWidth-1:0] msb_q           [      Contexts] [MaxM];
  logic        [           MaxM-1:0] tiny_q          [      Contexts];
  logic                              a_accept;
  logic signed [      MantWidth-1:0] diag;
  logic        [       MsbWidth-1:0] diag_msb;

  logic                              ld_valid_q;
  logic        [     RecipLatency:1] ld_valid_pipe_q;
  logic        [      MantWidth-1:0] ld_xm_q;
  logic        [     RecipLatency:0] ld_ctx_q;
  logic        [     RecipLatency:0] ld_last_q;
  logic        [     RecipLatency:0] ld_tiny_q;
  logic        [LayerIndexWidth-1:0] ld_row_q        [RecipLatency+1];
  logic        [       MsbWidth-1:0] ld_msb_q        [RecipLatency+1];
  logic        [      MantWidth-1:0] recip;
  logic        [     RecipWidth-1:0] recip_clamped;
  logic                              fresh;
  logic        [     RecipWidth-1:0] fresh_rc;
  logic        [       MsbWidth-1:0] fresh_msb;

  assign a_ready_o = !control_q.full[control_q.load_ctx];
  assign a_accept  = a_valid_i && a_ready_o;
  assign diag      = a_i.a[a_i.row].i;
  assign diag_msb  = msb18(diag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_q <= ControlIdle;
      rows_q    <= '{default: '0};
      tag_q     <= '{default: '0};
    end else if (clear_i) begin
      control_q <= ControlIdle;
    end else begin
      if (a_accept) begin
        control_q.load_row <= a_i.last ? '0 : control_q.load_row + 1'b1;
      end
      if (a_accept && a_i.last) begin
        control_q.full[control_q.load_ctx] <= 1'b1;
        rows_q[control_q.load_ctx]         <= LayerCountWidth'(a_i.row) + LayerCountWidth'(1);
        tag_q[control_q.load_ctx]          <= a_i.tag;
        control_q.load_ctx                 <= !control_q.load_ctx;
      end

      // Reciprocal written back, context ready after its last row
      if (ld_valid_pipe_q[RecipLatency]) begin
        rc_q[ld_ctx_q[RecipLatency]][RowWidth'(ld_row_q[RecipLatency])] <= fresh_rc;
        msb_q[ld_ctx_q[RecipLatency]][RowWidth'(ld_row_q[RecipLatency])] <= fresh_msb;
        tiny_q[ld_ctx_q[RecipLatency]][RowWidth'(ld_row_q[RecipLatency])] <=
            ld_tiny_q[RecipLatency];
        if (ld_last_q[RecipLatency]) begin
          control_q.ready[ld_ctx_q[RecipLatency]] <= 1'b1;
        end
      end

      if (release_i) begin
        control_q.full[read_ctx_i]  <= 1'b0;
        control_q.ready[read_ctx_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_valid_q      <= 1'b0;
      ld_valid_pipe_q <= '0;
    end else begin
      ld_valid_q <= a_accept && !clear_i;
      ld_valid_pipe_q <= {ld_valid_pipe_q[RecipLatency-1:1], ld_valid_q} & {RecipLatency{!clear_i}};
    end
  end

  // A tiny diagonal still goes through the reciprocal, with a normalized
  // stand-in, and its result is replaced on the way back
  always_ff @(posedge clk_i) begin
    if (a_accept) begin
      ld_xm_q      <= (diag <= DiagFloor) ? MantWidth'(1 << (MantWidth - 1)) :
          MantWidth'(diag << (MsbWidth'(MantWidth - 1) - diag_msb));
      ld_ctx_q[0] <= control_q.load_ctx;
      ld_last_q[0] <= a_i.last;
      ld_tiny_q[0] <= (diag <= DiagFloor);
      ld_row_q[0] <= a_i.row;
      ld_msb_q[0] <= diag_msb;
    end
    for (int stage = 1; stage <= RecipLatency; stage++) begin
      ld_ctx_q[stage]  <= ld_ctx_q[stage-1];
      ld_last_q[stage] <= ld_last_q[stage-1];
      ld_tiny_q[stage] <= ld_tiny_q[stage-1];
      ld_row_q[stage]  <= ld_row_q[stage-1];
      ld_msb_q[stage]  <= ld_msb_q[stage-1];
    end
  end

  mtn_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ld_valid_q),
      .x_i    (ld_xm_q),
      .y_o    (recip)
  );

  assign recip_clamped = (recip > MantWidth'(RecipMax)) ? RecipMax : RecipWidth'(recip);

  // A diagonal at or below the floor erases its layer. Its reciprocal is
  // zero, which clears row and column i of X, and p_i is held at TinyMsb.
  assign fresh_rc      = ld_tiny_q[RecipLatency] ? '0 : recip_clamped;
  assign fresh_msb     = ld_tiny_q[RecipLatency] ? TinyMsb : ld_msb_q[RecipLatency];

  mtn_ram_1r1w #(
      .Width(MaxM * $bits(cplx18_t)),
      .Depth(ARamDepth)
  ) u_a_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (a_accept),
      .write_addr_i({control_q.load_ctx, RowWidth'(a_i.row)}),
      .write_data_i(a_i.a[MaxM-1:0]),
      .read_en_i   (read_i),
      .read_addr_i ({read_ctx_i, read_row_i}),
      .read_data_o (a_row_o)
  );

  // ===========================================================================
  // Context for a group start
  // ===========================================================================

  // A group may start in the cycle its last reciprocal is written, which
  // takes that reciprocal from the write-back rather than from rc_q
  assign fresh       = ld_valid_pipe_q[RecipLatency] && (ld_ctx_q[RecipLatency] == select_ctx_i);
  assign ctx_ready_o = control_q.ready[select_ctx_i] || (fresh && ld_last_q[RecipLatency]);
  assign ctx_rows_o  = rows_q[select_ctx_i];
  assign ctx_tag_o   = tag_q[select_ctx_i];

  always_comb begin
    for (int lane = 0; lane < MaxM; lane++) begin
      if (fresh && (ld_row_q[RecipLatency] == LayerIndexWidth'(lane))) begin
        ctx_rc_o[lane]   = fresh_rc;
        ctx_msb_o[lane]  = fresh_msb;
        ctx_tiny_o[lane] = ld_tiny_q[RecipLatency];
      end else begin
        ctx_rc_o[lane]   = rc_q[select_ctx_i][lane];
        ctx_msb_o[lane]  = msb_q[select_ctx_i][lane];
        ctx_tiny_o[lane] = tiny_q[select_ctx_i][lane];
      end
    end
  end

  // ===========================================================================
  // G rows
  // ===========================================================================

  logic                                      g_full_q;
  logic                                      g_last;
  cplx18_t     [         MaxM-1:0][MaxM-1:0] g_bank_q;
  logic signed [ExponentWidth-1:0]           g_exp_q;

  assign g_ready_o = !g_full_q;
  assign g_full_o  = g_full_q;
  assign g_bank_o  = g_bank_q;
  assign g_exp_o   = g_exp_q;

  assign g_last    = g_valid_i && g_ready_o && g_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g_full_q <= 1'b0;
      g_exp_q  <= '0;
    end else begin
      g_full_q <= !clear_i && (g_last || (g_full_q && !g_release_i));
      if (g_last && !clear_i) begin
        g_exp_q <= g_i.g_exponent;
      end
    end
  end

  // The array reads every row of G and F in every cycle, so both are held in
  // registers rather than in a RAM
  always_ff @(posedge clk_i) begin
    if (g_valid_i && g_ready_o) begin
      g_bank_q[RowWidth'(g_i.row)] <= g_i.g[MaxM-1:0];
    end
  end

  `MTN_ASSERT(neumann_rows_in_order, a_accept && !clear_i |-> (a_i.row == control_q.load_row))
  `MTN_ASSERT_KNOWN(neumann_a_ready_known, a_ready_o)

endmodule
