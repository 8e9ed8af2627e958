// =============================================================================
// mtn_write_engine_formal.sv
// Proof harness of the write engine beats
// =============================================================================

module mtn_write_engine_formal
  import mtn_pkg::*;
  import mtn_dma_pkg::*;
(
  input logic     clk_i,
  input logic     rst_ni,
  input logic     clear_i,
  input logic     abort_i,
  input logic     llr_valid_i,
  input wr_beat_t llr_i,
  input logic     rep_valid_i,
  input wr_beat_t rep_i,
  input logic     awready_i,
  input logic     wready_i,
  input axi_b_t   b_i,
  input logic     bvalid_i,
  input logic [$clog2(StageDepth):0]    watch_i,
  input logic [$clog2(AxiDataWidth)-1:0] data_bit_i
);

  localparam int unsigned NumberWidth = $clog2(StageDepth) + 1;
  localparam int unsigned AwSlots = 16;
  localparam int unsigned AwSlotWidth = $clog2(AwSlots);
  localparam int unsigned BurstCountWidth = $clog2(WriteBursts + 1) + 1;

  logic    llr_ready;
  logic    rep_ready;
  axi_ax_t aw;
  logic    awvalid;
  axi_w_t  w;
  logic    wvalid;
  logic    bready;
  logic    idle;
  logic    outstanding;
  logic    quiet;
  logic    error;

  mtn_write_engine u_write_engine (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .clear_i       (clear_i),
    .abort_i       (abort_i),
    .llr_valid_i   (llr_valid_i),
    .llr_i         (llr_i),
    .llr_ready_o   (llr_ready),
    .rep_valid_i   (rep_valid_i),
    .rep_i         (rep_i),
    .rep_ready_o   (rep_ready),
    .aw_o          (aw),
    .awvalid_o     (awvalid),
    .awready_i     (awready_i),
    .w_o           (w),
    .wvalid_o      (wvalid),
    .wready_i      (wready_i),
    .b_i           (b_i),
    .bvalid_i      (bvalid_i),
    .bready_o      (bready),
    .idle_o        (idle),
    .outstanding_o (outstanding),
    .quiet_o       (quiet),
    .error_o       (error)
  );

  // ===========================================================================
  // Environment state
  // ===========================================================================

  typedef struct packed {
    logic [NumberWidth-1:0]     accepted;
    logic [NumberWidth-1:0]     written;
    logic                       watched_valid;
    logic [AwSlotWidth-1:0]     aw_head;
    logic [AwSlotWidth-1:0]     aw_tail;
    logic [BurstCountWidth-1:0] aw_count;
    logic [AxiLenWidth-1:0]     beat_index;
    logic [BurstCountWidth-1:0] awaiting_b;
    logic [BurstCountWidth-1:0] b_due;
  } track_t;

  localparam track_t TrackIdle = '0;

  logic                            first_cycle_q = 1'b1;
  logic                            accept;
  logic                            aw_fire;
  logic                            w_fire;
  logic                            b_fire;
  logic [NumberWidth-1:0]          watch_q;
  track_t                          track_q;
  logic [AxiAddrWidth-1:0]         watched_addr_q;
  logic [$clog2(AxiDataWidth)-1:0] data_bit_q;
  logic                            watched_data_q;
  logic [AxiStrbWidth-1:0]         watched_strb_q;
  logic [AxiAddrWidth-1:0]         aw_addr_q [AwSlots];
  logic [AxiLenWidth-1:0]          aw_len_q  [AwSlots];
  logic [AxiAddrWidth-1:0]         target_addr;
  logic                            burst_end;
  logic                            burst_done;

  assign accept  = u_write_engine.accept;
  assign aw_fire = awvalid && awready_i;
  assign w_fire  = wvalid && wready_i;
  assign b_fire  = bvalid_i && bready;

  assign target_addr = aw_addr_q[track_q.aw_head] +
                       (AxiAddrWidth'(track_q.beat_index) << BeatShift);
  assign burst_end   = track_q.beat_index == aw_len_q[track_q.aw_head];
  assign burst_done  = w_fire && burst_end && track_q.aw_count != '0;

  // The watched beat and data bit are chosen freely in the first cycle
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    if (first_cycle_q) begin
      watch_q    <= watch_i;
      data_bit_q <= data_bit_i;
    end
  end

  // Beat numbers, the watched beat, and the AW bursts still owed W beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= TrackIdle;
    end else if (clear_i) begin
      track_q <= TrackIdle;
    end else begin
      if (accept) begin
        track_q.accepted <= track_q.accepted + 1'b1;
        if (track_q.accepted == watch_q) begin
          track_q.watched_valid <= 1'b1;
        end
      end
      if (w_fire) begin
        track_q.written <= track_q.written + 1'b1;
        if (track_q.written == watch_q) begin
          track_q.watched_valid <= 1'b0;
        end
      end
      if (aw_fire) begin
        track_q.aw_tail <= track_q.aw_tail + 1'b1;
      end
      if (w_fire) begin
        track_q.beat_index <= burst_end ? '0 : track_q.beat_index + 1'b1;
        if (burst_end) begin
          track_q.aw_head <= track_q.aw_head + 1'b1;
        end
      end
      track_q.aw_count   <= track_q.aw_count + BurstCountWidth'(aw_fire) -
                            BurstCountWidth'(burst_done);
      track_q.awaiting_b <= track_q.awaiting_b + BurstCountWidth'(aw_fire) -
                            BurstCountWidth'(b_fire);
      track_q.b_due      <= track_q.b_due + BurstCountWidth'(burst_done) -
                            BurstCountWidth'(b_fire);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && track_q.accepted == watch_q) begin
      watched_addr_q <= u_write_engine.beat.addr;
      watched_data_q <= u_write_engine.beat.data[data_bit_q];
      watched_strb_q <= u_write_engine.beat.strb;
    end
    if (aw_fire) begin
      aw_addr_q[track_q.aw_tail] <= aw.addr;
      aw_len_q[track_q.aw_tail]  <= aw.len;
    end
  end

  // ===========================================================================
  // Interface contract
  // ===========================================================================

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
      assume (watch_i == watch_q && data_bit_i == data_bit_q);
      assume (watch_q[NumberWidth-2:0] == u_write_engine.u_stage_ram.watch_addr_q);
    end
  end

  // Beats arrive aligned to 64 bytes
  llr_aligned : assume property (@(posedge clk_i)
                                 !llr_valid_i || llr_i.addr[BeatShift-1:0] == '0);
  rep_aligned : assume property (@(posedge clk_i)
                                 !rep_valid_i || rep_i.addr[BeatShift-1:0] == '0);

  // The abort lasts until the clear, which comes only when the write
  // channels are quiet
  clear_quiet : assume property (@(posedge clk_i) !clear_i || quiet);

  // A B response only for a burst whose last W beat has been taken
  b_after_w : assume property (@(posedge clk_i) !bvalid_i ||
                               (track_q.b_due != '0 && 32'(b_i.id) < WriteIds));

  logic abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_i && !clear_i;
    end
  end

  abort_until_clear : assume property (@(posedge clk_i) !abort_q || abort_i || clear_i);

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic watched_beat;
  logic beat_at_address;
  logic strobe_allowed;
  logic beat_once;
  logic idle_all_written;
  logic last_on_length;
  logic bursts_in_limit;
  logic aw_queue_fits;

  assign watched_beat     = w_fire && track_q.written == watch_q;
  assign beat_at_address  = !watched_beat ||
                            (track_q.watched_valid && track_q.aw_count != '0 &&
                             target_addr == watched_addr_q && w.data[data_bit_q] == watched_data_q);
  assign strobe_allowed   = !watched_beat || w.strb == watched_strb_q ||
                            (abort_i && w.strb == '0);
  assign beat_once        = !w_fire || track_q.written != track_q.accepted;
  assign idle_all_written = !idle || track_q.written == track_q.accepted;
  assign last_on_length   = !w_fire || track_q.aw_count == '0 || w.last == burst_end;
  assign bursts_in_limit  = track_q.awaiting_b <= BurstCountWidth'(WriteBursts);
  assign aw_queue_fits    = 32'(track_q.aw_count) <= AwSlots;

  written_to_address : assert property (@(posedge clk_i) disable iff (!rst_ni) beat_at_address);
  wstrb_zero_in_abort : assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_allowed);
  written_once : assert property (@(posedge clk_i) disable iff (!rst_ni) beat_once);
  idle_after_writes : assert property (@(posedge clk_i) disable iff (!rst_ni) idle_all_written);
  wlast_on_length : assert property (@(posedge clk_i) disable iff (!rst_ni) last_on_length);
  outstanding_bursts : assert property (@(posedge clk_i) disable iff (!rst_ni) bursts_in_limit);
  aw_queue_bound : assert property (@(posedge clk_i) disable iff (!rst_ni) aw_queue_fits);

  // ===========================================================================
  // Strengthening invariants
  // ===========================================================================

  // Bursts loaded and not counted off, split into those in the AW stage,
  // those owed W beats, those owed a B response and one just answered
  logic inv_burst_counts;

  assign inv_burst_counts =
      32'(u_write_engine.b_pending_q) <= WriteBursts &&
      32'(track_q.awaiting_b) + 32'(awvalid) + 32'(u_write_engine.aw_skid_valid_q) +
      32'(u_write_engine.b_fire_q) == 32'(u_write_engine.b_pending_q) &&
      32'(track_q.awaiting_b) == 32'(track_q.aw_count) + 32'(track_q.b_due);

  burst_counts : assert property (@(posedge clk_i) disable iff (!rst_ni) inv_burst_counts);

  // ===========================================================================
  // Reachability
  // ===========================================================================

  watched_written : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                    watched_beat && watch_q != '0);
  two_bursts_open : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                    track_q.aw_count == BurstCountWidth'(2));
  abort_zero_strobe : cover property (@(posedge clk_i) disable iff (!rst_ni)
                                      w_fire && abort_i && w.strb == '0 &&
                                      watched_strb_q != '0 && watched_beat);

endmodule
