// =============================================================================
// mtn_apb_bfm.sv
// APB4 master for register access
// =============================================================================

module mtn_apb_bfm
  import mtn_pkg::*;
  import mtn_tb_pkg::*;
(
  input  logic                    clk_i,
  output logic                    psel_o,
  output logic                    penable_o,
  output logic                    pwrite_o,
  output logic [ApbAddrWidth-1:0] paddr_o,
  output logic [ApbDataWidth-1:0] pwdata_o,
  output logic [             3:0] pstrb_o,
  output logic [             2:0] pprot_o,
  input  logic                    pready_i,
  input  logic [ApbDataWidth-1:0] prdata_i,
  input  logic                    pslverr_i
);

  // Outputs are driven on the falling edge and inputs sampled just after it,
  // so no simulator can order them against the block's flops. The access
  // phase lasts until PREADY, and the block must take exactly WaitStates.
  localparam int unsigned WaitLimit = 16;
  localparam int unsigned WaitStates = 1;

  initial begin
    psel_o    = 1'b0;
    penable_o = 1'b0;
    pwrite_o  = 1'b0;
    paddr_o   = '0;
    pwdata_o  = '0;
    pstrb_o   = '0;
    pprot_o   = '0;
  end

  // ===========================================================================
  // One access
  // ===========================================================================

  // The setup phase starts on the next falling edge, so a caller that waits
  // there right after a rising edge gets the very next cycle.
  task automatic access (input bit write, input logic [ApbAddrWidth-1:0] addr,
                         input logic [ApbDataWidth-1:0] wdata,
                         output logic [ApbDataWidth-1:0] rdata, output bit slverr);
    int unsigned waits = 0;

    // Setup phase
    @(negedge clk_i);
    psel_o    = 1'b1;
    penable_o = 1'b0;
    pwrite_o  = write;
    paddr_o   = addr;
    pwdata_o  = write ? wdata : '0;
    pstrb_o   = write ? 4'hF : 4'h0;
    pprot_o   = 3'b000;

    // Access phase
    @(negedge clk_i);
    penable_o = 1'b1;
    forever begin
      #0.1;
      if (pready_i === 1'b1) break;
      waits++;
      if (waits > WaitLimit) break;
      @(negedge clk_i);
    end
    if (waits > WaitLimit) tb_error($sformatf("APB access to 0x%03x never completed", addr));
    else if (waits != WaitStates)
      tb_error($sformatf("APB access to 0x%03x took %0d wait states", addr, waits));
    rdata  = prdata_i;
    slverr = pslverr_i;
    if (!write && !slverr && $isunknown(rdata))
      tb_error($sformatf("APB read of 0x%03x returned unknown bits", addr));

    // Idle after the completing edge
    @(posedge clk_i);
    #0.1;
    psel_o    = 1'b0;
    penable_o = 1'b0;
  endtask

  // PSLVERR is low outside the completing cycle of an access
  always @(negedge clk_i) begin
    #0.1;
    if (pslverr_i === 1'b1 && !(psel_o && penable_o && pready_i === 1'b1))
      tb_error("PSLVERR high outside the completing cycle of an access");
  end

  // ===========================================================================
  // Register helpers
  // ===========================================================================

  task automatic write(input logic [ApbAddrWidth-1:0] addr, input logic [ApbDataWidth-1:0] data);
    logic [ApbDataWidth-1:0] unused;
    bit                      slverr;
    access (1'b1, addr, data, unused, slverr);
    if (slverr) tb_error($sformatf("APB write 0x%08x to 0x%03x got PSLVERR", data, addr));
  endtask

  task automatic read(input logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data);
    bit slverr;
    access (1'b0, addr, '0, data, slverr);
    if (slverr) tb_error($sformatf("APB read of 0x%03x got PSLVERR", addr));
  endtask

  task automatic expect_read(input logic [ApbAddrWidth-1:0] addr,
                             input logic [ApbDataWidth-1:0] expected,
                             input logic [ApbDataWidth-1:0] mask = '1);
    logic [ApbDataWidth-1:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      tb_error(
          $sformatf(
          "register 0x%03x reads 0x%08x, expected 0x%08x under 0x%08x", addr, data, expected, mask
          ));
  endtask

  // Accesses that the block must refuse with PSLVERR
  task automatic write_refused(input logic [ApbAddrWidth-1:0] addr,
                               input logic [ApbDataWidth-1:0] data);
    logic [ApbDataWidth-1:0] unused;
    bit                      slverr;
    access (1'b1, addr, data, unused, slverr);
    if (!slverr) tb_error($sformatf("APB write to 0x%03x was not refused", addr));
  endtask

  task automatic read_refused(input logic [ApbAddrWidth-1:0] addr);
    logic [ApbDataWidth-1:0] unused;
    bit                      slverr;
    access (1'b0, addr, '0, unused, slverr);
    if (!slverr) tb_error($sformatf("APB read of 0x%03x was not refused", addr));
  endtask

  // Write whose refusal is a legal outcome, for pushes
  task automatic write_status(input logic [ApbAddrWidth-1:0] addr,
                              input logic [ApbDataWidth-1:0] data, output bit slverr);
    logic [ApbDataWidth-1:0] unused;
    access (1'b1, addr, data, unused, slverr);
  endtask

endmodule
