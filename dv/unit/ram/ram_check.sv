// =============================================================================
// ram_check.sv
// One RAM wrapper against a reference array
// =============================================================================

module ram_check #(
    parameter int unsigned Width = 64,
    parameter int unsigned Depth = 64,
    parameter int unsigned Index = 0,
    parameter int unsigned Tiles = 0,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  int unsigned seed_i,
    output logic        done_o,
    output int unsigned errors_o,
    output int unsigned reads_o
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned RowWords = 64;
  localparam int unsigned Rows = (Depth + RowWords - 1) / RowWords;
  localparam int unsigned Chunks = (Width + 63) / 64;
  localparam int unsigned RandomCycles = 6000;
  localparam int unsigned GapRounds = 150;
  localparam int unsigned MinReads = 4000;
  localparam int unsigned MinAfterWrite = 200;
  localparam int unsigned MinCrossings = (Rows > 1) ? 200 : 0;

  // The model of the register file drives X after a cycle without a read,
  // which only a four-state simulator shows
`ifdef VERILATOR
  localparam bit CheckGaps = 1'b0;
`else
  localparam bit CheckGaps = (Tiles != 0);
`endif
  localparam int unsigned MinGaps = CheckGaps ? 500 : 0;

  typedef logic [Width-1:0] word_t;
  typedef logic [AddrWidth-1:0] addr_t;

  // ===========================================================================
  // Wrapper
  // ===========================================================================

  logic  write_en;
  addr_t write_addr;
  word_t write_data;
  logic  read_en;
  addr_t read_addr;
  word_t read_data;

  mtn_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_en_i  (write_en),
      .write_addr_i(write_addr),
      .write_data_i(write_data),
      .read_en_i   (read_en),
      .read_addr_i (read_addr),
      .read_data_o (read_data)
  );

  // ===========================================================================
  // Reference and counts
  // ===========================================================================

  word_t           reference          [Depth];
  bit              written            [Depth];
  word_t           expected;
  bit              expect_valid;
  bit              expect_read;
  bit              expect_after_write;
  bit              expect_crossing;
  int unsigned     expect_addr;
  bit              previous_read;
  int unsigned     previous_addr;
  bit              previous_write;
  addr_t           previous_waddr;
  int unsigned     cycle;
  int unsigned     reads;
  int unsigned     after_write;
  int unsigned     crossings;
  int unsigned     gaps;
  int unsigned     errors;
  longint unsigned state;
  string           mapping;

  assign errors_o = errors;
  assign reads_o  = reads;

  function automatic int unsigned row_of(int unsigned addr);
    return addr / RowWords;
  endfunction

  // xorshift64, so that a seed gives the same case in every simulator
  function automatic longint unsigned next_random();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return int'(next_random() % 64'(limit));
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic addr_t random_addr();
    return addr_t'(below(Depth));
  endfunction

  // Random words with all zeros, all ones and one set bit now and then
  function automatic word_t random_word();
    logic        [Chunks*64-1:0] bits;
    word_t                       word;
    int unsigned                 pick;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      bits[chunk*64+:64] = next_random();
    end
    word = bits[Width-1:0];
    pick = below(16);
    if (pick == 0) begin
      word = '0;
    end else if (pick == 1) begin
      word = '1;
    end else if (pick == 2) begin
      word               = '0;
      word[below(Width)] = 1'b1;
    end
    return word;
  endfunction

  // A write address other than the read address of the same cycle
  function automatic addr_t apart(addr_t waddr, addr_t raddr);
    if (waddr != raddr) begin
      return waddr;
    end
    return addr_t'((int'(raddr) + 1 + below(Depth - 1)) % Depth);
  endfunction

  // A word in another row of tiles than the last read, where there is one
  function automatic addr_t other_row_addr();
    int unsigned row;
    int unsigned words;
    if (Rows < 2) begin
      return random_addr();
    end
    row   = (row_of(previous_addr) + 1 + below(Rows - 1)) % Rows;
    words = (Depth - row * RowWords < RowWords) ? Depth - row * RowWords : RowWords;
    return addr_t'(row * RowWords + below(words));
  endfunction

  // ===========================================================================
  // One cycle
  // ===========================================================================

  // The output of the last cycle is checked on the falling edge, and then
  // the inputs of the next rising edge are set. Read data is compared only in
  // the cycle after a read of a written word.
  task automatic check_output();
    if (!expect_read) begin
      if (CheckGaps) begin
        if (!$isunknown(read_data)) begin
          errors++;
          $error("ram %0d (%0d x %0d) cycle %0d: known output %h after a cycle without a read",
                 Index, Depth, Width, cycle, read_data);
        end
        gaps++;
      end
      return;
    end
    if (!expect_valid) begin
      return;
    end
    if (read_data !== expected) begin
      errors++;
      $error("ram %0d (%0d x %0d) cycle %0d: read of word %0d gave %h, expected %h", Index, Depth,
             Width, cycle, expect_addr, read_data, expected);
    end
    reads++;
    after_write += int'(expect_after_write);
    crossings += int'(expect_crossing);
  endtask

  task automatic step(bit write, addr_t waddr, word_t wdata, bit read, addr_t raddr);
    @(negedge clk_i);
    check_output();
    cycle++;

    write_en   = write;
    write_addr = waddr;
    write_data = wdata;
    read_en    = read;
    read_addr  = raddr;

    if (read) begin
      expect_valid       = written[raddr];
      expected           = reference[raddr];
      expect_addr        = int'(raddr);
      expect_read        = 1'b1;
      expect_after_write = previous_write && (previous_waddr == raddr);
      expect_crossing    = previous_read && (row_of(int'(raddr)) != row_of(previous_addr));
      previous_addr      = int'(raddr);
    end else begin
      expect_read = 1'b0;
    end
    previous_read  = read;
    previous_write = write;
    previous_waddr = waddr;

    if (write) begin
      reference[waddr] = wdata;
      written[waddr]   = 1'b1;
    end
  endtask

  task automatic idle();
    step(1'b0, '0, '0, 1'b0, '0);
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================

  // Every word in order, each read back in the next cycle
  task automatic fill();
    for (int unsigned addr = 0; addr < Depth; addr++) begin
      step(1'b1, addr_t'(addr), random_word(), addr > 0, addr_t'(addr - 1));
    end
  endtask

  // Random traffic, a quarter of the reads at the word written in the cycle
  // before and a quarter in another row than the read before. No read meets
  // a write of its own word.
  task automatic random_traffic();
    bit          write;
    addr_t       waddr;
    bit          read;
    addr_t       raddr;
    int unsigned pick;
    for (int unsigned count = 0; count < RandomCycles; count++) begin
      write = chance(60);
      waddr = random_addr();
      read  = chance(75);
      pick  = below(4);
      if (pick == 0) begin
        raddr = previous_waddr;
      end else if (pick == 1) begin
        raddr = other_row_addr();
      end else begin
        raddr = random_addr();
      end
      step(write, apart(waddr, raddr), random_word(), read, raddr);
    end
  endtask

  // Back-to-back reads up and down the whole RAM and to and fro across each
  // row boundary, with writes beside them
  task automatic sweep();
    for (int unsigned addr = 0; addr < Depth; addr++) begin
      step(chance(50), apart(random_addr(), addr_t'(addr)), random_word(), 1'b1, addr_t'(addr));
    end
    for (int addr = Depth - 1; addr >= 0; addr--) begin
      step(chance(50), apart(random_addr(), addr_t'(addr)), random_word(), 1'b1, addr_t'(addr));
    end
    for (int unsigned row = 1; row < Rows; row++) begin
      for (int unsigned turn = 0; turn < 4; turn++) begin
        step(1'b0, '0, '0, 1'b1, addr_t'(row * RowWords - 1 + turn % 2));
      end
      step(1'b0, '0, '0, 1'b1, addr_t'(0));
      step(1'b0, '0, '0, 1'b1, addr_t'(row * RowWords));
    end
  endtask

  // A read, then a gap with read_en low in which the word just read, and
  // other words of its row, are written, then the same word read again
  task automatic gap_rounds();
    addr_t       addr;
    int unsigned gap;
    for (int unsigned round = 0; round < GapRounds; round++) begin
      addr = random_addr();
      gap  = 1 + below(6);
      step(1'b0, '0, '0, 1'b1, addr);
      step(1'b1, addr, random_word(), 1'b0, other_row_addr());
      for (int unsigned count = 1; count < gap; count++) begin
        step(chance(70), addr_t'((row_of(int'(addr)) * RowWords + below(RowWords)) % Depth),
             random_word(), 1'b0, random_addr());
      end
      step(1'b0, '0, '0, 1'b1, addr);
    end
  endtask

  // A read and a write of one word in the same cycle, which the wrapper's
  // ram_no_collision assertion must stop
  task automatic collide();
    addr_t addr;
    addr = random_addr();
    idle();
    step(1'b1, addr, random_word(), 1'b1, addr);
    idle();
    idle();
    errors++;
    $error("ram %0d (%0d x %0d): a read and a write of word %0d were not flagged", Index, Depth,
           Width, addr);
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    done_o         = 1'b0;
    errors         = 0;
    reads          = 0;
    after_write    = 0;
    crossings      = 0;
    gaps           = 0;
    cycle          = 0;
    expect_valid   = 1'b0;
    previous_read  = 1'b0;
    previous_addr  = 0;
    previous_write = 1'b0;
    previous_waddr = '0;
    write_en       = 1'b0;
    write_addr     = '0;
    write_data     = '0;
    read_en        = 1'b0;
    read_addr      = '0;
    for (int unsigned addr = 0; addr < Depth; addr++) begin
      written[addr] = 1'b0;
    end

    wait (rst_ni === 1'b1);
    state = 64'h9E37_79B9_7F4A_7C15 * (64'(seed_i) + 1) + 64'hD1B5_4A32_D192_ED03 * 64'(Index);
    if (state == 0) begin
      state = 1;
    end

    if (u_ram.UseMacros != (Tiles != 0)) begin
      errors++;
      $error("ram %0d (%0d x %0d): built from %s, expected %s", Index, Depth, Width,
             u_ram.UseMacros ? "macros" : "registers", (Tiles != 0) ? "macros" : "registers");
    end

    // A run with +collision checks only the assertion, on the first RAM
    if ($test$plusargs("collision")) begin
      if (Index == 0) begin
        collide();
      end
    end else begin
      fill();
      random_traffic();
      sweep();
      gap_rounds();
      idle();
      idle();

      mapping = (Tiles != 0) ? $sformatf("%0d tiles", Tiles) : "registers";

      $display("ram %0d (%0d x %0d, %s): %0d reads, %0d after a write, %0d across rows, %0d gaps",
               Index, Depth, Width, mapping, reads, after_write, crossings, gaps);
      if (reads < MinReads || after_write < MinAfterWrite || gaps < MinGaps ||
          crossings < MinCrossings) begin
        errors++;
        $error("ram %0d: fewer than %0d reads, %0d after writes, %0d crossings or %0d gaps", Index,
               MinReads, MinAfterWrite, MinCrossings, MinGaps);
      end
    end
    done_o = 1'b1;
  end

endmodule
