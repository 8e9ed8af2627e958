// =============================================================================
// mtn_ports_if.sv
// Block ports and filter commit for the testbench
// =============================================================================

interface mtn_ports_if (
    input logic clk_i,
    input logic rst_ni
);

  import mtn_pkg::*;

  // APB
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

  // Read master 0
  axi_ax_t                    rd0_ar;
  logic                       rd0_arvalid;
  logic                       rd0_arready;
  axi_r_t                     rd0_r;
  logic                       rd0_rvalid;
  logic                       rd0_rready;

  // Read master 1
  axi_ax_t                    rd1_ar;
  logic                       rd1_arvalid;
  logic                       rd1_arready;
  axi_r_t                     rd1_r;
  logic                       rd1_rvalid;
  logic                       rd1_rready;

  // Write master
  axi_ax_t                    wr_aw;
  logic                       wr_awvalid;
  logic                       wr_awready;
  axi_w_t                     wr_w;
  logic                       wr_wvalid;
  logic                       wr_wready;
  axi_b_t                     wr_b;
  logic                       wr_bvalid;
  logic                       wr_bready;

  // Interrupt and filter commit
  logic                       irq;
  logic                       commit_valid;

  modport monitor(
      input clk_i,
      input rst_ni,
      input psel,
      input penable,
      input pwrite,
      input paddr,
      input pwdata,
      input pstrb,
      input pprot,
      input pready,
      input prdata,
      input pslverr,
      input rd0_ar,
      input rd0_arvalid,
      input rd0_arready,
      input rd0_r,
      input rd0_rvalid,
      input rd0_rready,
      input rd1_ar,
      input rd1_arvalid,
      input rd1_arready,
      input rd1_r,
      input rd1_rvalid,
      input rd1_rready,
      input wr_aw,
      input wr_awvalid,
      input wr_awready,
      input wr_w,
      input wr_wvalid,
      input wr_wready,
      input wr_b,
      input wr_bvalid,
      input wr_bready,
      input irq,
      input commit_valid
  );

endinterface
