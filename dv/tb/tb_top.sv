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

  mtn_ports_if ports (
    .clk_i (clk),
    .rst_ni(rst_n)
  );

  // ===========================================================================
  // Block under test
  // ===========================================================================

  mtn_mimo u_dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .psel_i       (ports.psel),
    .penable_i    (ports.penable),
    .pwrite_i     (ports.pwrite),
    .paddr_i      (ports.paddr),
    .pwdata_i     (ports.pwdata),
    .pstrb_i      (ports.pstrb),
    .pprot_i      (ports.pprot),
    .pready_o     (ports.pready),
    .prdata_o     (ports.prdata),
    .pslverr_o    (ports.pslverr),
    .rd0_ar_o     (ports.rd0_ar),
    .rd0_arvalid_o(ports.rd0_arvalid),
    .rd0_arready_i(ports.rd0_arready),
    .rd0_r_i      (ports.rd0_r),
    .rd0_rvalid_i (ports.rd0_rvalid),
    .rd0_rready_o (ports.rd0_rready),
    .rd1_ar_o     (ports.rd1_ar),
    .rd1_arvalid_o(ports.rd1_arvalid),
    .rd1_arready_i(ports.rd1_arready),
    .rd1_r_i      (ports.rd1_r),
    .rd1_rvalid_i (ports.rd1_rvalid),
    .rd1_rready_o (ports.rd1_rready),
    .wr_aw_o      (ports.wr_aw),
    .wr_awvalid_o (ports.wr_awvalid),
    .wr_awready_i (ports.wr_awready),
    .wr_w_o       (ports.wr_w),
    .wr_wvalid_o  (ports.wr_wvalid),
    .wr_wready_i  (ports.wr_wready),
    .wr_b_i       (ports.wr_b),
    .wr_bvalid_i  (ports.wr_bvalid),
    .wr_bready_o  (ports.wr_bready),
    .irq_o        (ports.irq)
  );

  // Filter commit probe, the one internal signal the testbench reads. It is
  // used for the filter-ready measurement only.
  assign ports.commit_valid = u_dut.u_apply.commit_valid_i;

  // ===========================================================================
  // Register master
  // ===========================================================================

  mtn_apb_bfm u_apb (
    .clk_i    (clk),
    .psel_o   (ports.psel),
    .penable_o(ports.penable),
    .pwrite_o (ports.pwrite),
    .paddr_o  (ports.paddr),
    .pwdata_o (ports.pwdata),
    .pstrb_o  (ports.pstrb),
    .pprot_o  (ports.pprot),
    .pready_i (ports.pready),
    .prdata_i (ports.prdata),
    .pslverr_i(ports.pslverr)
  );

  // ===========================================================================
  // Memory
  // ===========================================================================

  mtn_axi_mem u_mem (
    .clk_i        (clk),
    .rst_ni       (mem_rst_n),
    .rd0_ar_i     (ports.rd0_ar),
    .rd0_arvalid_i(ports.rd0_arvalid),
    .rd0_arready_o(ports.rd0_arready),
    .rd0_r_o      (ports.rd0_r),
    .rd0_rvalid_o (ports.rd0_rvalid),
    .rd0_rready_i (ports.rd0_rready),
    .rd1_ar_i     (ports.rd1_ar),
    .rd1_arvalid_i(ports.rd1_arvalid),
    .rd1_arready_o(ports.rd1_arready),
    .rd1_r_o      (ports.rd1_r),
    .rd1_rvalid_o (ports.rd1_rvalid),
    .rd1_rready_i (ports.rd1_rready),
    .wr_aw_i      (ports.wr_aw),
    .wr_awvalid_i (ports.wr_awvalid),
    .wr_awready_o (ports.wr_awready),
    .wr_w_i       (ports.wr_w),
    .wr_wvalid_i  (ports.wr_wvalid),
    .wr_wready_o  (ports.wr_wready),
    .wr_b_o       (ports.wr_b),
    .wr_bvalid_o  (ports.wr_bvalid),
    .wr_bready_i  (ports.wr_bready)
  );

  // ===========================================================================
  // Port tracker
  // ===========================================================================

  mtn_tracker u_tracker (
    .ports(ports)
  );

  // ===========================================================================
  // Functional coverage
  // ===========================================================================

  mtn_coverage u_coverage (
    .ports(ports)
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
    ports.irq,
    ports.pready,
    ports.pslverr,
    ports.rd0_arvalid,
    ports.rd1_arvalid,
    ports.wr_awvalid,
    ports.wr_wvalid,
    ports.rd0_rready,
    ports.rd1_rready,
    ports.wr_bready
  };

  initial gls_mode = $test$plusargs("GLS");

  final begin
    if (gls_mode) $display("GLS: control outputs known on %0d cycles after reset", known_cycles);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (ports.pready !== 1'b0) tb_error("PREADY not low in reset");
      if (ports.rd0_arvalid !== 1'b0 || ports.rd1_arvalid !== 1'b0 ||
          ports.wr_awvalid !== 1'b0 || ports.wr_wvalid !== 1'b0)
        tb_error("AXI valid not low in reset");
      if (ports.rd0_rready !== 1'b0 || ports.rd1_rready !== 1'b0 || ports.wr_bready !== 1'b0)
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
