// =============================================================================
// mtn_soft_fifo.sv
// Soft-symbol FIFO with space reserved per group
// =============================================================================

`include "mtn_assert.svh"

module mtn_soft_fifo
  import mtn_pkg::*;
  import mtn_soft_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    // Only some fields of the job are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  soft_job_t                         job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              reserve_i,
    input  logic         [  ReCountWidth-1:0] reserve_count_i,
    output logic         [SoftCountWidth-1:0] free_o,
    input  logic                              write_valid_i,
    input  soft_symbol_t                      write_data_i,
    input  soft_tag_t                         write_tag_i,
    output logic                              soft_valid_o,
    output soft_symbol_t                      soft_o,
    output logic         [      SeqWidth-1:0] soft_seq_o,
    output logic                              soft_last_o,
    input  logic                              soft_ready_i
);

  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  logic         [ SoftAddrWidth-1:0] write_ptr_q;
  logic         [ SoftAddrWidth-1:0] read_ptr_q;
  logic         [SoftCountWidth-1:0] stored_q;
  logic         [SoftCountWidth-1:0] reserved_q;
  logic                              pending_q;
  logic                              read_en;
  logic                              pop;
  logic         [ OutCountWidth-1:0] out_count;
  soft_symbol_t                      read_data;

  function automatic logic [SoftAddrWidth-1:0] next_ptr(logic [SoftAddrWidth-1:0] ptr);
    return (ptr == SoftAddrWidth'(SoftDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ===========================================================================
  // Storage
  // ===========================================================================

  mtn_ram_1r1w #(
      .Width(SoftWidth),
      .Depth(SoftDepth)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (write_valid_i),
      .write_addr_i(write_ptr_q),
      .write_data_i(write_data_i),
      .read_en_i   (read_en),
      .read_addr_i (read_ptr_q),
      .read_data_o (read_data)
  );

  // A read is issued while the output queue has room for it and the read
  // already in flight, counting the entry that leaves in this cycle
  assign pop = soft_valid_o && soft_ready_i;
  assign read_en = (stored_q != '0) &&
      ((OutCountWidth + 1)'(out_count) + (OutCountWidth + 1)'(pending_q) -
       (OutCountWidth + 1)'(pop) < (OutCountWidth + 1)'(OutDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
      reserved_q  <= '0;
      pending_q   <= 1'b0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      stored_q    <= '0;
      reserved_q  <= '0;
      pending_q   <= 1'b0;
    end else begin
      if (write_valid_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (read_en) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      stored_q <= stored_q + SoftCountWidth'(write_valid_i) - SoftCountWidth'(read_en);
      reserved_q <= reserved_q + (reserve_i ? SoftCountWidth'(reserve_count_i) : '0) -
          SoftCountWidth'(pop);
      pending_q <= read_en;
    end
  end

  assign free_o = SoftCountWidth'(SoftDepth) - reserved_q;

  // ===========================================================================
  // Show-ahead output
  // ===========================================================================

  logic out_ready;

  mtn_fifo #(
      .Width(SoftWidth),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (pending_q),
      .in_ready_o (out_ready),
      .in_data_i  (read_data),
      .out_valid_o(soft_valid_o),
      .out_ready_i(soft_ready_i),
      .out_data_o (soft_o),
      .count_o    (out_count)
  );

  // ===========================================================================
  // Tag of the head entry
  // ===========================================================================

  logic [GroupSizeWidth-1:0] record_q;
  logic [   SymbolWidth-1:0] symbol_q;
  logic [GroupSizeWidth-1:0] records;
  logic                      chunk_last;

  assign records     = (soft_seq_o == job_i.last_group) ? job_i.last_group_size : job_i.group_size;
  assign chunk_last  = (record_q == records - 1'b1);
  assign soft_last_o = chunk_last && (symbol_q == job_i.symbols - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q   <= '0;
      symbol_q   <= '0;
      soft_seq_o <= '0;
    end else if (clear_i) begin
      record_q   <= '0;
      symbol_q   <= '0;
      soft_seq_o <= '0;
    end else if (pop) begin
      if (soft_last_o) begin
        record_q   <= '0;
        symbol_q   <= '0;
        soft_seq_o <= soft_seq_o + 1'b1;
      end else if (chunk_last) begin
        record_q <= '0;
        symbol_q <= symbol_q + 1'b1;
      end else begin
        record_q <= record_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Entries written never exceed the space reserved, and reads never pass
  // the entries written
  `MTN_ASSERT(soft_reserve_room, reserve_i |-> (SoftCountWidth'(reserve_count_i) <= free_o))
  `MTN_ASSERT(soft_reserved_range, reserved_q <= SoftCountWidth'(SoftDepth))
  `MTN_ASSERT(soft_written_reserved,
              (stored_q + SoftCountWidth'(pending_q) + SoftCountWidth'(out_count)) <= reserved_q)
  `MTN_ASSERT(
      soft_write_room,
      write_valid_i |-> (stored_q + SoftCountWidth'(pending_q) + SoftCountWidth'(out_count)) < reserved_q)
  `MTN_ASSERT(soft_out_room, pending_q |-> out_ready)
  `MTN_ASSERT_HANDSHAKE(soft_out, soft_valid_o, soft_ready_i || clear_i, {soft_o, soft_seq_o,
                                                                          soft_last_o})
  `MTN_ASSERT_KNOWN(soft_valid_known, soft_valid_o)
  `MTN_ASSERT(soft_data_known, soft_valid_o |-> !$isunknown(soft_o))

`ifndef SYNTHESIS
  // Every entry leaves once, in order, with the tag it was written with
  soft_tag_t tag_shadow_q[SoftDepth];
  logic [SoftAddrWidth-1:0] pop_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_ptr_q <= '0;
    end else if (clear_i) begin
      pop_ptr_q <= '0;
    end else if (pop) begin
      pop_ptr_q <= next_ptr(pop_ptr_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_i) begin
      tag_shadow_q[write_ptr_q] <= write_tag_i;
    end
  end

  `MTN_ASSERT(
      soft_order,
      pop |-> (tag_shadow_q[pop_ptr_q].seq == soft_seq_o) && (tag_shadow_q[pop_ptr_q].last_of_group == soft_last_o))
`endif

endmodule
