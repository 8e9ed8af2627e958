// =============================================================================
// mtn_read_engine.sv
// AXI4 read engine with in-order reorder buffer
// =============================================================================

`include "mtn_assert.svh"

module mtn_read_engine
  import mtn_pkg::*;
  import mtn_dma_pkg::*;
#(
    parameter int unsigned RobDepth = 256,
    parameter int unsigned Bursts   = 64
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic abort_i,

    // Burst requests
    input  logic      req_valid_i,
    input  read_req_t req_i,
    output logic      req_ready_o,

    // AXI4 read channels
    output axi_ax_t ar_o,
    output logic    arvalid_o,
    input  logic    arready_i,
    input  axi_r_t  r_i,
    input  logic    rvalid_i,
    output logic    rready_o,

    // Beats in issue order
    output logic                          out_valid_o,
    output logic       [AxiDataWidth-1:0] out_data_o,
    output logic                          out_error_o,
    output read_kind_e                    out_kind_o,
    input  logic                          out_ready_i,

    output logic idle_o,
    output logic outstanding_o,
    output logic quiet_o,
    output logic error_o
);

  localparam int unsigned RobAddrWidth = $clog2(RobDepth);
  localparam int unsigned SlotWidth = $clog2(Bursts);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned KindWidth = $bits(read_kind_e);
  localparam int unsigned OutWidth = AxiDataWidth + 1 + KindWidth;

  // ===========================================================================
  // Burst slots, one per AXI ID, allocated and retired in issue order
  // ===========================================================================

  typedef struct packed {
    logic [SlotWidth-1:0]       issue_slot;
    logic [SlotWidth-1:0]       retire_slot;
    logic [SlotWidth:0]         slots_used;
    logic [RobAddrWidth-1:0]    rob_alloc;
    logic [RobAddrWidth:0]      rob_free;
    logic [BurstBeatsWidth-1:0] retire_count;
    logic [RobAddrWidth-1:0]    release_ptr;
  } ledger_t;

  localparam ledger_t LedgerIdle = '{rob_free: (RobAddrWidth + 1)'(RobDepth), default: '0};

  ledger_t                          ledger_q;

  logic       [   RobAddrWidth-1:0] slot_base_q     [Bursts];
  logic       [BurstBeatsWidth-1:0] slot_beats_q    [Bursts];
  logic       [BurstBeatsWidth-1:0] slot_recv_q     [Bursts];
  read_kind_e                       slot_kind_q     [Bursts];

  axi_ax_t                          ar_q;
  logic                             arvalid_q;
  axi_ax_t                          ar_next;
  axi_ax_t                          ar_skid;
  ar_fields_t                       ar_skid_q;
  logic                             ar_skid_valid_q;
  logic                             rready_q;

  // The ports have their own flops, because the block's output delay leaves
  // no room for the internal loads of arvalid_q and rready_q
  (* keep *)logic                             arvalid_port_q;
  (* keep *)logic                             rready_port_q;

  logic                             accept;
  logic                             ar_free;

  // Release side
  logic                             release_read;
  logic                             retire_last;
  logic                             read_pending_q;
  logic                             read_error_q;
  read_kind_e                       read_kind_q;
  logic       [  OutCountWidth-1:0] out_count;
  logic       [   AxiDataWidth-1:0] rob_read_data;

  // Receive side
  logic                             r_fire;
  logic       [      SlotWidth-1:0] r_slot;
  logic                             r_valid_q;
  logic                             r_error_q;
  logic       [   AxiDataWidth-1:0] r_data_q;
  logic       [      SlotWidth-1:0] r_slot_q;
  logic                             r_last_q;
  logic       [   RobAddrWidth-1:0] r_write_addr;

  logic       [       RobDepth-1:0] beat_valid_q;
  logic       [       RobDepth-1:0] beat_error_q;

  // ===========================================================================
  // Request admission
  // ===========================================================================

  // A burst is admitted only with a free ID and its beats reserved in the
  // buffer, so R can always be taken. rready_q also keeps requests out until
  // the first edge after reset. During an abort every request is taken and
  // dropped, so no walker is left holding one when the job is cleared.
  // Admission looks at the AR skid entry rather than at ARREADY, so the
  // request handshake and the ledger adders carry no path from the port.
  assign ar_free = !arvalid_q || arready_i;
  assign req_ready_o = rready_q && (abort_i || (!ar_skid_valid_q &&
                       (ledger_q.slots_used != (SlotWidth + 1)'(Bursts)) &&
                       (ledger_q.rob_free >= (RobAddrWidth + 1)'(req_i.beats))));
  assign accept = req_valid_i && req_ready_o && !abort_i;

  assign ar_o = ar_q;
  assign arvalid_o = arvalid_port_q;
  assign rready_o = rready_port_q;

  always_comb begin
    ar_next       = '0;
    ar_next.id    = AxiIdWidth'(ledger_q.issue_slot);
    ar_next.addr  = req_i.addr;
    ar_next.len   = AxiLenWidth'(req_i.beats - 1'b1);
    ar_next.size  = AxiSize64;
    ar_next.burst = AxiBurstIncr;

    ar_skid       = ar_next;
    ar_skid.id    = ar_skid_q.id;
    ar_skid.addr  = ar_skid_q.addr;
    ar_skid.len   = ar_skid_q.len;
  end

  // AR register with one skid entry behind it. An abort drops the skid
  // entry, because a burst not yet presented on AR must never appear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arvalid_q       <= 1'b0;
      arvalid_port_q  <= 1'b0;
      ar_skid_valid_q <= 1'b0;
      ar_q            <= '0;
      rready_q        <= 1'b0;
      rready_port_q   <= 1'b0;
    end else begin
      rready_q      <= 1'b1;
      rready_port_q <= 1'b1;
      if (clear_i) begin
        arvalid_q       <= 1'b0;
        arvalid_port_q  <= 1'b0;
        ar_skid_valid_q <= 1'b0;
        ar_q            <= '0;
      end else if (abort_i) begin
        ar_skid_valid_q <= 1'b0;
        if (arready_i) begin
          arvalid_q      <= 1'b0;
          arvalid_port_q <= 1'b0;
        end
      end else if (ar_free) begin
        arvalid_q       <= ar_skid_valid_q || accept;
        arvalid_port_q  <= ar_skid_valid_q || accept;
        ar_skid_valid_q <= 1'b0;
        if (ar_skid_valid_q) begin
          ar_q <= ar_skid;
        end else if (accept) begin
          ar_q <= ar_next;
        end
      end else if (accept) begin
        ar_skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!ar_free && accept) begin
      ar_skid_q.id   <= ar_next.id;
      ar_skid_q.addr <= ar_next.addr;
      ar_skid_q.len  <= ar_next.len;
    end
  end

  // ===========================================================================
  // Slot bookkeeping
  // ===========================================================================

  assign retire_last = (ledger_q.retire_count + 1'b1) == slot_beats_q[ledger_q.retire_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ledger_q <= LedgerIdle;
    end else if (clear_i) begin
      ledger_q <= LedgerIdle;
    end else begin
      if (accept) begin
        ledger_q.issue_slot <= ledger_q.issue_slot + 1'b1;
        ledger_q.rob_alloc  <= ledger_q.rob_alloc + RobAddrWidth'(req_i.beats);
      end

      if (release_read) begin
        ledger_q.release_ptr <= ledger_q.release_ptr + 1'b1;
        if (retire_last) begin
          ledger_q.retire_slot  <= ledger_q.retire_slot + 1'b1;
          ledger_q.retire_count <= '0;
        end else begin
          ledger_q.retire_count <= ledger_q.retire_count + 1'b1;
        end
      end

      ledger_q.slots_used <= ledger_q.slots_used + (SlotWidth + 1)'(accept)
                    - (SlotWidth + 1)'(release_read && retire_last);
      ledger_q.rob_free   <= ledger_q.rob_free + (RobAddrWidth + 1)'(release_read)
                    - (accept ? (RobAddrWidth + 1)'(req_i.beats) : '0);
    end
  end

  // Slot tables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Bursts; slot++) begin
        slot_base_q[slot]  <= '0;
        slot_beats_q[slot] <= '0;
        slot_recv_q[slot]  <= '0;
        slot_kind_q[slot]  <= READ_DATA;
      end
    end else begin
      if (r_valid_q) begin
        slot_recv_q[r_slot_q] <= slot_recv_q[r_slot_q] + 1'b1;
      end
      if (accept) begin
        slot_base_q[ledger_q.issue_slot]  <= ledger_q.rob_alloc;
        slot_beats_q[ledger_q.issue_slot] <= req_i.beats;
        slot_recv_q[ledger_q.issue_slot]  <= '0;
        slot_kind_q[ledger_q.issue_slot]  <= req_i.kind;
      end
    end
  end

  // ===========================================================================
  // Receive into the buffer
  // ===========================================================================

  // The beat is registered before its buffer address is looked up, because
  // the R inputs arrive late in the cycle.
  assign r_fire = rvalid_i && rready_q;
  assign r_slot = r_i.id[SlotWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else if (clear_i) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      r_data_q  <= r_i.data;
      r_error_q <= (r_i.resp != AxiRespOkay);
      r_slot_q  <= r_slot;
      r_last_q  <= r_i.last;
    end
  end

  assign r_write_addr = slot_base_q[r_slot_q] + RobAddrWidth'(slot_recv_q[r_slot_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= '0;
      beat_error_q <= '0;
    end else if (clear_i) begin
      beat_valid_q <= '0;
      beat_error_q <= '0;
    end else begin
      if (release_read) begin
        beat_valid_q[ledger_q.release_ptr] <= 1'b0;
      end
      if (r_valid_q) begin
        beat_valid_q[r_write_addr] <= 1'b1;
        beat_error_q[r_write_addr] <= r_error_q;
      end
    end
  end

  mtn_ram_1r1w #(
      .Width(AxiDataWidth),
      .Depth(RobDepth)
  ) u_rob_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (r_valid_q),
      .write_addr_i(r_write_addr),
      .write_data_i(r_data_q),
      .read_en_i   (release_read),
      .read_addr_i (ledger_q.release_ptr),
      .read_data_o (rob_read_data)
  );

  // ===========================================================================
  // Release in issue order
  // ===========================================================================

  // The output FIFO has room for every read in flight, so a one-cycle RAM
  // latency never costs a beat per cycle.
  assign release_read = beat_valid_q[ledger_q.release_ptr] &&
                        ((out_count + OutCountWidth'(read_pending_q)) < OutCountWidth'(OutDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_error_q   <= 1'b0;
      read_kind_q    <= READ_DATA;
    end else if (clear_i) begin
      read_pending_q <= 1'b0;
      read_error_q   <= 1'b0;
      read_kind_q    <= READ_DATA;
    end else begin
      read_pending_q <= release_read;
      if (release_read) begin
        read_error_q <= beat_error_q[ledger_q.release_ptr];
        read_kind_q  <= slot_kind_q[ledger_q.retire_slot];
      end
    end
  end

  logic [OutWidth-1:0] out_word;
  logic                out_fifo_ready;

  mtn_fifo #(
      .Width(OutWidth),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (read_pending_q),
      .in_ready_o (out_fifo_ready),
      .in_data_i  ({read_kind_q, read_error_q, rob_read_data}),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_word),
      .count_o    (out_count)
  );

  assign out_data_o    = out_word[AxiDataWidth-1:0];
  assign out_error_o   = out_word[AxiDataWidth];
  assign out_kind_o    = read_kind_e'(out_word[AxiDataWidth+1+:KindWidth]);

  assign outstanding_o = (ledger_q.slots_used != '0) || arvalid_q || ar_skid_valid_q;
  assign idle_o        = !outstanding_o && !out_valid_o && !read_pending_q && !r_valid_q;

  // ===========================================================================
  // Bus state for the abort sequence
  // ===========================================================================

  // Beats still due on R. The abort waits for this count rather than for
  // the release, which can stall behind a consumer that no longer reads.
  // A beat is counted off a cycle late, from its input register, to keep
  // RVALID off the adder.
  logic [RobAddrWidth:0] beats_due_q;
  logic                  error_q;
  logic                  ar_drop;
  logic [RobAddrWidth:0] skid_beats;

  assign ar_drop    = abort_i && ar_skid_valid_q;
  assign skid_beats = (RobAddrWidth + 1)'(ar_skid_q.len) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_due_q <= '0;
      error_q     <= 1'b0;
    end else if (clear_i) begin
      beats_due_q <= '0;
      error_q     <= 1'b0;
    end else begin
      beats_due_q <= beats_due_q + (accept ? (RobAddrWidth + 1)'(req_i.beats) : '0)
                   - (RobAddrWidth + 1)'(r_valid_q) - (ar_drop ? skid_beats : '0);
      error_q <= r_valid_q && r_error_q && (slot_kind_q[r_slot_q] != READ_DESCRIPTOR);
    end
  end

  assign quiet_o = !arvalid_q && !ar_skid_valid_q && (beats_due_q == '0) && !r_valid_q && !error_q;
  assign error_o = error_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [SlotWidth-1:0] r_slot_age;
  assign r_slot_age = r_i.id[SlotWidth-1:0] - ledger_q.retire_slot;
`endif

  `MTN_ASSERT_HANDSHAKE(read_ar, arvalid_o, arready_i, ar_o)
  `MTN_ASSERT(read_skid_behind_ar, ar_skid_valid_q |-> arvalid_q)
  `MTN_ASSERT(read_rready_after_reset, $past(rst_ni) |-> rready_o)
  `MTN_COVER(read_ar_skid_used, ar_skid_valid_q)
  `MTN_COVER(read_ar_skid_dropped, ar_drop)
  `MTN_ASSERT_HANDSHAKE(read_r, rvalid_i, rready_o, r_i)
  `MTN_ASSERT_HANDSHAKE(read_out, out_valid_o, out_ready_i || clear_i, {out_kind_o, out_error_o,
                                                                        out_data_o})
  `MTN_ASSERT_KNOWN(read_arvalid_known, arvalid_o)
  `MTN_ASSERT_KNOWN(read_out_valid_known, out_valid_o)
  `MTN_ASSERT(read_ar_len, arvalid_o |-> (ar_o.len < AxiLenWidth'(AxiMaxBurst)))
  `MTN_ASSERT(read_ar_aligned, arvalid_o |-> (ar_o.addr[BeatShift-1:0] == '0))
  `MTN_ASSERT(
      read_ar_page,
      arvalid_o |-> ({1'b0, ar_o.addr[BeatShift+:PageBeatWidth]} + ar_o.len[PageBeatWidth:0] < (PageBeatWidth + 1)'(PageBeats)))
  `MTN_ASSERT(read_req_beats,
              req_valid_i |-> (req_i.beats != '0) && (req_i.beats <= BurstBeatsWidth'(AxiMaxBurst)))
  `MTN_ASSERT(read_r_id_range, rvalid_i |-> (32'(r_i.id) < Bursts))
  `MTN_ASSERT(read_r_outstanding, rvalid_i |-> ((SlotWidth + 1)'(r_slot_age) < ledger_q.slots_used))
  `MTN_ASSERT(
      read_r_last,
      r_valid_q |-> (r_last_q == ((slot_recv_q[r_slot_q] + 1'b1) == slot_beats_q[r_slot_q])))
  `MTN_ASSERT(read_r_overrun, r_valid_q |-> (slot_recv_q[r_slot_q] < slot_beats_q[r_slot_q]))
  `MTN_ASSERT(read_rob_no_overwrite, r_valid_q |-> !beat_valid_q[r_write_addr])
  `MTN_ASSERT(read_rob_release_valid, release_read |-> beat_valid_q[ledger_q.release_ptr])
  `MTN_ASSERT(read_rob_free_range, ledger_q.rob_free <= (RobAddrWidth + 1)'(RobDepth))
  `MTN_ASSERT(read_slots_range, ledger_q.slots_used <= (SlotWidth + 1)'(Bursts))
  `MTN_ASSERT(read_out_no_overflow, read_pending_q |-> out_fifo_ready)
  `MTN_ASSERT(read_release_in_window, release_read |-> (ledger_q.slots_used != '0))
  `MTN_ASSERT(read_due_range, beats_due_q <= (RobAddrWidth + 1)'(RobDepth))
  `MTN_ASSERT(read_r_due, rvalid_i |-> (beats_due_q != '0))
  `MTN_ASSERT(read_no_ar_in_abort, abort_i && $past(abort_i) |-> !(arvalid_o && !$past(arvalid_o)))
  `MTN_COVER(read_abort_with_due, abort_i && !$past(abort_i) && (beats_due_q != '0))
  `MTN_COVER(read_slots_full, ledger_q.slots_used == (SlotWidth + 1)'(Bursts))
  `MTN_COVER(read_rob_full, ledger_q.rob_free == '0)

endmodule
