// =============================================================================
// mtn_write_engine.sv
// AXI4 write engine with burst forming and staging
// =============================================================================

`include "mtn_assert.svh"

module mtn_write_engine
  import mtn_pkg::*;
  import mtn_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic abort_i,

    // LLR beats and group reports
    input  logic     llr_valid_i,
    input  wr_beat_t llr_i,
    output logic     llr_ready_o,
    input  logic     rep_valid_i,
    input  wr_beat_t rep_i,
    output logic     rep_ready_o,

    // AXI4 write channels
    output axi_ax_t aw_o,
    output logic    awvalid_o,
    input  logic    awready_i,
    output axi_w_t  w_o,
    output logic    wvalid_o,
    input  logic    wready_i,
    input  axi_b_t  b_i,
    input  logic    bvalid_i,
    output logic    bready_o,

    output logic idle_o,
    output logic outstanding_o,
    output logic quiet_o,
    output logic error_o
);

  localparam int unsigned BeatWidth = $bits(wr_beat_t);
  localparam int unsigned StageWidth = AxiDataWidth + AxiStrbWidth;
  localparam int unsigned StageAddrWidth = $clog2(StageDepth);
  localparam int unsigned PendingWidth = $clog2(WriteBursts + 1);
  localparam int unsigned BurstQueueDepth = 8;
  localparam int unsigned QueueCountWidth = $clog2(BurstQueueDepth + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned AgeWidth = 4;
  localparam int unsigned ReportWait = 2;
  localparam int unsigned IdWidth = $clog2(WriteIds);

  // ===========================================================================
  // Input queues and port choice
  // ===========================================================================

  // Both ports stay closed until the first edge after reset
  logic live_q;
  logic llr_in_ready;
  logic rep_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign llr_ready_o = live_q && llr_in_ready;
  assign rep_ready_o = live_q && rep_in_ready;

  logic     llr_valid;
  wr_beat_t llr_beat;
  logic     llr_ready;
  logic     rep_valid;
  wr_beat_t rep_beat;
  logic     rep_ready;

  // Two-entry register queues rather than skid buffers. Port data then only
  // meets the early push enable, and the late burst decision selects between
  // registers, so hold buffers on the port bits stay off the register paths.
  mtn_fifo #(
      .Width(BeatWidth),
      .Depth(2)
  ) u_llr_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (llr_valid_i && live_q),
      .in_ready_o (llr_in_ready),
      .in_data_i  (llr_i),
      .out_valid_o(llr_valid),
      .out_ready_i(llr_ready),
      .out_data_o (llr_beat),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  mtn_fifo #(
      .Width(BeatWidth),
      .Depth(2)
  ) u_rep_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (rep_valid_i && live_q),
      .in_ready_o (rep_in_ready),
      .in_data_i  (rep_i),
      .out_valid_o(rep_valid),
      .out_ready_i(rep_ready),
      .out_data_o (rep_beat),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Open burst
  typedef struct packed {
    logic                       valid;
    logic                       sealed;
    logic [AxiAddrWidth-1:0]    addr;
    logic [BeatAddrWidth-1:0]   next;
    logic [BurstBeatsWidth-1:0] beats;
    logic [AgeWidth-1:0]        age;
  } open_burst_t;

  localparam open_burst_t OpenIdle = '0;

  open_burst_t                open_q;

  logic                       take_rep;
  logic                       beat_valid;
  wr_beat_t                   beat;
  logic                       joinable;
  logic                       close_want;
  logic                       close_ok;
  logic                       accept;
  logic                       beat_page_end;
  logic                       seal;

  // A report waits while an LLR burst is still growing, so LLR bursts stay
  // long, but only for ReportWait cycles to keep its own hold time bounded.
  logic        [AgeWidth-1:0] rep_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rep_wait_q <= '0;
    end else if (clear_i || !rep_valid || rep_ready) begin
      rep_wait_q <= '0;
    end else if (rep_wait_q != {AgeWidth{1'b1}}) begin
      rep_wait_q <= rep_wait_q + 1'b1;
    end
  end

  assign take_rep = rep_valid && (!llr_valid || !open_q.valid || open_q.sealed ||
                                  (rep_wait_q >= AgeWidth'(ReportWait)));
  assign beat_valid = take_rep || llr_valid;
  assign beat = take_rep ? rep_beat : llr_beat;

  // ===========================================================================
  // Burst forming
  // ===========================================================================

  logic         [   StageAddrWidth:0] stage_count_q;
  logic         [ StageAddrWidth-1:0] stage_write_ptr_q;
  logic         [ StageAddrWidth-1:0] stage_read_ptr_q;
  logic                               stage_room;
  logic                               burst_ready;
  logic                               burst_valid;
  write_burst_t                       burst_head;
  logic                               stage_read;
  logic         [QueueCountWidth-1:0] burst_count;
  logic                               aw_free;
  logic                               aw_bypass;
  logic                               aw_load;

  assign stage_room = (stage_count_q != (StageAddrWidth + 1)'(StageDepth));
  assign beat_page_end = (beat.addr[BeatShift+:PageBeatWidth] == {PageBeatWidth{1'b1}});
  assign joinable      = open_q.valid && !open_q.sealed &&
                         (open_q.age < AgeWidth'(CloseAge)) &&
                         (beat.addr[AxiAddrWidth-1:BeatShift] == open_q.next);
  assign close_want    = open_q.valid &&
                         (open_q.sealed || (open_q.age >= AgeWidth'(CloseAge)) ||
                          (beat_valid && !joinable));
  assign close_ok = close_want && burst_ready;
  assign accept = beat_valid && stage_room && (joinable || !open_q.valid || close_ok) && !abort_i;

  // An abort empties the queues and drops their beats. The clear that ends
  // it drops a beat that entered in the last cycle of the abort, so no
  // queue output is withdrawn without its handshake.
  assign llr_ready = abort_i || clear_i || (accept && !take_rep);
  assign rep_ready = abort_i || clear_i || (accept && take_rep);

  // Sealed bursts close next cycle, so at most one burst closes per cycle
  assign seal = beat.flush || beat.last || beat_page_end ||
                (joinable && (open_q.beats == BurstBeatsWidth'(AxiMaxBurst - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= OpenIdle;
    end else if (clear_i) begin
      open_q <= OpenIdle;
    end else if (accept && joinable) begin
      open_q.sealed <= seal;
      open_q.next   <= open_q.next + 1'b1;
      open_q.beats  <= open_q.beats + 1'b1;
      open_q.age    <= open_q.age + 1'b1;
    end else if (accept) begin
      open_q.valid  <= 1'b1;
      open_q.sealed <= seal;
      open_q.addr   <= beat.addr;
      open_q.next   <= beat.addr[AxiAddrWidth-1:BeatShift] + 1'b1;
      open_q.beats  <= BurstBeatsWidth'(1);
      open_q.age    <= '0;
    end else if (close_ok) begin
      open_q.valid  <= 1'b0;
      open_q.sealed <= 1'b0;
    end else if (open_q.valid && (open_q.age != {AgeWidth{1'b1}})) begin
      open_q.age <= open_q.age + 1'b1;
    end
  end

  mtn_fifo #(
      .Width($bits(write_burst_t)),
      .Depth(BurstQueueDepth)
  ) u_burst_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (close_ok && !aw_bypass),
      .in_ready_o (burst_ready),
      .in_data_i  ({open_q.addr, open_q.beats}),
      .out_valid_o(burst_valid),
      .out_ready_i(aw_load && burst_valid),
      .out_data_o (burst_head),
      .count_o    (burst_count)
  );

  // ===========================================================================
  // Staging buffer
  // ===========================================================================

  logic [StageWidth-1:0] stage_read_data;

  mtn_ram_1r1w #(
      .Width(StageWidth),
      .Depth(StageDepth)
  ) u_stage_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (accept),
      .write_addr_i(stage_write_ptr_q),
      .write_data_i({beat.strb, beat.data}),
      .read_en_i   (stage_read),
      .read_addr_i (stage_read_ptr_q),
      .read_data_o (stage_read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_count_q     <= '0;
      stage_write_ptr_q <= '0;
      stage_read_ptr_q  <= '0;
    end else if (clear_i) begin
      stage_count_q     <= '0;
      stage_write_ptr_q <= '0;
      stage_read_ptr_q  <= '0;
    end else begin
      if (accept) begin
        stage_write_ptr_q <= stage_write_ptr_q + 1'b1;
      end
      if (stage_read) begin
        stage_read_ptr_q <= stage_read_ptr_q + 1'b1;
      end
      stage_count_q <= stage_count_q + (StageAddrWidth + 1)'(accept)
                     - (StageAddrWidth + 1)'(stage_read);
    end
  end

  // ===========================================================================
  // Address channel
  // ===========================================================================

  logic [   PendingWidth-1:0] b_pending_q;
  logic                       wq_ready;
  logic                       wq_valid;
  logic [BurstBeatsWidth-1:0] wq_beats;
  logic                       aw_fire;
  logic                       b_fire;
  logic                       awvalid_q;
  logic                       aw_move;
  logic                       aw_skid_valid_q;
  logic                       bready_q;
  logic                       b_fire_q;
  logic [   AxiAddrWidth-1:0] aw_addr_q;
  logic [BurstBeatsWidth-1:0] aw_beats_q;
  logic [    AxiLenWidth-1:0] aw_len_q;
  logic [   AxiAddrWidth-1:0] aw_skid_addr_q;
  logic [BurstBeatsWidth-1:0] aw_skid_beats_q;
  logic [    AxiLenWidth-1:0] aw_skid_len_q;
  logic [BurstBeatsWidth-1:0] load_beats;
  logic [   AxiAddrWidth-1:0] load_addr;
  logic [QueueCountWidth-1:0] wq_count;
  logic [BurstBeatsWidth-1:0] w_count_q;
  logic                       w_last;

  // A burst enters the AW stage only if the W length queue will still have
  // room when it leaves, because the queue is pushed on the bus handshake.
  // The stage is the AW register and one skid entry, and a burst is loaded
  // only while the skid entry is empty, so AWREADY never reaches the load.
  // An abort loads no burst, so the bursts already queued are dropped, and
  // it drops the burst in the skid entry, which has not been presented.
  assign aw_free = !aw_skid_valid_q &&
                   (wq_count < QueueCountWidth'(BurstQueueDepth - 1)) &&
                   (b_pending_q != PendingWidth'(WriteBursts)) && !abort_i;

  // A closing burst skips the empty queue to keep the beat hold time
  assign aw_bypass = close_ok && !burst_valid && aw_free;
  assign aw_load = aw_free && (burst_valid || close_ok);
  assign aw_fire = awvalid_q && awready_i;
  assign aw_move = !awvalid_q || awready_i;

  // AWVALID, WVALID and BREADY leave their own flops, because the block's
  // output delay leaves no room for the internal loads of the valid flops
  (* keep *) logic awvalid_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q       <= 1'b0;
      awvalid_port_q  <= 1'b0;
      aw_skid_valid_q <= 1'b0;
    end else if (clear_i) begin
      awvalid_q       <= 1'b0;
      awvalid_port_q  <= 1'b0;
      aw_skid_valid_q <= 1'b0;
    end else if (abort_i) begin
      aw_skid_valid_q <= 1'b0;
      if (awready_i) begin
        awvalid_q      <= 1'b0;
        awvalid_port_q <= 1'b0;
      end
    end else if (aw_move) begin
      awvalid_q       <= aw_skid_valid_q || aw_load;
      awvalid_port_q  <= aw_skid_valid_q || aw_load;
      aw_skid_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_skid_valid_q <= 1'b1;
    end
  end

  // Bursts take the write IDs in turn
  logic [IdWidth-1:0] next_id_q;
  logic [IdWidth-1:0] aw_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_id_q <= '0;
    end else if (clear_i) begin
      next_id_q <= '0;
    end else if (aw_load) begin
      next_id_q <= next_id_q + 1'b1;
    end
  end

  // AWLEN is registered with the burst, so every AW field leaves a flop.
  // The skid entry needs no ID of its own, because IDs are taken in turn
  // and the entry always leaves right after the AW register.
  assign load_beats = burst_valid ? burst_head.beats : open_q.beats;
  assign load_addr  = burst_valid ? burst_head.addr : open_q.addr;

  always_ff @(posedge clk_i) begin
    if (aw_move && !abort_i) begin
      if (aw_skid_valid_q) begin
        aw_addr_q  <= aw_skid_addr_q;
        aw_beats_q <= aw_skid_beats_q;
        aw_len_q   <= aw_skid_len_q;
        aw_id_q    <= aw_id_q + 1'b1;
      end else if (aw_load) begin
        aw_addr_q  <= load_addr;
        aw_beats_q <= load_beats;
        aw_len_q   <= AxiLenWidth'(load_beats - 1'b1);
        aw_id_q    <= next_id_q;
      end
    end else if (aw_load && !aw_move) begin
      aw_skid_addr_q  <= load_addr;
      aw_skid_beats_q <= load_beats;
      aw_skid_len_q   <= AxiLenWidth'(load_beats - 1'b1);
    end
  end

  assign awvalid_o  = awvalid_port_q;
  assign aw_o.id    = AxiIdWidth'(aw_id_q);
  assign aw_o.addr  = aw_addr_q;
  assign aw_o.len   = aw_len_q;
  assign aw_o.size  = AxiSize64;
  assign aw_o.burst = AxiBurstIncr;
  assign aw_o.cache = '0;
  assign aw_o.prot  = '0;
  assign b_fire     = bvalid_i && bready_q;

  mtn_fifo #(
      .Width(BurstBeatsWidth),
      .Depth(BurstQueueDepth)
  ) u_wlen_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (aw_fire),
      .in_ready_o (wq_ready),
      .in_data_i  (aw_beats_q),
      .out_valid_o(wq_valid),
      .out_ready_i(stage_read && w_last),
      .out_data_o (wq_beats),
      .count_o    (wq_count)
  );

  // ===========================================================================
  // Data channel
  // ===========================================================================

  logic                     read_pending_q;
  logic                     read_last_q;
  logic [OutCountWidth-1:0] w_out_count;
  logic                     w_out_ready;
  logic [     StageWidth:0] w_word;
  logic                     w_fifo_valid;
  logic                     w_load;
  logic                     wvalid_q;
  logic [     StageWidth:0] w_word_q;

  (* keep *)logic                     wvalid_port_q;

  assign w_last = (w_count_q + 1'b1) == wq_beats;
  assign stage_read = wq_valid &&
                      ((w_out_count + OutCountWidth'(read_pending_q)) < OutCountWidth'(OutDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q      <= '0;
      read_pending_q <= 1'b0;
      read_last_q    <= 1'b0;
    end else if (clear_i) begin
      w_count_q      <= '0;
      read_pending_q <= 1'b0;
      read_last_q    <= 1'b0;
    end else begin
      read_pending_q <= stage_read;
      if (stage_read) begin
        read_last_q <= w_last;
        w_count_q   <= w_last ? '0 : w_count_q + 1'b1;
      end
    end
  end

  mtn_fifo #(
      .Width(StageWidth + 1),
      .Depth(OutDepth)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (read_pending_q),
      .in_ready_o (w_out_ready),
      .in_data_i  ({read_last_q, stage_read_data}),
      .out_valid_o(w_fifo_valid),
      .out_ready_i(w_load),
      .out_data_o (w_word),
      .count_o    (w_out_count)
  );

  // W output register
  assign w_load = w_fifo_valid && (!wvalid_q || wready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_q      <= 1'b0;
      wvalid_port_q <= 1'b0;
    end else if (clear_i) begin
      wvalid_q      <= 1'b0;
      wvalid_port_q <= 1'b0;
    end else if (!wvalid_q || wready_i) begin
      wvalid_q      <= w_fifo_valid;
      wvalid_port_q <= w_fifo_valid;
    end
  end

  // Beats loaded during an abort finish their burst with no strobe set
  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_word_q <= w_word;
      if (abort_i) begin
        w_word_q[AxiDataWidth+:AxiStrbWidth] <= '0;
      end
    end
  end

  assign wvalid_o = wvalid_port_q;
  assign w_o.data = w_word_q[AxiDataWidth-1:0];
  assign w_o.strb = w_word_q[AxiDataWidth+:AxiStrbWidth];
  assign w_o.last = w_word_q[StageWidth];

  // ===========================================================================
  // Responses
  // ===========================================================================

  logic error_q;
  logic idle_q;

  (* keep *)logic bready_port_q;

  assign bready_o = bready_port_q;
  assign error_o  = error_q;
  assign idle_o   = idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_pending_q   <= '0;
      b_fire_q      <= 1'b0;
      bready_q      <= 1'b0;
      bready_port_q <= 1'b0;
      error_q       <= 1'b0;
      idle_q        <= 1'b0;
    end else if (clear_i) begin
      b_pending_q   <= '0;
      b_fire_q      <= 1'b0;
      bready_q      <= 1'b1;
      bready_port_q <= 1'b1;
      error_q       <= 1'b0;
      idle_q        <= 1'b0;
    end else begin
      bready_q <= 1'b1;
      bready_port_q <= 1'b1;
      b_fire_q <= b_fire;
      b_pending_q <= b_pending_q + PendingWidth'(aw_load) - PendingWidth'(b_fire_q) -
                     PendingWidth'(abort_i && aw_skid_valid_q);
      error_q <= b_fire && (b_i.resp != AxiRespOkay);
      idle_q      <= !llr_valid_i && !rep_valid_i && !llr_valid && !rep_valid && !open_q.valid && (stage_count_q == '0) &&
                     !burst_valid && !awvalid_q && !wq_valid && !read_pending_q &&
                     !w_fifo_valid && !wvalid_q && (b_pending_q == '0) && !aw_load;
    end
  end

  assign outstanding_o = (b_pending_q != '0) || (stage_count_q != '0) || open_q.valid;
  // A response is counted off a cycle late, from b_fire_q, to keep BVALID
  // off the adder. The count stays above zero until then.
  assign quiet_o = !awvalid_q && !wq_valid && !read_pending_q && !w_fifo_valid && !wvalid_q &&
                   (b_pending_q == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MTN_ASSERT_HANDSHAKE(write_aw, awvalid_o, awready_i, aw_o)
  `MTN_ASSERT(write_skid_behind_aw, aw_skid_valid_q |-> awvalid_q)
  `MTN_ASSERT(write_skid_id_next, aw_skid_valid_q |-> (next_id_q == aw_id_q + IdWidth'(2)))
  `MTN_ASSERT(write_bready_after_reset, $past(rst_ni) |-> bready_o)
  `MTN_COVER(write_aw_skid_used, aw_skid_valid_q)
  `MTN_COVER(write_aw_skid_dropped, abort_i && aw_skid_valid_q)
  `MTN_ASSERT_HANDSHAKE(write_w, wvalid_o, wready_i, w_o)
  `MTN_ASSERT_HANDSHAKE(write_b, bvalid_i, bready_o, b_i)
  `MTN_ASSERT_HANDSHAKE(write_llr_in, llr_valid_i, llr_ready_o || clear_i, llr_i)
  `MTN_ASSERT_HANDSHAKE(write_rep_in, rep_valid_i, rep_ready_o || clear_i, rep_i)
  `MTN_ASSERT_KNOWN(write_awvalid_known, awvalid_o)
  `MTN_ASSERT_KNOWN(write_wvalid_known, wvalid_o)
  `MTN_ASSERT(write_beat_aligned, beat_valid |-> (beat.addr[BeatShift-1:0] == '0))
  `MTN_ASSERT(write_aw_len, awvalid_o |-> (aw_o.len < AxiLenWidth'(AxiMaxBurst)))
  `MTN_ASSERT(
      write_aw_page,
      awvalid_o |-> ({1'b0, aw_o.addr[BeatShift+:PageBeatWidth]} + aw_o.len[PageBeatWidth:0] < (PageBeatWidth + 1)'(PageBeats)))
  `MTN_ASSERT(
      write_open_len,
      open_q.valid |-> (open_q.beats != '0) && (open_q.beats <= BurstBeatsWidth'(AxiMaxBurst)))
  `MTN_ASSERT(write_stage_range, stage_count_q <= (StageAddrWidth + 1)'(StageDepth))
  `MTN_ASSERT(write_b_expected, bvalid_i |-> (b_pending_q != '0) && (32'(b_i.id) < WriteIds))
  `MTN_ASSERT(write_no_aw_in_abort, abort_i |-> !aw_load)
  `MTN_ASSERT(write_abort_strobes, abort_i && $past(abort_i && w_load) |-> (w_o.strb == '0))
  `MTN_COVER(write_abort_open_burst, abort_i && !$past(abort_i) && wq_valid)
  `MTN_COVER(write_abort_b_pending, abort_i && !$past(abort_i) && (b_pending_q > PendingWidth'(1)))
  `MTN_ASSERT(write_queues_bound, (32'(burst_count) + 32'(wq_count)) <= 32'(StageDepth))
  `MTN_ASSERT(write_out_no_overflow, read_pending_q |-> w_out_ready)
  `MTN_ASSERT(write_wlen_room, aw_fire |-> wq_ready)
  `MTN_ASSERT(
      write_hold_bound,
      open_q.valid && (open_q.age >= AgeWidth'(CloseAge)) && burst_ready |=> !open_q.valid || (open_q.age == '0))
  `MTN_COVER(write_close_on_age, close_ok && !open_q.sealed && (open_q.age >= AgeWidth'(CloseAge)))
  `MTN_COVER(write_full_burst, aw_fire && (aw_o.len == AxiLenWidth'(AxiMaxBurst - 1)))
  `MTN_COVER(write_stage_full, stage_count_q == (StageAddrWidth + 1)'(StageDepth))

  // ===========================================================================
  // Beats written once to their address
  // ===========================================================================

  // Numbered copies of the staged beats and of the AW addresses owed W beats.
  // The proof checks the same rules on one watched beat.
`ifndef SYNTHESIS
  localparam int unsigned ShadowDepth = 2 * StageDepth;
  localparam int unsigned ShadowWidth = $clog2(ShadowDepth);
  localparam int unsigned AwShadowDepth = 16;
  localparam int unsigned AwShadowWidth = $clog2(AwShadowDepth);

  typedef struct packed {
    logic [ShadowWidth-1:0]   accepted;
    logic [ShadowWidth-1:0]   written;
    logic [AwShadowWidth-1:0] aw_head;
    logic [AwShadowWidth-1:0] aw_tail;
    logic [AxiLenWidth-1:0]   index;
    logic [31:0]              awaiting_b;
  } shadow_t;

  localparam shadow_t ShadowIdle = '0;

  shadow_t                     shadow_q;
  wr_beat_t                    shadow_beat_q    [  ShadowDepth];
  logic     [AxiAddrWidth-1:0] shadow_aw_addr_q [AwShadowDepth];
  logic     [ AxiLenWidth-1:0] shadow_aw_len_q  [AwShadowDepth];
  logic                        w_fire;
  logic     [AxiAddrWidth-1:0] shadow_addr;
  logic     [AxiDataWidth-1:0] shadow_data;
  logic     [AxiStrbWidth-1:0] shadow_strb;
  logic     [AxiAddrWidth-1:0] shadow_target;
  logic                        shadow_burst_end;

  assign w_fire = wvalid_o && wready_i;
  assign shadow_addr = shadow_beat_q[shadow_q.written].addr;
  assign shadow_data = shadow_beat_q[shadow_q.written].data;
  assign shadow_strb = shadow_beat_q[shadow_q.written].strb;
  assign shadow_target    = shadow_aw_addr_q[shadow_q.aw_head] +
                            (AxiAddrWidth'(shadow_q.index) << BeatShift);
  assign shadow_burst_end = shadow_q.index == shadow_aw_len_q[shadow_q.aw_head];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= ShadowIdle;
    end else if (clear_i) begin
      shadow_q <= ShadowIdle;
    end else begin
      if (accept) begin
        shadow_q.accepted <= shadow_q.accepted + 1'b1;
      end
      if (aw_fire) begin
        shadow_q.aw_tail <= shadow_q.aw_tail + 1'b1;
      end
      if (w_fire) begin
        shadow_q.written <= shadow_q.written + 1'b1;
        shadow_q.index   <= shadow_burst_end ? '0 : shadow_q.index + 1'b1;
        if (shadow_burst_end) begin
          shadow_q.aw_head <= shadow_q.aw_head + 1'b1;
        end
      end
      shadow_q.awaiting_b <= shadow_q.awaiting_b + 32'(aw_fire) - 32'(b_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      shadow_beat_q[shadow_q.accepted] <= beat;
    end
    if (aw_fire) begin
      shadow_aw_addr_q[shadow_q.aw_tail] <= aw_o.addr;
      shadow_aw_len_q[shadow_q.aw_tail]  <= aw_o.len;
    end
  end
`endif

  `MTN_ASSERT(write_beat_to_address,
              w_fire |-> (shadow_target == shadow_addr) && (w_o.data == shadow_data))
  `MTN_ASSERT(write_strobe_kept,
              w_fire |-> (w_o.strb == shadow_strb) || (abort_i && (w_o.strb == '0)))
  `MTN_ASSERT(write_beat_once, w_fire |-> shadow_q.written != shadow_q.accepted)
  `MTN_ASSERT(write_idle_all_written, idle_o |-> shadow_q.written == shadow_q.accepted)
  `MTN_ASSERT(write_last_on_length, w_fire |-> w_o.last == shadow_burst_end)
  `MTN_ASSERT(write_bursts_in_limit, shadow_q.awaiting_b <= WriteBursts)

endmodule
