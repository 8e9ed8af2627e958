// =============================================================================
// mtn_monitor.sv
// Conditioning monitor and inverse routing
// =============================================================================

`include "mtn_assert.svh"

module mtn_monitor
  import mtn_pkg::*;
  import mtn_lut_pkg::*;
(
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

    output logic      chol_valid_o,
    output gram_row_t chol_o,
    input  logic      chol_ready_i,

    output logic      neu_a_valid_o,
    output gram_row_t neu_a_o,
    input  logic      neu_a_ready_i,

    output logic      neu_g_valid_o,
    output gram_row_t neu_g_o,
    input  logic      neu_g_ready_i,

    output logic         neu_check_valid_o,
    output group_check_t neu_check_o,
    input  logic         neu_check_ready_i,

    output logic      former_g_valid_o,
    output gram_row_t former_g_o,
    input  logic      former_g_ready_i
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned Slots = 2;
  localparam int unsigned BufferDepth = Slots * MaxLayers;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned NoteDepth = 8;
  localparam int unsigned NoteCountWidth = $clog2(NoteDepth + 1);
  localparam int unsigned RowCountWidth = LayerCountWidth;

  localparam int unsigned BoundIndexWidth = $clog2(BoundEntries);

  localparam logic [PhiWidth-1:0] PhiOne = PhiWidth'(256);

  typedef struct packed {
    group_tag_t                      tag;
    logic signed [ExponentWidth-1:0] g_exponent;
    logic [LayerIndexWidth-1:0]      row;
    logic                            last;
    row18_t                          a;
  } stored_row_t;

  // The readers take the A field only, so the output FIFO holds no G field
  typedef struct packed {
    logic        neumann;
    stored_row_t row;
  } out_row_t;

  // ===========================================================================
  // Job decisions
  // ===========================================================================

  // The reserved antenna code indexes past the table, and reads zero
  function automatic logic [BoundWidth-1:0] bound_entry(logic [BoundIndexWidth-1:0] index);
    logic [BoundWidth-1:0] value;
    value = '0;
    for (int entry = 0; entry < BoundEntries; entry++) begin
      if (index == BoundIndexWidth'(entry)) begin
        value = NeumannBound[entry];
      end
    end
    return value;
  endfunction

  inverse_mode_e                       mode;
  logic          [BoundIndexWidth-1:0] bound_index;
  logic          [     BoundWidth-1:0] bound_q;
  logic          [     BoundWidth-1:0] level_product_q;
  logic                                bound_ok_q;
  logic                                static_q;
  logic                                static_neumann_q;
  logic          [          Lanes-1:0] lane_mask_q;
  logic                                forced_neumann;

  assign mode = job_ctx_i.tmpl.inverse_mode;
  assign forced_neumann = (mode == INV_NEUMANN) || (mode == INV_MATCHED);
  assign bound_index = {job_ctx_i.tmpl.antennas, 4'(job_ctx_i.tmpl.layers - LayerCountWidth'(1))};

  // The context is stable for a whole job, and the first row comes long
  // after it changes, so these registers settle in time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q          <= '0;
      level_product_q  <= '0;
      bound_ok_q       <= 1'b0;
      static_q         <= 1'b1;
      static_neumann_q <= 1'b0;
      lane_mask_q      <= '0;
    end else begin
      bound_q <= bound_entry(bound_index);
      level_product_q <= job_ctx_i.tmpl.neumann_tau * job_ctx_i.tmpl.neumann_level;
      bound_ok_q <= (bound_q <= level_product_q);
      static_q         <= (mode == INV_CHOLESKY) ||
                          (forced_neumann && !job_ctx_i.tmpl.fallback_enable) ||
                          ((mode == INV_AUTO) && !bound_ok_q) ||
                          !(mode inside {INV_MATCHED, INV_NEUMANN, INV_CHOLESKY, INV_AUTO});
      static_neumann_q <= forced_neumann && !job_ctx_i.tmpl.fallback_enable;
      for (int lane = 0; lane < Lanes; lane++) begin
        lane_mask_q[lane] <= (LayerCountWidth'(lane) < job_ctx_i.tmpl.layers);
      end
    end
  end

  // ===========================================================================
  // Input and row buffer
  // ===========================================================================

  typedef struct packed {
    logic [Slots-1:0]                    complete;
    logic [Slots-1:0]                    decided;
    logic [Slots-1:0][RowCountWidth-1:0] written;
    logic                                write_slot;
    logic                                read_slot;
    logic [RowCountWidth-1:0]            read_row;
    logic                                read_valid;
    logic                                dec_slot;
    logic [Slots-1:0]                    slot_neumann;
    group_check_t [Slots-1:0]            slot_check;
    logic [NoteCountWidth-1:0]           pending;
  } buffer_t;

  localparam buffer_t BufferIdle = '0;

  buffer_t                           buffer_q;
  logic                              accept;
  logic                              note_room;
  logic                              read_en;
  logic                              read_last;
  logic                              read_route_known;
  logic                              read_stamp_q;
  logic                              read_neumann_q;
  group_check_t                      read_check_q;
  logic                              phi_valid;
  logic                              dec_neumann;
  group_check_t                      dec_check;
  stored_row_t                       write_row;
  stored_row_t                       read_row;
  logic         [ OutCountWidth-1:0] out_count;
  logic                              bypass;
  logic         [NoteCountWidth-1:0] check_count;
  logic         [NoteCountWidth-1:0] route_count;

  // Groups accepted but not yet decided each owe one entry in both queues
  assign note_room = (32'(buffer_q.pending) + 32'(check_count) < NoteDepth) &&
                     (32'(buffer_q.pending) + 32'(route_count) < NoteDepth);
  assign a_ready_o = !buffer_q.complete[buffer_q.write_slot] &&
                     ((buffer_q.written[buffer_q.write_slot] != '0) || note_room);
  assign accept = a_valid_i && a_ready_o;

  assign write_row.tag = a_i.tag;
  assign write_row.g_exponent = a_i.g_exponent;
  assign write_row.row = a_i.row;
  assign write_row.last = a_i.last;
  assign write_row.a = a_i.a;

  mtn_ram_1r1w #(
      .Width($bits(stored_row_t)),
      .Depth(BufferDepth)
  ) u_rows (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (accept),
      .write_addr_i({buffer_q.write_slot, a_i.row}),
      .write_data_i(write_row),
      .read_en_i   (read_en),
      .read_addr_i ({buffer_q.read_slot, buffer_q.read_row[LayerIndexWidth-1:0]}),
      .read_data_o (read_row)
  );

  // Read a row once it is written and its route is known. The last row of a
  // Cholesky group also waits for phi, because it carries phi in its tag. The
  // Neumann unit gets phi on its own port, so its rows do not wait.
  assign read_route_known = static_q || buffer_q.decided[buffer_q.read_slot];
  assign read_last = buffer_q.complete[buffer_q.read_slot] &&
                     (buffer_q.read_row ==
                      buffer_q.written[buffer_q.read_slot] - RowCountWidth'(1));
  assign read_en = (buffer_q.read_row < buffer_q.written[buffer_q.read_slot]) &&
                   read_route_known &&
                   (!read_last || buffer_q.decided[buffer_q.read_slot] ||
                    (static_q && static_neumann_q)) &&
                   (32'(out_count) + 32'(buffer_q.read_valid) < OutDepth);

  // A row of a group whose route is fixed goes straight to the output when the
  // reader has caught up, which saves the two cycles through the buffer
  assign bypass = accept && static_q && (buffer_q.read_slot == buffer_q.write_slot) &&
                  (buffer_q.read_row == buffer_q.written[buffer_q.write_slot]) &&
                  !buffer_q.read_valid &&
                  (out_count < OutCountWidth'(OutDepth)) && (!a_i.last || static_neumann_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_q <= BufferIdle;
    end else if (job_clear_i) begin
      buffer_q <= BufferIdle;
    end else begin
      buffer_q.read_valid <= read_en;
      buffer_q.pending <= buffer_q.pending +
          NoteCountWidth'(accept && (buffer_q.written[buffer_q.write_slot] == '0)) -
          NoteCountWidth'(phi_valid);

      // Writer
      if (accept) begin
        buffer_q.written[buffer_q.write_slot] <=
            buffer_q.written[buffer_q.write_slot] + RowCountWidth'(1);
        if (a_i.last) begin
          buffer_q.complete[buffer_q.write_slot] <= 1'b1;
          buffer_q.write_slot                    <= !buffer_q.write_slot;
        end
      end

      // Decision of the oldest undecided group. A group sent to the Neumann
      // unit by a fixed route may have left its slot already.
      if (phi_valid) begin
        if (!(static_q && static_neumann_q)) begin
          buffer_q.decided[buffer_q.dec_slot] <= 1'b1;
        end
        buffer_q.slot_neumann[buffer_q.dec_slot] <= dec_neumann;
        buffer_q.slot_check[buffer_q.dec_slot]   <= dec_check;
        buffer_q.dec_slot                        <= !buffer_q.dec_slot;
      end

      // Reader, which the clear of a finished slot must follow
      if (read_en || bypass) begin
        if (read_en ? read_last : a_i.last) begin
          buffer_q.read_row                     <= '0;
          buffer_q.read_slot                    <= !buffer_q.read_slot;
          buffer_q.complete[buffer_q.read_slot] <= 1'b0;
          buffer_q.decided[buffer_q.read_slot]  <= 1'b0;
          buffer_q.written[buffer_q.read_slot]  <= '0;
        end else begin
          buffer_q.read_row <= buffer_q.read_row + RowCountWidth'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_en) begin
      read_neumann_q <= static_q ? static_neumann_q : buffer_q.slot_neumann[buffer_q.read_slot];
      read_check_q <= buffer_q.slot_check[buffer_q.read_slot];
      read_stamp_q   <= read_last &&
          !(static_q ? static_neumann_q : buffer_q.slot_neumann[buffer_q.read_slot]);
    end
  end

  // ===========================================================================
  // A outputs
  // ===========================================================================

  out_row_t out_in;
  logic     out_in_ready;
  out_row_t out_head;
  logic     out_valid;
  logic     out_pop;

  always_comb begin
    out_in                   = '0;
    out_in.neumann           = bypass ? static_neumann_q : read_neumann_q;
    out_in.row.tag           = bypass ? write_row.tag : read_row.tag;
    out_in.row.tag.divergent = 1'b0;
    out_in.row.tag.fallback  = 1'b0;
    out_in.row.tag.phi       = '0;
    out_in.row.g_exponent    = bypass ? write_row.g_exponent : read_row.g_exponent;
    out_in.row.row           = bypass ? write_row.row : read_row.row;
    out_in.row.last          = bypass ? write_row.last : read_row.last;
    out_in.row.a             = bypass ? write_row.a : read_row.a;
    if (read_stamp_q && !bypass) begin
      out_in.row.tag.divergent = read_check_q.divergent;
      out_in.row.tag.fallback  = read_check_q.fallback;
      out_in.row.tag.phi       = read_check_q.phi;
    end
  end

  mtn_fifo #(
      .Width($bits(out_row_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .in_valid_i (buffer_q.read_valid || bypass),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(out_valid),
      .out_ready_i(out_pop),
      .out_data_o (out_head),
      .count_o    (out_count)
  );

  assign chol_valid_o  = out_valid && !out_head.neumann;
  assign neu_a_valid_o = out_valid && out_head.neumann;
  always_comb begin
    chol_o            = '0;
    chol_o.tag        = out_head.row.tag;
    chol_o.g_exponent = out_head.row.g_exponent;
    chol_o.row        = out_head.row.row;
    chol_o.last       = out_head.row.last;
    chol_o.a          = out_head.row.a;
  end

  assign neu_a_o = chol_o;
  assign out_pop = out_head.neumann ? neu_a_ready_i : chol_ready_i;

  // ===========================================================================
  // Group value phi
  // ===========================================================================

  logic [PhiWidth-1:0] phi_q;

  mtn_monitor_phi u_phi (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .lane_mask_i(lane_mask_q),
      .row_valid_i(accept),
      .row_i      (a_i.row),
      .last_i     (a_i.last),
      .a_i        (a_i.a),
      .phi_valid_o(phi_valid),
      .phi_o      (phi_q)
  );

  // ===========================================================================
  // Route of the group
  // ===========================================================================

  logic divergent;

  assign divergent = (phi_q >= PhiOne);

  always_comb begin
    dec_check.phi       = phi_q;
    dec_check.divergent = divergent;
    dec_check.fallback  = 1'b0;
    dec_neumann         = 1'b0;
    case (mode)
      INV_NEUMANN, INV_MATCHED: begin
        if (job_ctx_i.tmpl.fallback_enable && divergent) begin
          dec_check.fallback = 1'b1;
        end else begin
          dec_neumann = 1'b1;
        end
      end
      INV_AUTO: dec_neumann = bound_ok_q && !divergent && (phi_q <= job_ctx_i.tmpl.neumann_level);
      default:  dec_neumann = 1'b0;
    endcase
  end

  // Monitor fields for the Neumann unit, and routes for the G rows
  logic route_head;
  logic check_in_ready;
  logic route_in_ready;
  logic route_valid;
  logic route_pop;

  mtn_fifo #(
      .Width($bits(group_check_t)),
      .Depth(NoteDepth)
  ) u_checks (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .in_valid_i (phi_valid && dec_neumann),
      .in_ready_o (check_in_ready),
      .in_data_i  (dec_check),
      .out_valid_o(neu_check_valid_o),
      .out_ready_i(neu_check_ready_i),
      .out_data_o (neu_check_o),
      .count_o    (check_count)
  );

  mtn_fifo #(
      .Width(1),
      .Depth(NoteDepth)
  ) u_routes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (job_clear_i),
      .in_valid_i (phi_valid && !static_q),
      .in_ready_o (route_in_ready),
      .in_data_i  (dec_neumann),
      .out_valid_o(route_valid),
      .out_ready_i(route_pop),
      .out_data_o (route_head),
      .count_o    (route_count)
  );

  // ===========================================================================
  // G rows
  // ===========================================================================

  logic g_route_known;
  logic g_route_neumann;

  assign g_route_known    = static_q || route_valid;
  assign g_route_neumann  = static_q ? static_neumann_q : route_head;
  assign former_g_valid_o = g_valid_i && g_route_known && !g_route_neumann;
  assign neu_g_valid_o    = g_valid_i && g_route_known && g_route_neumann;
  assign former_g_o       = g_i;
  assign neu_g_o          = g_i;
  assign g_ready_o        = g_route_known && (g_route_neumann ? neu_g_ready_i : former_g_ready_i);
  assign route_pop        = g_valid_i && g_ready_o && g_i.last && !static_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT(
      monitor_rows_in_order,
      accept && !job_clear_i |-> (RowCountWidth'(a_i.row) == buffer_q.written[buffer_q.write_slot]))
  `MTN_ASSERT(monitor_check_room, (phi_valid && dec_neumann) |-> check_in_ready)
  `MTN_ASSERT(monitor_route_room, (phi_valid && !static_q) |-> route_in_ready)
  `MTN_ASSERT(monitor_out_room, (buffer_q.read_valid || bypass) |-> out_in_ready)
  `MTN_ASSERT(monitor_one_source, !(buffer_q.read_valid && bypass))
  `MTN_ASSERT(
      monitor_decision_slot,
      (phi_valid && !(static_q && static_neumann_q)) |-> !buffer_q.decided[buffer_q.dec_slot])
  `MTN_ASSERT(monitor_pending, phi_valid |-> (buffer_q.pending != '0))
  `MTN_ASSERT(monitor_static_route, (phi_valid && static_q) |-> (dec_neumann == static_neumann_q))
  `MTN_ASSERT_HANDSHAKE(monitor_chol, chol_valid_o, chol_ready_i || job_clear_i, chol_o)
  `MTN_ASSERT_HANDSHAKE(monitor_neu_a, neu_a_valid_o, neu_a_ready_i || job_clear_i, neu_a_o)
  `MTN_ASSERT_HANDSHAKE(monitor_neu_g, neu_g_valid_o, neu_g_ready_i || job_clear_i, neu_g_o)
  `MTN_ASSERT_HANDSHAKE(monitor_former_g, former_g_valid_o, former_g_ready_i || job_clear_i,
                        former_g_o)
  `MTN_ASSERT_HANDSHAKE(monitor_check, neu_check_valid_o, neu_check_ready_i || job_clear_i,
                        neu_check_o)
  `MTN_ASSERT_KNOWN(monitor_a_ready_known, a_ready_o)
  `MTN_ASSERT_KNOWN(monitor_g_ready_known, g_ready_o)

endmodule
