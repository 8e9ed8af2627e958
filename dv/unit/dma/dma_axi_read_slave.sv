// =============================================================================
// dma_axi_read_slave.sv
// AXI4 read memory model with latency and reordering
// =============================================================================

module dma_axi_read_slave
  import mtn_pkg::*;
  import dma_tb_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,
  input  axi_ax_t ar_i,
  input  logic    arvalid_i,
  output logic    arready_o,
  output axi_r_t  r_o,
  output logic    rvalid_o,
  input  logic    rready_i
);

  typedef struct {
    logic [31:0] addr;
    int unsigned beats;
    int unsigned sent;
    longint      due;
  } burst_s;

  // Settings, written by the testbench between jobs
  int unsigned ready_pct = 100;
  int unsigned valid_pct = 100;
  bit          reorder = 1'b0;
  int unsigned error_salt = 0;
  logic [31:0] error_low = '0;
  logic [31:0] error_high = '1;

  // ARREADY stays low while set, also within a job
  bit          ar_hold = 1'b0;

  // Statistics
  int unsigned bursts = 0;
  int unsigned beats = 0;
  int unsigned page_splits = 0;
  int unsigned errors = 0;

  burst_s      table_q          [int unsigned];
  int unsigned order_q          [$];
  longint      cycle = 0;
  bit          showing = 1'b0;
  int unsigned show_id = 0;

  function automatic void present(int unsigned id);
    burst_s        burst;
    logic   [31:0] addr;
    burst = table_q[id];
    addr  = burst.addr + 32'(64 * burst.sent);
    r_o.id   <= AxiIdWidth'(id);
    r_o.data <= pattern_beat(addr);
    r_o.resp <= error_within(addr, error_salt, error_low, error_high) ? AxiRespSlverr : AxiRespOkay;
    r_o.last <= (burst.sent + 1 == burst.beats);
    rvalid_o <= 1'b1;
    showing = 1'b1;
    show_id = id;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_o <= 1'b0;
      rvalid_o  <= 1'b0;
      r_o       <= '0;
      showing = 1'b0;
      table_q.delete();
      order_q.delete();
    end else begin
      cycle++;

      // Address channel
      if (arvalid_i && arready_o) begin
        burst_s      burst;
        int unsigned id;
        id = int'(ar_i.id);
        if (table_q.exists(id)) $error("read: ID %0d reused while outstanding", id);
        if (ar_i.len > 15) $error("read: burst of %0d beats", ar_i.len + 1);
        if (ar_i.size != AxiSize64 || ar_i.burst != AxiBurstIncr)
          $error("read: size or burst type");
        if (ar_i.addr[5:0] != 0) $error("read: address %h not beat aligned", ar_i.addr);
        if ((int'(ar_i.addr[11:0]) + 64 * (int'(ar_i.len) + 1)) > 4096) begin
          $error("read: burst at %h of %0d beats crosses 4 KB", ar_i.addr, ar_i.len + 1);
        end
        if (((int'(ar_i.addr[11:0]) + 64 * (int'(ar_i.len) + 1)) == 4096) && (ar_i.len < 15))
          page_splits++;
        burst.addr  = ar_i.addr;
        burst.beats = int'(ar_i.len) + 1;
        burst.sent  = 0;
        burst.due   = cycle + longint'(Latency) + (reorder ? longint'($urandom_range(0, 96)) : 0);
        table_q[id] = burst;
        order_q.push_back(id);
        bursts++;
      end
      arready_o <= !ar_hold && ($urandom_range(0, 99) < ready_pct);

      // Data channel
      if (rvalid_o && rready_i) begin
        table_q[show_id].sent++;
        beats++;
        if (r_o.resp != AxiRespOkay) errors++;
        if (table_q[show_id].sent == table_q[show_id].beats) begin
          table_q.delete(show_id);
          foreach (order_q[index]) begin
            if (order_q[index] == show_id) begin
              order_q.delete(index);
              break;
            end
          end
        end
        showing = 1'b0;
      end
      if (!showing) begin
        rvalid_o <= 1'b0;
        if ($urandom_range(0, 99) < valid_pct) begin
          int unsigned ready_ids[$];
          ready_ids.delete();
          foreach (order_q[index]) begin
            if (table_q[order_q[index]].due <= cycle) begin
              ready_ids.push_back(order_q[index]);
              if (!reorder) break;
            end
          end
          if (ready_ids.size() != 0) begin
            present(reorder ? ready_ids[$urandom_range(0, ready_ids.size()-1)] : ready_ids[0]);
          end
        end
      end
    end
  end

endmodule
