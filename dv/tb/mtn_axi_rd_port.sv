// =============================================================================
// mtn_axi_rd_port.sv
// AXI4 read slave over the memory image
// =============================================================================

module mtn_axi_rd_port
  import mtn_pkg::*;
  import mtn_tb_pkg::*;
#(
  parameter string Name = "rd"
) (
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
    int unsigned     serial;
    int unsigned     id;
    int unsigned     addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready_cycle;
    bit              error;
  } burst_t;

  // ===========================================================================
  // Settings
  // ===========================================================================

  bit          in_order = 1'b1;
  bit          interleave = 1'b0;
  int unsigned latency_min = 200;
  int unsigned latency_max = 200;
  int unsigned ready_percent = 100;
  int unsigned valid_percent = 100;
  int unsigned max_outstanding = 64;
  int unsigned error_low = 1;
  int unsigned error_high = 0;
  logic  [1:0] error_resp = AxiRespSlverr;
  int unsigned random_state = 1;
  bit          ready_in_reset = 1'b0;

  function automatic void configure(bit ordered, int unsigned latency_low,
                                    int unsigned latency_high, int unsigned ready,
                                    int unsigned seed);
    in_order      = ordered;
    interleave    = !ordered;
    latency_min   = latency_low;
    latency_max   = latency_high;
    ready_percent = ready;
    valid_percent = ready;
    random_state  = seed | 1;
  endfunction

  function automatic void inject_error(int unsigned low, int unsigned high,
                                      logic [1:0] resp = AxiRespSlverr);
    error_low  = low;
    error_high = high;
    error_resp = resp;
  endfunction

  function automatic int unsigned draw();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return percent >= 100 || (draw() % 100) < percent;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  burst_t          pending             [$];
  int unsigned     serial_next = 0;
  int              presented = -1;
  int              streaming = -1;
  longint unsigned cycle = 0;
  bit              ar_held = 1'b0;
  axi_ax_t         ar_last;
  int unsigned     bursts_accepted = 0;
  int unsigned     error_bursts = 0;
  int unsigned     overtaking = 0;

  function automatic int open_bursts();
    return pending.size();
  endfunction

  function automatic int find(int serial);
    foreach (pending[i]) if (pending[i].serial == serial) return i;
    return -1;
  endfunction

  // ===========================================================================
  // Address channel
  // ===========================================================================

  function automatic void accept(axi_ax_t ar);
    burst_t      burst;
    int unsigned span = (ar.len + 1) * AxiBeatBytes;

    if (ar.len > AxiMaxBurst - 1)
      tb_error($sformatf("%s AR at 0x%08x has ARLEN %0d", Name, ar.addr, ar.len));
    if (ar.size != AxiSize64)
      tb_error($sformatf("%s AR at 0x%08x has ARSIZE %0d", Name, ar.addr, ar.size));
    if (ar.burst != AxiBurstIncr) tb_error($sformatf("%s AR at 0x%08x is not INCR", Name, ar.addr));
    if (ar.addr % AxiBeatBytes != 0)
      tb_error($sformatf("%s AR at 0x%08x is not beat aligned", Name, ar.addr));
    if (ar.addr % AxiBoundary + span > AxiBoundary)
      tb_error($sformatf("%s AR at 0x%08x, %0d beats, crosses 4 KB", Name, ar.addr, ar.len + 1));

    burst.serial      = serial_next++;
    burst.id          = ar.id;
    burst.addr        = ar.addr;
    burst.len         = ar.len;
    burst.beat        = 0;
    burst.ready_cycle = cycle + latency_min - 1;
    if (latency_max > latency_min) burst.ready_cycle += draw() % (latency_max - latency_min + 1);
    burst.error = ar.addr <= error_high && ar.addr + span - 1 >= error_low;
    if (burst.error) error_bursts++;
    bursts_accepted++;
    pending.push_back(burst);
  endfunction

  // ===========================================================================
  // Data channel
  // ===========================================================================

  function automatic void retire();
    int index = find(presented);
    if (index < 0) return;
    pending[index].beat++;
    if (pending[index].beat > pending[index].len) begin
      pending.delete(index);
      streaming = -1;
    end
    presented = -1;
  endfunction

  // Picks the next beat. Bursts of one ID keep their order, and bursts of
  // different IDs may overtake and interleave unless the port is in order.
  function automatic int choose();
    int candidates[$];
    int pick;

    if (pending.size() == 0) return -1;
    if (in_order) return pending[0].ready_cycle <= cycle ? 0 : -1;
    if (streaming >= 0 && !interleave) return find(streaming);
    foreach (pending[i]) begin
      bit oldest = 1'b1;
      for (int j = 0; j < i; j++) if (pending[j].id == pending[i].id) oldest = 1'b0;
      if (oldest && pending[i].ready_cycle <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    pick = candidates[draw()%candidates.size()];
    if (pick != 0 && pending[pick].beat == 0) overtaking++;
    return pick;
  endfunction

  function automatic axi_r_t beat_of(int index);
    axi_r_t      beat;
    int unsigned words[16];

    mtn_mem_read_beat(pending[index].addr + AxiBeatBytes * pending[index].beat, words);
    beat.id   = pending[index].id;
    beat.resp = pending[index].error ? error_resp : AxiRespOkay;
    beat.last = pending[index].beat == pending[index].len;
    for (int w = 0; w < 16; w++) beat.data[32*w+:32] = words[w];
    return beat;
  endfunction

  // ===========================================================================
  // Clocked behaviour
  // ===========================================================================

  // Nothing is sampled before the first reset, so a simulator that starts
  // with an edge at time zero sees no transfer.
  bit reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen = 1'b1;
      pending.delete();
      presented = -1;
      streaming = -1;
      ar_held   = 1'b0;
      arready_o <= ready_in_reset;
      rvalid_o  <= 1'b0;
      r_o       <= '0;
    end else if (reset_seen) begin
      int index;
      cycle++;

      // Master handshake rules
      if (ar_held && (!arvalid_i || ar_i != ar_last))
        tb_error($sformatf("%s AR dropped or changed before ARREADY", Name));
      ar_held = arvalid_i && !arready_o;
      ar_last = ar_i;

      // Transfers of this edge
      if (rvalid_o && rready_i) retire();
      if (arvalid_i && arready_o) accept(ar_i);

      // Next beat
      if (!(rvalid_o && !rready_i)) begin
        index = chance(valid_percent) ? choose() : -1;
        if (index >= 0) begin
          presented = pending[index].serial;
          streaming = pending[index].serial;
          r_o      <= beat_of(index);
          rvalid_o <= 1'b1;
        end else begin
          rvalid_o <= 1'b0;
        end
      end

      arready_o <= pending.size() < max_outstanding && chance(ready_percent);
    end
  end

endmodule
