// =============================================================================
// mtn_axi_mem.sv
// AXI4 slave memory for both read masters and the write master
// =============================================================================

module mtn_axi_mem
  import mtn_pkg::*;
  import mtn_tb_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Read master 0
  input  axi_ax_t rd0_ar_i,
  input  logic    rd0_arvalid_i,
  output logic    rd0_arready_o,
  output axi_r_t  rd0_r_o,
  output logic    rd0_rvalid_o,
  input  logic    rd0_rready_i,

  // Read master 1
  input  axi_ax_t rd1_ar_i,
  input  logic    rd1_arvalid_i,
  output logic    rd1_arready_o,
  output axi_r_t  rd1_r_o,
  output logic    rd1_rvalid_o,
  input  logic    rd1_rready_i,

  // Write master
  input  axi_ax_t wr_aw_i,
  input  logic    wr_awvalid_i,
  output logic    wr_awready_o,
  input  axi_w_t  wr_w_i,
  input  logic    wr_wvalid_i,
  output logic    wr_wready_o,
  output axi_b_t  wr_b_o,
  output logic    wr_bvalid_o,
  input  logic    wr_bready_i
);

  // ===========================================================================
  // Read ports
  // ===========================================================================

  mtn_axi_rd_port #(
      .Name("rd0")
  ) u_rd0 (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .ar_i     (rd0_ar_i),
    .arvalid_i(rd0_arvalid_i),
    .arready_o(rd0_arready_o),
    .r_o      (rd0_r_o),
    .rvalid_o (rd0_rvalid_o),
    .rready_i (rd0_rready_i)
  );

  mtn_axi_rd_port #(
      .Name("rd1")
  ) u_rd1 (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .ar_i     (rd1_ar_i),
    .arvalid_i(rd1_arvalid_i),
    .arready_o(rd1_arready_o),
    .r_o      (rd1_r_o),
    .rvalid_o (rd1_rvalid_o),
    .rready_i (rd1_rready_i)
  );

  // ===========================================================================
  // Write port
  // ===========================================================================

  typedef struct {
    int unsigned     serial;
    int unsigned     id;
    int unsigned     addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready_cycle;
    bit              error;
  } burst_t;

  typedef struct {axi_w_t beat;} write_beat_t;

  // State
  burst_t          address_queue            [$];
  write_beat_t     data_queue               [$];
  burst_t          response_queue           [$];
  int unsigned     serial_next = 0;
  int              presented = -1;
  longint unsigned cycle = 0;
  bit              aw_held = 1'b0;
  bit              w_held = 1'b0;
  axi_ax_t         aw_last;
  axi_w_t          w_last;
  int unsigned     write_bursts = 0;
  int unsigned     overtaking_responses = 0;

  // Settings
  bit              in_order = 1'b1;
  int unsigned     latency_min = 200;
  int unsigned     latency_max = 200;
  int unsigned     ready_percent = 100;
  int unsigned     max_outstanding = 64;
  int unsigned     error_low = 1;
  int unsigned     error_high = 0;
  logic [1:0]      error_resp = AxiRespSlverr;
  int unsigned     random_state = 1;
  bit              ready_in_reset = 1'b0;
  bit              responses_held = 1'b0;

  // Fixed latency, in order, never back-pressured
  function automatic void configure_fixed(int unsigned latency = 200);
    u_rd0.configure(1'b1, latency, latency, 100, 1);
    u_rd1.configure(1'b1, latency, latency, 100, 2);
    in_order      = 1'b1;
    latency_min   = latency;
    latency_max   = latency;
    ready_percent = 100;
  endfunction

  // Random latency, reordering across IDs and random ready on every channel
  function automatic void configure_random(int unsigned seed, int unsigned latency_low = 20,
                                           int unsigned latency_high = 400,
                                           int unsigned ready = 70);
    u_rd0.configure(1'b0, latency_low, latency_high, ready, seed * 3 + 1);
    u_rd1.configure(1'b0, latency_low, latency_high, ready, seed * 5 + 2);
    in_order      = 1'b0;
    latency_min   = latency_low;
    latency_max   = latency_high;
    ready_percent = ready;
    random_state  = seed * 7 + 3 | 1;
  endfunction

  // Readies high through reset and into the first cycle after it
  function automatic void hold_ready(bit held);
    u_rd0.ready_in_reset = held;
    u_rd1.ready_in_reset = held;
    ready_in_reset       = held;
  endfunction

  // No new B response while held. One already presented stays valid until
  // its handshake, as AXI requires. The latency bound is left as it is, so
  // a held response counts as late.
  function automatic void hold_responses(bit held);
    responses_held = held;
  endfunction

  function automatic void limit_outstanding(int unsigned bursts);
    max_outstanding = bursts;
  endfunction

  function automatic void inject_read_error(int unsigned low, int unsigned high,
                                           logic [1:0] resp = AxiRespSlverr);
    u_rd0.inject_error(low, high, resp);
    u_rd1.inject_error(low, high, resp);
  endfunction

  function automatic void inject_write_error(int unsigned low, int unsigned high,
                                            logic [1:0] resp = AxiRespSlverr);
    error_low  = low;
    error_high = high;
    error_resp = resp;
  endfunction

  function automatic int open_bursts();
    return u_rd0.open_bursts() + u_rd1.open_bursts() + address_queue.size()
         + data_queue.size() + response_queue.size();
  endfunction

  function automatic void report();
    tb_info($sformatf(
            "memory: rd0 %0d bursts, %0d started ahead of older ones",
            u_rd0.bursts_accepted,
            u_rd0.overtaking
            ));
    tb_info($sformatf(
            "memory: rd1 %0d bursts, %0d started ahead of older ones",
            u_rd1.bursts_accepted,
            u_rd1.overtaking
            ));
    tb_info($sformatf(
            "memory: wr %0d bursts, %0d answered ahead of older ones",
            write_bursts,
            overtaking_responses
            ));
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

  function automatic void accept_address(axi_ax_t aw);
    burst_t      burst;
    int unsigned span = (aw.len + 1) * AxiBeatBytes;

    if (aw.len > AxiMaxBurst - 1)
      tb_error($sformatf("AW at 0x%08x has AWLEN %0d", aw.addr, aw.len));
    if (aw.size != AxiSize64) tb_error($sformatf("AW at 0x%08x has AWSIZE %0d", aw.addr, aw.size));
    if (aw.burst != AxiBurstIncr) tb_error($sformatf("AW at 0x%08x is not INCR", aw.addr));
    if (aw.addr % AxiBeatBytes != 0)
      tb_error($sformatf("AW at 0x%08x is not beat aligned", aw.addr));
    if (aw.addr % AxiBoundary + span > AxiBoundary)
      tb_error($sformatf("AW at 0x%08x, %0d beats, crosses 4 KB", aw.addr, aw.len + 1));

    burst.serial = serial_next++;
    burst.id     = aw.id;
    burst.addr   = aw.addr;
    burst.len    = aw.len;
    burst.beat   = 0;
    burst.error  = aw.addr <= error_high && aw.addr + span - 1 >= error_low;
    write_bursts++;
    address_queue.push_back(burst);
  endfunction

  // Pairs data beats with addresses in order, since AXI4 writes do not
  // interleave. Data may arrive ahead of its address.
  function automatic void match_beats();
    while (address_queue.size() != 0 && data_queue.size() != 0) begin
      axi_w_t      beat = data_queue.pop_front().beat;
      int unsigned addr = address_queue[0].addr + AxiBeatBytes * address_queue[0].beat;
      bit          last = address_queue[0].beat == address_queue[0].len;
      int unsigned words                                                               [16];
      int unsigned strobes                                                             [ 2];

      if (beat.last != last)
        tb_error($sformatf(
                 "WLAST %0d on beat %0d of the burst at 0x%08x, AWLEN %0d",
                 beat.last,
                 address_queue[0].beat,
                 address_queue[0].addr,
                 address_queue[0].len
                 ));
      if ($isunknown(beat.strb)) tb_error($sformatf("W beat at 0x%08x has unknown strobes", addr));
      for (int b = 0; b < AxiStrbWidth; b++)
      if (beat.strb[b] === 1'b1 && $isunknown(beat.data[8*b+:8]))
        tb_error($sformatf("W beat at 0x%08x has an unknown strobed byte %0d", addr, b));

      for (int w = 0; w < 16; w++) words[w] = beat.data[32*w+:32];
      strobes[0] = beat.strb[31:0];
      strobes[1] = beat.strb[63:32];
      if (!address_queue[0].error) mtn_mem_write_beat(addr, words, strobes);

      address_queue[0].beat++;
      if (address_queue[0].beat > address_queue[0].len) begin
        burst_t done = address_queue.pop_front();
        done.ready_cycle = cycle + latency_min - 1;
        if (latency_max > latency_min) done.ready_cycle += draw() % (latency_max - latency_min + 1);
        response_queue.push_back(done);
      end
    end
  endfunction

  function automatic int choose_response();
    int candidates[$];
    int pick;

    if (response_queue.size() == 0) return -1;
    if (in_order) return response_queue[0].ready_cycle <= cycle ? 0 : -1;
    foreach (response_queue[i]) begin
      bit oldest = 1'b1;
      for (int j = 0; j < i; j++) if (response_queue[j].id == response_queue[i].id) oldest = 1'b0;
      if (oldest && response_queue[i].ready_cycle <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    pick = candidates[draw()%candidates.size()];
    if (pick != 0) overtaking_responses++;
    return pick;
  endfunction

  // ===========================================================================
  // Write port clocked behaviour
  // ===========================================================================

  // Nothing is sampled before the first reset, so a simulator that starts
  // with an edge at time zero sees no transfer.
  bit reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen = 1'b1;
      address_queue.delete();
      data_queue.delete();
      response_queue.delete();
      presented = -1;
      aw_held   = 1'b0;
      w_held    = 1'b0;
      wr_awready_o <= ready_in_reset;
      wr_wready_o  <= ready_in_reset;
      wr_bvalid_o  <= 1'b0;
      wr_b_o       <= '0;
    end else if (reset_seen) begin
      int index;
      cycle++;

      // Master handshake rules
      if (aw_held && (!wr_awvalid_i || wr_aw_i != aw_last))
        tb_error("AW dropped or changed before AWREADY");
      if (w_held && (!wr_wvalid_i || wr_w_i != w_last))
        tb_error("W dropped or changed before WREADY");
      aw_held = wr_awvalid_i && !wr_awready_o;
      w_held  = wr_wvalid_i && !wr_wready_o;
      aw_last = wr_aw_i;
      w_last  = wr_w_i;

      // Transfers of this edge
      if (wr_bvalid_o && wr_bready_i) begin
        foreach (response_queue[i])
        if (response_queue[i].serial == presented) begin
          response_queue.delete(i);
          break;
        end
        presented = -1;
      end
      if (wr_awvalid_i && wr_awready_o) accept_address(wr_aw_i);
      if (wr_wvalid_i && wr_wready_o) data_queue.push_back('{beat: wr_w_i});
      match_beats();

      // Next response
      if (!(wr_bvalid_o && !wr_bready_i)) begin
        index = !responses_held && chance(ready_percent) ? choose_response() : -1;
        if (index >= 0) begin
          presented = response_queue[index].serial;
          wr_b_o.id   <= response_queue[index].id;
          wr_b_o.resp <= response_queue[index].error ? error_resp : AxiRespOkay;
          wr_bvalid_o <= 1'b1;
        end else begin
          wr_bvalid_o <= 1'b0;
        end
      end

      wr_awready_o <= address_queue.size() + response_queue.size() < max_outstanding && chance(
          ready_percent
      );
      wr_wready_o <= data_queue.size() < AxiMaxBurst * 4 && chance(ready_percent);
    end
  end

endmodule
