// =============================================================================
// tb_top.sv
// Top-level testbench of the detector
// =============================================================================

module tb_top;

  import mtn_pkg::*;
  import mtn_tb_pkg::*;

  localparam int unsigned ResetCycles = 8;

  // ===========================================================================
  // Clock and resets
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic mem_rst_n = 1'b1;

  always #1 clk = ~clk;

  // ===========================================================================
  // Block ports
  // ===========================================================================

  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic    [ApbAddrWidth-1:0] paddr;
  logic    [ApbDataWidth-1:0] pwdata;
  logic    [             3:0] pstrb;
  logic    [             2:0] pprot;
  logic                       pready;
  logic    [ApbDataWidth-1:0] prdata;
  logic                       pslverr;

  axi_ax_t                    rd0_ar;
  logic                       rd0_arvalid;
  logic                       rd0_arready;
  axi_r_t                     rd0_r;
  logic                       rd0_rvalid;
  logic                       rd0_rready;

  axi_ax_t                    rd1_ar;
  logic                       rd1_arvalid;
  logic                       rd1_arready;
  axi_r_t                     rd1_r;
  logic                       rd1_rvalid;
  logic                       rd1_rready;

  axi_ax_t                    wr_aw;
  logic                       wr_awvalid;
  logic                       wr_awready;
  axi_w_t                     wr_w;
  logic                       wr_wvalid;
  logic                       wr_wready;
  axi_b_t                     wr_b;
  logic                       wr_bvalid;
  logic                       wr_bready;

  logic                       irq;

  // ===========================================================================
  // Block under test
  // ===========================================================================

  mtn_mimo u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .pready_o     (pready),
    .prdata_o     (prdata),
    .pslverr_o    (pslverr),
    .rd0_ar_o     (rd0_ar),
    .rd0_arvalid_o(rd0_arvalid),
    .rd0_arready_i(rd0_arready),
    .rd0_r_i      (rd0_r),
    .rd0_rvalid_i (rd0_rvalid),
    .rd0_rready_o (rd0_rready),
    .rd1_ar_o     (rd1_ar),
    .rd1_arvalid_o(rd1_arvalid),
    .rd1_arready_i(rd1_arready),
    .rd1_r_i      (rd1_r),
    .rd1_rvalid_i (rd1_rvalid),
    .rd1_rready_o (rd1_rready),
    .wr_aw_o      (wr_aw),
    .wr_awvalid_o (wr_awvalid),
    .wr_awready_i (wr_awready),
    .wr_w_o       (wr_w),
    .wr_wvalid_o  (wr_wvalid),
    .wr_wready_i  (wr_wready),
    .wr_b_i       (wr_b),
    .wr_bvalid_i  (wr_bvalid),
    .wr_bready_o  (wr_bready),
    .irq_o        (irq)
  );

  // Filter commit probe, the one internal signal the testbench reads. It is
  // used for the filter-ready measurement only.
  logic commit_probe;
  assign commit_probe = u_dut.u_apply.commit_valid_i;

  // ===========================================================================
  // Register master
  // ===========================================================================

  mtn_apb_bfm u_apb (
    .clk_i    (clk),
    .psel_o   (psel),
    .penable_o(penable),
    .pwrite_o (pwrite),
    .paddr_o  (paddr),
    .pwdata_o (pwdata),
    .pstrb_o  (pstrb),
    .pprot_o  (pprot),
    .pready_i (pready),
    .prdata_i (prdata),
    .pslverr_i(pslverr)
  );

  // ===========================================================================
  // Memory
  // ===========================================================================

  mtn_axi_mem u_mem (
    .clk_i        (clk),
    .rst_ni       (mem_rst_n),
    .rd0_ar_i     (rd0_ar),
    .rd0_arvalid_i(rd0_arvalid),
    .rd0_arready_o(rd0_arready),
    .rd0_r_o      (rd0_r),
    .rd0_rvalid_o (rd0_rvalid),
    .rd0_rready_i (rd0_rready),
    .rd1_ar_i     (rd1_ar),
    .rd1_arvalid_i(rd1_arvalid),
    .rd1_arready_o(rd1_arready),
    .rd1_r_o      (rd1_r),
    .rd1_rvalid_o (rd1_rvalid),
    .rd1_rready_i (rd1_rready),
    .wr_aw_i      (wr_aw),
    .wr_awvalid_i (wr_awvalid),
    .wr_awready_o (wr_awready),
    .wr_w_i       (wr_w),
    .wr_wvalid_i  (wr_wvalid),
    .wr_wready_o  (wr_wready),
    .wr_b_o       (wr_b),
    .wr_bvalid_o  (wr_bvalid),
    .wr_bready_i  (wr_bready)
  );

  // ===========================================================================
  // Port tracker
  // ===========================================================================

  mtn_tracker u_tracker (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .rd0_ar_i      (rd0_ar),
    .rd0_arvalid_i (rd0_arvalid),
    .rd0_arready_i (rd0_arready),
    .rd0_r_i       (rd0_r),
    .rd0_rvalid_i  (rd0_rvalid),
    .rd0_rready_i  (rd0_rready),
    .rd1_ar_i      (rd1_ar),
    .rd1_arvalid_i (rd1_arvalid),
    .rd1_arready_i (rd1_arready),
    .rd1_r_i       (rd1_r),
    .rd1_rvalid_i  (rd1_rvalid),
    .rd1_rready_i  (rd1_rready),
    .wr_aw_i       (wr_aw),
    .wr_awvalid_i  (wr_awvalid),
    .wr_awready_i  (wr_awready),
    .wr_w_i        (wr_w),
    .wr_wvalid_i   (wr_wvalid),
    .wr_wready_i   (wr_wready),
    .wr_b_i        (wr_b),
    .wr_bvalid_i   (wr_bvalid),
    .wr_bready_i   (wr_bready),
    .irq_i         (irq),
    .commit_valid_i(commit_probe)
  );

  // ===========================================================================
  // Functional coverage
  // ===========================================================================

  mtn_coverage u_coverage (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .pready_i     (pready),
    .prdata_i     (prdata),
    .pslverr_i    (pslverr),
    .rd0_ar_i     (rd0_ar),
    .rd0_arvalid_i(rd0_arvalid),
    .rd0_arready_i(rd0_arready),
    .rd0_r_i      (rd0_r),
    .rd0_rvalid_i (rd0_rvalid),
    .rd0_rready_i (rd0_rready),
    .rd1_ar_i     (rd1_ar),
    .rd1_arvalid_i(rd1_arvalid),
    .rd1_arready_i(rd1_arready),
    .rd1_r_i      (rd1_r),
    .rd1_rvalid_i (rd1_rvalid),
    .rd1_rready_i (rd1_rready),
    .wr_aw_i      (wr_aw),
    .wr_awvalid_i (wr_awvalid),
    .wr_awready_i (wr_awready),
    .wr_w_i       (wr_w),
    .wr_wvalid_i  (wr_wvalid),
    .wr_wready_i  (wr_wready),
    .wr_b_i       (wr_b),
    .wr_bvalid_i  (wr_bvalid),
    .wr_bready_i  (wr_bready)
  );

  // ===========================================================================
  // Cycle count and watchdog
  // ===========================================================================

  longint unsigned watchdog_limit = 100_000;
  string           test_name = "smoke";
  string           test_step = "reset";
  bit              verdict_given = 1'b0;
  int unsigned     seed = 1;

  // A run stopped by an assertion of the block never reaches the verdict
  // of its test, so it gets its FAIL line here.
  final begin
    if (!verdict_given)
      $display(
          "FAIL: test %s seed %0d, stopped before its end by an assertion or error", test_name, seed
      );
  end

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > watchdog_limit) begin
      tb_error(
          $sformatf(
          "watchdog: test ran past its budget of %0d cycles while %s", watchdog_limit, test_step));
      $display("FAIL: test %s seed %0d, %0d errors", test_name, seed, error_count);
      verdict_given = 1'b1;
      $fatal(1, "watchdog expired");
    end
  end

  // ===========================================================================
  // Ports in reset
  // ===========================================================================

  // While its reset is asserted the block must start and accept nothing.
  // After reset every control output must be known. A netlist starts from
  // unknown values, so with +GLS the known cycles are also counted and
  // printed to show that the check ran.
  bit                gls_mode = 1'b0;
  int unsigned       known_cycles = 0;
  logic        [9:0] control_outputs;

  assign control_outputs = {
    irq,
    pready,
    pslverr,
    rd0_arvalid,
    rd1_arvalid,
    wr_awvalid,
    wr_wvalid,
    rd0_rready,
    rd1_rready,
    wr_bready
  };

  initial gls_mode = $test$plusargs("GLS");

  final begin
    if (gls_mode) $display("GLS: control outputs known on %0d cycles after reset", known_cycles);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (pready !== 1'b0) tb_error("PREADY not low in reset");
      if (rd0_arvalid !== 1'b0 || rd1_arvalid !== 1'b0 || wr_awvalid !== 1'b0 || wr_wvalid !== 1'b0)
        tb_error("AXI valid not low in reset");
      if (rd0_rready !== 1'b0 || rd1_rready !== 1'b0 || wr_bready !== 1'b0)
        tb_error("AXI ready not low in reset");
    end else begin
      control_known :
      assert (!$isunknown(control_outputs)) known_cycles++;
      else begin
        tb_error("control output unknown after reset");
        $error("irq, PREADY, PSLVERR, valid and ready outputs after reset: %b", control_outputs);
      end
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  mtn_scoreboard scoreboard;

  `include "mtn_test_lib.svh"
  `include "mtn_tests.svh"

  initial begin
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    rng_seed(seed);
    scoreboard = new();
    u_mem.configure_fixed();
    tb_info($sformatf("test %s seed %0d", test_name, seed));

    // Reset at time zero, released just after a rising edge
    #0.3;
    rst_n     = 1'b0;
    mem_rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #0.2;
    rst_n     = 1'b1;
    mem_rst_n = 1'b1;

    run_test(test_name);
    finish_test();
  end

endmodule
