// =============================================================================
// mtn_product_stage.sv
// Product stage forming W from Y and H
// =============================================================================

`include "mtn_assert.svh"

module mtn_product_stage
  import mtn_pkg::*;
  import mtn_former_pkg::*;
  import mtn_round_pkg::*;
#(
    parameter int unsigned MaxM = MaxLayers
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           clear_i,
    input  logic         [  AntennaIndexWidth:0]           antennas_i,
    input  logic         [  LayerCountWidth-1:0]           layers_i,
    input  logic                                           irc_enable_i,
    // Slot messages of the whitening array
    input  logic                                           bdone_valid_i,
    input  bdone_t                                         bdone_i,
    output logic                                           bdone_ready_o,
    // Y slots
    input  logic                                           slot_head_i,
    input  logic                                           slot_valid_i,
    input  cplx18_t      [             MaxM-1:0][MaxM-1:0] slot_matrix_i,
    input  slot_meta_t                                     slot_meta_i,
    output logic                                           slot_release_o,
    // H buffer
    output logic                                           hbuf_read_en_o,
    output logic         [       HSlotWidth-1:0]           hbuf_read_slot_o,
    output logic         [AntennaIndexWidth-1:0]           hbuf_read_row_o,
    input  beat16_t                                        hbuf_read_data_i,
    output logic                                           hslot_release_o,
    // Filter banks
    input  logic                                           free_bank_valid_i,
    input  logic         [        BankWidth-1:0]           free_bank_i,
    output logic                                           bank_claim_o,
    output logic                                           coef_write_valid_o,
    output coef_write_t                                    coef_write_o,
    // Filter information
    output logic                                           info_valid_o,
    output filter_info_t                                   info_o,
    input  logic                                           info_ready_i
);

  typedef enum logic [1:0] {
    StIdle  = 2'd0,
    StRun   = 2'd1,
    StDrain = 2'd2,
    StInfo  = 2'd3
  } state_e;

  // H read and operand registers, the products and tree, then the shift and
  // the rounding
  localparam int unsigned SumStage = 2 + cmac_stages(MaxM, 1'b1);
  localparam int unsigned PipeStages = SumStage + 3;
  localparam int unsigned TreeLevels = $clog2(MaxM);
  localparam int unsigned RowWidth = $clog2(MaxM);
  localparam int unsigned Passes = MaxM / BlockLayers;
  localparam int unsigned PassWidth = (Passes > 1) ? $clog2(Passes) : 1;
  localparam int unsigned BlockWidth = AntennaIndexWidth - BlockIndexWidth;

  if (Passes == 0) begin : g_size_check
    $error("MaxM must be at least the eight layers of one pass");
  end

  typedef struct packed {
    logic                         last;
    logic [PassWidth-1:0]         pass;
    logic [AntennaIndexWidth-1:0] antenna;
  } pipe_tag_t;

  // ===========================================================================
  // Group control
  // ===========================================================================

  typedef struct packed {
    state_e                          state;
    logic [PassWidth-1:0]            pass;
    logic [AntennaIndexWidth-1:0]    antenna;
    logic [HSlotWidth-1:0]           hslot;
    logic [BankWidth-1:0]            bank;
    logic signed [ExponentWidth-1:0] b_exponent;
    logic signed [ExponentWidth-1:0] b_norm_shift;
    slot_meta_t                      meta;
  } group_t;

  // StIdle with every field zero
  localparam group_t GroupIdle = '0;

  group_t                         group_q;

  logic   [        PassWidth-1:0] last_pass;
  logic   [AntennaIndexWidth-1:0] last_antenna;
  logic                           issue;
  logic                           issue_last;
  logic                           pass_start;
  logic                           start;
  logic                           pipe_busy;
  logic                           last_write;

  // ===========================================================================
  // Slot messages
  // ===========================================================================

  // At least one entry per H slot, so the whitening array never waits for a
  // message to be taken. A power of two keeps the read pointer inside the
  // queue.
  localparam int unsigned BdoneDepth = 1 << $clog2(HSlots);

  logic                                bdone_head_valid;
  bdone_t                              bdone_head;
  logic                                bdone_pop;
  logic   [$clog2(BdoneDepth + 1)-1:0] bdone_count;

  mtn_fifo #(
      .Width($bits(bdone_t)),
      .Depth(BdoneDepth)
  ) u_bdone_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .in_valid_i (bdone_valid_i),
      .in_ready_o (bdone_ready_o),
      .in_data_i  (bdone_i),
      .out_valid_o(bdone_head_valid),
      .out_ready_i(bdone_pop),
      .out_data_o (bdone_head),
      .count_o    (bdone_count)
  );

  assign bdone_pop = start && irc_enable_i;

  // ===========================================================================
  // Layer data of a whitened group
  // ===========================================================================

  logic signed [ExponentWidth-1:0] fold_exponent;
  logic signed [ExponentWidth-1:0] fold_norm_shift;
  slot_meta_t                      folded_meta;

  assign fold_exponent   = start ? bdone_head.exponent : group_q.b_exponent;
  assign fold_norm_shift = start ? bdone_head.norm_shift : group_q.b_norm_shift;

  logic signed [ExpSumWidth-1:0] layer_exp  [MaxM];
  logic signed [ExpSumWidth-1:0] raised_exp [MaxM];
  logic signed [ExpSumWidth-1:0] clamped_exp[MaxM];

  // The exponent of B joins the layer exponent, and the shift moves by the
  // signed growth bound of the message, which the exponent follows
  always_comb begin
    for (int layer = 0; layer < MaxM; layer++) begin
      layer_exp[layer] = ExpSumWidth'($signed(slot_meta_i.w_exp[layer]));
      raised_exp[layer] = layer_exp[layer] + ExpSumWidth'(fold_exponent) +
          ExpSumWidth'(fold_norm_shift);
      clamped_exp[layer] = raised_exp[layer];
      if (raised_exp[layer] < ExpSumWidth'(WExpMin)) begin
        clamped_exp[layer] = ExpSumWidth'(WExpMin);
      end else if (raised_exp[layer] > ExpSumWidth'(WExpMax)) begin
        clamped_exp[layer] = ExpSumWidth'(WExpMax);
      end
    end
  end

  always_comb begin
    folded_meta = slot_meta_i;
    if (irc_enable_i && !slot_meta_i.flags.failed) begin
      for (int layer = 0; layer < MaxM; layer++) begin
        if (layer < int'(layers_i)) begin
          folded_meta.w_exp[layer] = ShiftWidth'(clamped_exp[layer]);
          folded_meta.shift[layer] = clamp_amount(
            ExpSumWidth'($signed(
                slot_meta_i.shift[layer])) + clamped_exp[layer] -
              layer_exp[layer] - ExpSumWidth'(fold_exponent)
          );
        end
      end
    end
  end

  // ===========================================================================
  // Group start
  // ===========================================================================

  // A group may start on its first pass alone. Its second pass waits until
  // the slot holds the whole group. A group of an IRC job also waits for
  // its slot message.
  assign last_pass = PassWidth'(layers_i > LayerCountWidth'(BlockLayers));
  assign last_antenna = AntennaIndexWidth'(antennas_i - 1'b1);
  assign start = (group_q.state == StIdle) && slot_head_i && free_bank_valid_i &&
      (!irc_enable_i || bdone_head_valid);
  assign issue = start || ((group_q.state == StRun) && ((group_q.pass == '0) || slot_valid_i));
  assign issue_last = issue && (group_q.pass == last_pass) && (group_q.antenna == last_antenna);
  assign pass_start = issue && (group_q.antenna == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= GroupIdle;
    end else if (clear_i) begin
      group_q <= GroupIdle;
    end else begin
      if (hslot_release_o) begin
        group_q.hslot <= (group_q.hslot == HSlotWidth'(HSlots - 1)) ? '0 : group_q.hslot + 1'b1;
      end
      // Layer data of the second pass is complete when that pass starts.
      // Rows of the first pass are written once, so taking the slot again
      // leaves their shifts unchanged.
      if (pass_start) begin
        group_q.meta <= folded_meta;
      end
      if (start) begin
        group_q.bank         <= free_bank_i;
        group_q.b_exponent   <= irc_enable_i ? bdone_head.exponent : '0;
        group_q.b_norm_shift <= irc_enable_i ? bdone_head.norm_shift : '0;
      end

      if (issue) begin
        if (group_q.antenna == last_antenna) begin
          group_q.antenna <= '0;
          if (group_q.pass == last_pass) begin
            group_q.pass <= '0;
          end else begin
            group_q.pass <= group_q.pass + 1'b1;
          end
        end else begin
          group_q.antenna <= group_q.antenna + 1'b1;
        end
      end

      unique case (group_q.state)
        StIdle: begin
          if (start) begin
            group_q.state <= StRun;
          end
        end
        StRun: begin
          if (issue_last) begin
            group_q.state <= StDrain;
          end
        end
        StDrain: begin
          if (!pipe_busy || last_write) begin
            group_q.state <= StInfo;
          end
        end
        StInfo: begin
          if (info_ready_i) begin
            group_q.state <= StIdle;
          end
        end
        default: group_q.state <= StIdle;
      endcase
    end
  end

  // The bank is claimed in the cycle it is sampled, so a release that
  // changes the published free bank cannot slip in between.
  assign bank_claim_o     = start;
  assign hbuf_read_en_o   = issue;
  assign hbuf_read_slot_o = group_q.hslot;
  assign hbuf_read_row_o  = group_q.antenna;

  // ===========================================================================
  // Pipeline tags
  // ===========================================================================

  logic      [PipeStages-1:0] pipe_valid_q;
  pipe_tag_t [PipeStages-1:0] pipe_tag_q;
  pipe_tag_t                  issue_tag;

  assign issue_tag = '{last: issue_last, pass: group_q.pass, antenna: group_q.antenna};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_tag_q   <= '0;
    end else if (clear_i) begin
      pipe_valid_q <= '0;
      pipe_tag_q   <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[PipeStages-2:0], issue};
      pipe_tag_q   <= {pipe_tag_q[PipeStages-2:0], issue_tag};
    end
  end

  // The H slot and the Y entry are free once the last H row and the last Y
  // operands have been captured.
  assign hslot_release_o = pipe_valid_q[1] && pipe_tag_q[1].last;
  assign slot_release_o  = hslot_release_o;

  // ===========================================================================
  // Products
  // ===========================================================================

  localparam int unsigned QSumWidth = HProductWidth + 1 + TreeLevels;

  // The Y operands are taken in the cycle the H row is on the read port
  logic [BlockLayers-1:0][MaxM-1:0][2*MantWidth-1:0] y_select;
  logic [BlockLayers-1:0][MaxM-1:0][2*SampleWidth-1:0] h_terms;
  logic [BlockLayers-1:0][2*QSumWidth-1:0] q_sums;

  always_comb begin
    for (int layer = 0; layer < BlockLayers; layer++) begin
      for (int term = 0; term < MaxM; term++) begin
        h_terms[layer][term] = hbuf_read_data_i[term];
      end
    end
    for (int layer = 0; layer < BlockLayers; layer++) begin
      for (int term = 0; term < MaxM; term++) begin
        logic [LayerIndexWidth:0] row;
        row = {1'b0, pipe_tag_q[0].pass, BlockIndexWidth'(layer)};
        if ((row < (LayerIndexWidth + 1)'(layers_i)) && (term < int'(layers_i))) begin
          y_select[layer][term] = slot_matrix_i[row[RowWidth-1:0]][term];
        end else begin
          y_select[layer][term] = '0;
        end
      end
    end
  end

  // Products against conj(h). Every layer loads its own copy of the H row,
  // because one shared copy reached 16 multipliers and missed the clock.
  mtn_cmac #(
      .Outputs(BlockLayers),
      .SumTerms(MaxM),
      .AWidth(MantWidth),
      .BWidth(SampleWidth),
      .ConjB(1'b1),
      .SharedB(1'b0),
      .WideLevels(1'b1)
  ) u_cmac (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .load_i(pipe_valid_q[0]),
      .a_i   (y_select),
      .b_i   (h_terms),
      .sum_o (q_sums)
  );

  // ===========================================================================
  // Layer shift
  // ===========================================================================

  cplx_wide_t  [BlockLayers-1:0] aligned_q;
  logic        [BlockLayers-1:0] aligned_round_q;
  cplx16_t     [BlockLayers-1:0] coef_q;

  logic signed [AmountWidth-1:0] layer_amount    [BlockLayers];

  always_comb begin
    for (int layer = 0; layer < BlockLayers; layer++) begin
      layer_amount[layer] = group_q.meta.shift[{
        pipe_tag_q[SumStage].pass, BlockIndexWidth'(layer)
      }];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int layer = 0; layer < BlockLayers; layer++) begin
      aligned_q[layer].i <= align(
          WideWidth'($signed(q_sums[layer][QSumWidth-1:0])), layer_amount[layer]
      );
      aligned_q[layer].q <= align(
          WideWidth'($signed(q_sums[layer][2*QSumWidth-1:QSumWidth])), layer_amount[layer]
      );
      aligned_round_q[layer] <= (layer_amount[layer] >= AmountWidth'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int layer = 0; layer < BlockLayers; layer++) begin
      coef_q[layer].i <= sat16(round_half(aligned_q[layer].i, aligned_round_q[layer]));
      coef_q[layer].q <= sat16(round_half(aligned_q[layer].q, aligned_round_q[layer]));
    end
  end

  // ===========================================================================
  // Transpose to bank order
  // ===========================================================================

  logic                            coef_valid;
  pipe_tag_t                       coef_tag;
  cplx16_t                         block_q       [2][BlockLayers][BlockLayers];
  logic                            fill_sel_q;
  logic                            drain_valid_q;
  logic                            drain_sel_q;
  logic      [BlockIndexWidth-1:0] drain_layer_q;
  logic      [      PassWidth-1:0] drain_pass_q;
  logic      [     BlockWidth-1:0] drain_block_q;
  logic                            block_done;

  assign coef_valid = pipe_valid_q[PipeStages-1];
  assign coef_tag   = pipe_tag_q[PipeStages-1];
  assign block_done = coef_valid && (coef_tag.antenna[BlockIndexWidth-1:0] == '1);

  always_ff @(posedge clk_i) begin
    if (coef_valid) begin
      for (int layer = 0; layer < BlockLayers; layer++) begin
        block_q[fill_sel_q][coef_tag.antenna[BlockIndexWidth-1:0]][layer] <= coef_q[layer];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_sel_q    <= 1'b0;
      drain_valid_q <= 1'b0;
      drain_sel_q   <= 1'b0;
      drain_layer_q <= '0;
      drain_pass_q  <= '0;
      drain_block_q <= '0;
    end else if (clear_i) begin
      fill_sel_q    <= 1'b0;
      drain_valid_q <= 1'b0;
      drain_sel_q   <= 1'b0;
      drain_layer_q <= '0;
      drain_pass_q  <= '0;
      drain_block_q <= '0;
    end else begin
      if (drain_valid_q) begin
        drain_layer_q <= drain_layer_q + 1'b1;
        if (drain_layer_q == '1) begin
          drain_valid_q <= 1'b0;
        end
      end
      if (block_done) begin
        fill_sel_q    <= !fill_sel_q;
        drain_valid_q <= 1'b1;
        drain_sel_q   <= fill_sel_q;
        drain_layer_q <= BlockIndexWidth'(1);
        drain_pass_q  <= coef_tag.pass;
        drain_block_q <= coef_tag.antenna[AntennaIndexWidth-1:BlockIndexWidth];
      end
    end
  end

  // Layer 0 of a block is written in the cycle the block completes, with its
  // last antenna taken from the rounding register
  always_comb begin
    coef_write_o.bank = group_q.bank;
    if (block_done) begin
      coef_write_o.addr = {
        coef_tag.pass, BlockIndexWidth'(0), coef_tag.antenna[AntennaIndexWidth-1:BlockIndexWidth]
      };
      for (int antenna = 0; antenna < CoefPerWrite - 1; antenna++) begin
        coef_write_o.data[antenna] = block_q[fill_sel_q][antenna][0];
      end
      coef_write_o.data[CoefPerWrite-1] = coef_q[0];
    end else begin
      coef_write_o.addr = {drain_pass_q, drain_layer_q, drain_block_q};
      for (int antenna = 0; antenna < CoefPerWrite; antenna++) begin
        coef_write_o.data[antenna] = block_q[drain_sel_q][antenna][drain_layer_q];
      end
    end
  end

  assign coef_write_valid_o = drain_valid_q || block_done;

  // ===========================================================================
  // Row energy
  // ===========================================================================

  logic                       square_valid_q;
  logic                       sum_valid_q;
  logic [LayerIndexWidth-1:0] square_base_q;
  logic [LayerIndexWidth-1:0] sum_base_q;
  logic [    SquareWidth-1:0] square_q       [BlockLayers] [2];
  logic [      SquareWidth:0] sum_q          [BlockLayers];
  logic [     WnormWidth-1:0] norm_q         [       MaxM];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
      sum_valid_q    <= 1'b0;
    end else if (clear_i) begin
      square_valid_q <= 1'b0;
      sum_valid_q    <= 1'b0;
    end else begin
      square_valid_q <= coef_valid;
      sum_valid_q    <= square_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    square_base_q <= {coef_tag.pass, BlockIndexWidth'(0)};
    sum_base_q    <= square_base_q;
    for (int layer = 0; layer < BlockLayers; layer++) begin
      square_q[layer][0] <= SquareWidth'(coef_q[layer].i * coef_q[layer].i);
      square_q[layer][1] <= SquareWidth'(coef_q[layer].q * coef_q[layer].q);
      sum_q[layer]       <= (SquareWidth + 1)'(square_q[layer][0]) +
                            (SquareWidth + 1)'(square_q[layer][1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int layer = 0; layer < MaxM; layer++) begin
        norm_q[layer] <= '0;
      end
    end else if (clear_i || start) begin
      for (int layer = 0; layer < MaxM; layer++) begin
        norm_q[layer] <= '0;
      end
    end else if (sum_valid_q) begin
      for (int layer = 0; layer < BlockLayers; layer++) begin
        norm_q[RowWidth'(sum_base_q + LayerIndexWidth'(layer))] <=
            norm_q[RowWidth'(sum_base_q + LayerIndexWidth'(layer))] + WnormWidth'(sum_q[layer]);
      end
    end
  end

  assign pipe_busy = (|pipe_valid_q) || drain_valid_q || square_valid_q || sum_valid_q;

  // The filter information follows the last coefficient write at once
  assign last_write = drain_valid_q && (drain_layer_q == '1) && !(|pipe_valid_q) &&
      !square_valid_q && !sum_valid_q;

  // ===========================================================================
  // Filter information
  // ===========================================================================

  assign info_valid_o = (group_q.state == StInfo);

  always_comb begin
    info_o.tag    = group_q.meta.tag;
    info_o.flags  = group_q.meta.flags;
    info_o.bank   = group_q.bank;
    info_o.w_exp  = group_q.meta.w_exp;
    info_o.w_norm = '0;
    for (int layer = 0; layer < MaxM; layer++) begin
      info_o.w_norm[layer] = norm_q[layer];
    end
    info_o.noise_mant = group_q.meta.noise_mant;
    info_o.noise_exp  = group_q.meta.noise_exp;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic info_stall;
  logic antennas_legal;

  assign info_stall = info_valid_o && !info_ready_i && !clear_i;
  assign antennas_legal = (antennas_i == (AntennaIndexWidth + 1)'(16)) ||
      (antennas_i == (AntennaIndexWidth + 1)'(32)) || (antennas_i == (AntennaIndexWidth + 1)'(64));
`endif

  `MTN_ASSERT(product_info_hold, info_stall |=> info_valid_o && $stable(info_o))
  `MTN_ASSERT(product_claim_free, bank_claim_o |-> free_bank_valid_i)
  `MTN_ASSERT(product_write_owned, coef_write_valid_o |-> (group_q.state inside {StRun, StDrain}))
  `MTN_ASSERT(product_idle_counters,
              (group_q.state == StIdle) |-> (group_q.antenna == '0) && (group_q.pass == '0))
  `MTN_ASSERT(product_second_pass_whole, issue && (group_q.pass != '0) |-> slot_valid_i)
  `MTN_ASSERT(product_no_block_overlap, block_done |-> !drain_valid_q)
  `MTN_ASSERT(product_antennas, (group_q.state != StIdle) |-> antennas_legal)
  `MTN_ASSERT(product_release_owned, slot_release_o |-> slot_valid_i)
  `MTN_ASSERT(product_bdone_seq, bdone_pop |-> (bdone_head.seq == slot_meta_i.tag.seq))
  `MTN_ASSERT(product_bdone_slot, bdone_pop |-> (bdone_head.slot == group_q.hslot))
  `MTN_ASSERT(product_bdone_plain, !irc_enable_i |-> (bdone_count == '0))
  `MTN_ASSERT(
      product_bdone_plain_group,
      bdone_pop && !slot_meta_i.tag.irc.irc |-> (bdone_head.exponent == '0) && (bdone_head.norm_shift == '0))
  `MTN_ASSERT(product_irc_in_irc_job, start && slot_meta_i.tag.irc.irc |-> irc_enable_i)
  `MTN_COVER(product_two_passes, issue_last && (group_q.pass != '0))
  `MTN_COVER(product_early_start, start && !slot_valid_i)
  `MTN_COVER(product_second_pass_wait, (group_q.state == StRun) && !issue)
  `MTN_COVER(product_info_stall, info_valid_o && !info_ready_i)
  `MTN_COVER(
      product_bdone_wait,
      (group_q.state == StIdle) && slot_head_i && free_bank_valid_i && irc_enable_i && !bdone_head_valid)
  `MTN_COVER(product_bdone_queued, bdone_count > 1)
  `MTN_COVER(product_bdone_shrink,
             bdone_pop && slot_meta_i.tag.irc.irc && (bdone_head.norm_shift < 0))

endmodule
