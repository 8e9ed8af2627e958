// =============================================================================
// dma_axi_write_slave.sv
// AXI4 write memory model with byte tracking
// =============================================================================

module dma_axi_write_slave
  import mtn_pkg::*;
  import dma_tb_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,
  input  axi_ax_t aw_i,
  input  logic    awvalid_i,
  output logic    awready_o,
  input  axi_w_t  w_i,
  input  logic    wvalid_i,
  output logic    wready_o,
  output axi_b_t  b_o,
  output logic    bvalid_o,
  input  logic    bready_i
);

  typedef struct {
    logic [31:0] addr;
    int unsigned id;
    int unsigned beats;
    int unsigned done;
    longint      shown;
  } burst_s;

  typedef struct {
    int unsigned id;
    longint      due;
    logic [1:0]  resp;
  } response_s;

  // Settings, written by the testbench between jobs
  int unsigned       ready_pct = 100;
  int unsigned       error_one_in = 0;
  bit                reorder = 1'b0;

  // AWREADY stays low while set, also within a job
  bit                aw_hold = 1'b0;

  // Byte image of the job
  int unsigned       written          [longint];
  longint            beat_shown       [longint];

  // Statistics
  int unsigned       bursts = 0;
  int unsigned       max_pending = 0;
  int unsigned       errors = 0;
  int unsigned       bad_bytes = 0;
  int unsigned       overtaking = 0;
  int unsigned       ids_seen         [int unsigned];

  burst_s            aw_q             [$];
  response_s         b_q              [$];
  int                b_shown = -1;
  longint            cycle = 0;
  longint            aw_first = -1;

  // A beat is known by its address and first strobe lane, since partial
  // beats at one address never share a byte
  function automatic longint beat_key(logic [31:0] addr, logic [AxiStrbWidth-1:0] strb);
    int unsigned first;
    first = 0;
    for (int lane = AxiStrbWidth - 1; lane >= 0; lane--) begin
      if (strb[lane]) first = lane;
    end
    return (longint'(addr) << 8) | longint'(first);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      bvalid_o  <= 1'b0;
      b_o       <= '0;
      aw_q.delete();
      b_q.delete();
      b_shown  = -1;
      aw_first = -1;
    end else begin
      cycle++;

      // The first cycle a burst's AW is seen counts for the hold-time check
      if (awvalid_i && (aw_first < 0)) aw_first = longint'($time);

      if (awvalid_i && awready_o) begin
        burst_s burst;
        if (aw_i.len > 15) $error("write: burst of %0d beats", aw_i.len + 1);
        if (aw_i.size != AxiSize64 || aw_i.burst != AxiBurstIncr)
          $error("write: size or burst type");
        if (aw_i.addr[5:0] != 0) $error("write: address %h not beat aligned", aw_i.addr);
        if ((int'(aw_i.addr[11:0]) + 64 * (int'(aw_i.len) + 1)) > 4096) begin
          $error("write: burst at %h of %0d beats crosses 4 KB", aw_i.addr, aw_i.len + 1);
        end
        burst.addr  = aw_i.addr;
        burst.id    = int'(aw_i.id);
        burst.beats = int'(aw_i.len) + 1;
        ids_seen[burst.id] = 1;
        burst.done  = 0;
        burst.shown = aw_first;
        aw_q.push_back(burst);
        aw_first = -1;
        bursts++;
      end
      awready_o <= !aw_hold && ($urandom_range(0, 99) < ready_pct);

      if (wvalid_i && wready_o) begin
        logic [31:0] addr;
        if (aw_q.size() == 0) begin
          $error("write: W beat without AW");
        end else begin
          addr                                 = aw_q[0].addr + 32'(64 * aw_q[0].done);
          beat_shown[beat_key(addr, w_i.strb)] = aw_q[0].shown;
          for (int lane = 0; lane < AxiStrbWidth; lane++) begin
            if (w_i.strb[lane]) begin
              longint byte_addr;
              byte_addr = longint'(addr) + longint'(lane);
              if (written.exists(byte_addr)) written[byte_addr]++;
              else written[byte_addr] = 1;
              if (w_i.data[lane*8+:8] != pattern_byte(32'(byte_addr))) bad_bytes++;
            end
          end
          aw_q[0].done++;
          if (w_i.last != (aw_q[0].done == aw_q[0].beats)) begin
            $error("write: WLAST %0b on beat %0d of %0d", w_i.last, aw_q[0].done, aw_q[0].beats);
          end
          if (aw_q[0].done == aw_q[0].beats) begin
            response_s response;
            response.id   = aw_q[0].id;
            response.due  = cycle + longint'(Latency);
            response.resp = ((error_one_in != 0) && ($urandom_range(1, error_one_in) == 1)) ?
                AxiRespSlverr : AxiRespOkay;
            b_q.push_back(response);
            void'(aw_q.pop_front());
          end
        end
      end
      wready_o <= (aw_q.size() != 0) && ($urandom_range(0, 99) < ready_pct);

      // Bursts awaiting B, counted from their AW
      if (aw_q.size() + b_q.size() > max_pending) max_pending = aw_q.size() + b_q.size();

      // With reorder set, any response that is due and the oldest of its ID
      // may overtake the others
      if (bvalid_o && bready_i) begin
        if (b_o.resp != AxiRespOkay) errors++;
        if (b_shown != 0) overtaking++;
        b_q.delete(b_shown);
        b_shown = -1;
        bvalid_o <= 1'b0;
      end else if (!bvalid_o && ($urandom_range(0, 99) < ready_pct)) begin
        int candidates[$];
        candidates.delete();
        foreach (b_q[index]) begin
          bit oldest;
          oldest = 1'b1;
          for (int older = 0; older < index; older++) begin
            if (b_q[older].id == b_q[index].id) oldest = 1'b0;
          end
          if (oldest && (b_q[index].due <= cycle)) candidates.push_back(index);
          if (!reorder && (index == 0)) break;
        end
        if (candidates.size() != 0) begin
          b_shown = reorder ? candidates[$urandom_range(0, candidates.size() - 1)] : candidates[0];
          bvalid_o <= 1'b1;
          b_o.id   <= AxiIdWidth'(b_q[b_shown].id);
          b_o.resp <= b_q[b_shown].resp;
        end
      end
    end
  end

endmodule
