// =============================================================================
// mtn_whiten_program.sv
// Issue order of the H~ rows of one group
// =============================================================================

`include "mtn_assert.svh"

module mtn_whiten_program
  import mtn_pkg::*;
  import mtn_whiten_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           clear_i,
    input  logic                           start_i,
    input  logic                           kept_i,
    input  logic   [AntennaIndexWidth-1:0] last_row_i,
    input  logic   [  AntennaIndexWidth:0] rows_in_i,
    input  logic                           take_i,
    output logic                           ready_o,
    output issue_t                         issue_o
);

  localparam int unsigned RowCountWidth = AntennaIndexWidth + 1;
  localparam logic [TermIndexWidth-1:0] ShortSingle = TermIndexWidth'(PairRows);
  localparam logic [TermIndexWidth-1:0] LongSingle = TermIndexWidth'(Terms - 1);
  localparam logic [TermIndexWidth-1:0] PairSum = TermIndexWidth'(2 * PairRows);
  localparam logic [ItemWidth-1:0] LastPaired = ItemWidth'(BlockItems - 1);
  localparam logic [ItemWidth-1:0] LastInOrder = ItemWidth'(Terms - 1);

  // ===========================================================================
  // Position in the group
  // ===========================================================================

  // A block of 16 rows goes in order, row after row, each row's chunks one
  // after the other as the norms need. With the kept rows the diagonal
  // chunks of rows 0 to 6 need no read, and a block after the first whose
  // H rows are all in when it begins takes nine items instead: the rows p
  // and 14 - p for p = 0 to 6, then row 7 and row 15. Each row of an item
  // first takes the chunks left of its block. With the kept rows block c
  // makes 16c + 9 reads either way, and 16c + 16 without them.
  logic [   LinvChunkWidth-1:0] block_q;
  logic [        ItemWidth-1:0] item_q;
  logic [    ItemStepWidth-1:0] step_q;
  logic                         paired_q;
  logic                         last_pair_q;

  logic                         block_start;
  logic                         paired;
  logic [   PairSplitWidth-1:0] pair_low;
  logic [   TermIndexWidth-1:0] single_offset;
  logic [    ItemStepWidth-1:0] chunks_left;
  logic [    ItemStepWidth-1:0] last_step;
  logic [        ItemWidth-1:0] last_item;
  logic [AntennaIndexWidth-1:0] need_row;
  logic                         bubble;
  logic [   LinvChunkWidth-1:0] last_block;

  assign last_block = LinvChunkWidth'(last_row_i >> TermIndexWidth);
  assign block_start = (item_q == '0) && (step_q == '0);
  assign paired      = block_start ?
      (kept_i && (block_q != '0) && (rows_in_i > RowCountWidth'({block_q, LongSingle}))) :
      paired_q;
  assign chunks_left = ItemStepWidth'(block_q);
  assign last_item   = paired ? LastPaired :
                       (block_q == last_block) ? ItemWidth'(TermIndexWidth'(last_row_i)) : LastInOrder;
  assign pair_low = PairSplitWidth'(item_q);
  assign single_offset = (item_q == LastPaired) ? LongSingle : ShortSingle;

  // ===========================================================================
  // Next issue
  // ===========================================================================

  // A row in order takes c + 1 issues in block c. A pair takes c for each
  // row and one pair issue, a single row of an item c + 1.
  always_comb begin
    issue_o             = '0;
    issue_o.valid       = 1'b1;
    issue_o.mode        = ISSUE_TILDE;
    issue_o.kept        = kept_i;
    issue_o.group_first = (block_q == '0) && block_start;
    if (!paired) begin
      last_step         = chunks_left;
      issue_o.row       = {block_q, TermIndexWidth'(item_q)};
      issue_o.chunk     = LinvChunkWidth'(step_q);
      issue_o.first     = (step_q == '0);
      issue_o.done      = (step_q == last_step);
      issue_o.kept_diag = kept_i && issue_o.done && (item_q < ItemWidth'(PairRows));
      issue_o.split     = PairSplitWidth'(item_q);
    end else if (item_q >= ItemWidth'(PairRows)) begin
      last_step     = chunks_left;
      issue_o.row   = {block_q, single_offset};
      issue_o.chunk = LinvChunkWidth'(step_q);
      issue_o.first = (step_q == '0);
      issue_o.done  = (step_q == last_step);
    end else begin
      last_step = ItemStepWidth'(2 * block_q);
      if (step_q < chunks_left) begin
        issue_o.row   = {block_q, TermIndexWidth'(pair_low)};
        issue_o.chunk = LinvChunkWidth'(step_q);
        issue_o.first = (step_q == '0);
      end else if (step_q < last_step) begin
        issue_o.row   = {block_q, PairSum - TermIndexWidth'(pair_low)};
        issue_o.chunk = LinvChunkWidth'(step_q - chunks_left);
        issue_o.slot  = 1'b1;
        issue_o.first = (step_q == chunks_left);
      end else begin
        issue_o.row      = {block_q, PairSum - TermIndexWidth'(pair_low)};
        issue_o.chunk    = block_q;
        issue_o.pair     = 1'b1;
        issue_o.split    = pair_low;
        issue_o.pair_row = {block_q, TermIndexWidth'(pair_low)};
        issue_o.done     = 1'b1;
      end
    end
    issue_o.group_last = (block_q == last_block) && (item_q == last_item) && (step_q == last_step);

    // A chunk left of the block needs that chunk's rows of H, and the
    // diagonal chunk needs H up to its row
    if (issue_o.chunk != block_q) begin
      need_row = {issue_o.chunk, LongSingle};
    end else begin
      need_row = issue_o.row;
    end
  end

  // The second row of a pair leaves the row sums one cycle after the first,
  // so the issue behind a pair completes no row
  assign bubble  = last_pair_q && issue_o.done;
  assign ready_o = (rows_in_i > RowCountWidth'(need_row)) && !bubble;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q     <= '0;
      item_q      <= '0;
      step_q      <= '0;
      paired_q    <= 1'b0;
      last_pair_q <= 1'b0;
    end else if (clear_i || start_i) begin
      block_q     <= '0;
      item_q      <= '0;
      step_q      <= '0;
      paired_q    <= 1'b0;
      last_pair_q <= 1'b0;
    end else begin
      last_pair_q <= take_i && issue_o.pair;
      if (take_i) begin
        paired_q <= paired;
        if (step_q == last_step) begin
          step_q <= '0;
          if (item_q == last_item) begin
            item_q  <= '0;
            block_q <= block_q + 1'b1;
          end else begin
            item_q <= item_q + 1'b1;
          end
        end else begin
          step_q <= step_q + 1'b1;
        end
      end
    end
  end

  `MTN_ASSERT(program_take_ready, take_i |-> ready_o)
  `MTN_ASSERT(program_block_range, take_i |-> (block_q <= last_block))
  `MTN_ASSERT(program_pair_rows, (take_i && issue_o.pair) |-> kept_i && (block_q != '0))

endmodule
