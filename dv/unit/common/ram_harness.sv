// Random reads and writes of one RAM wrapper against an associative-array model.
module ram_harness #(
    parameter string KIND = "1p",  // 1p or 1r1w
    parameter int WORDS = 16,
    parameter int BITS = 32,
    parameter int CYCLES = 20_000,
    parameter int unsigned SEED = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  typedef logic [BITS-1:0] word_t;

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic ren;
  logic [ADDR_W-1:0] raddr;
  logic wen;
  logic [ADDR_W-1:0] waddr;
  word_t wdata;
  word_t rdata;
  word_t model[int];
  int unsigned random_state = SEED;

  if (KIND == "1p") begin : g_single
    xrt_ram_1p #(
        .WORDS(WORDS),
        .BITS (BITS)
    ) dut (
        .clk(clk),
        .en(en),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_dual
    xrt_ram_1r1w #(
        .WORDS(WORDS),
        .BITS (BITS)
    ) dut (
        .clk  (clk),
        .ren  (ren),
        .raddr(raddr),
        .rdata(rdata),
        .wen  (wen),
        .waddr(waddr),
        .wdata(wdata)
    );
  end

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic word_t random_word();
    word_t word;
    logic [31:0] chunk;
    chunk = '0;
    for (int i = 0; i < BITS; i++) begin
      if (i % 32 == 0) begin
        chunk = next_random();
      end
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_address();
    return ADDR_W'(next_random() % WORDS);
  endfunction

  initial begin
    logic check_read;
    word_t expected;
    logic [ADDR_W-1:0] read_address;
    done = 1'b0;
    passed = 0;
    failed = 0;
    en = 1'b0;
    we = 1'b0;
    ren = 1'b0;
    wen = 1'b0;
    addr = '0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    check_read = 1'b0;
    expected = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // read data from the previous edge
      if (check_read) begin
        if (rdata === expected) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 10) begin
            $display("%s %0dx%0d: word %0d read %h expected %h", KIND, WORDS, BITS, read_address,
                     rdata, expected);
          end
        end
      end
      check_read = 1'b0;

      // first pass writes every word, then a random mix
      if (KIND == "1p") begin
        en = (cycle < WORDS) || (next_random() % 100 < 80);
        we = (cycle < WORDS) || (next_random() % 2 == 0);
        addr = (cycle < WORDS) ? ADDR_W'(cycle) : random_address();
        wdata = random_word();
        if (en && !we && model.exists(int'(addr))) begin
          check_read = 1'b1;
          expected = model[int'(addr)];
          read_address = addr;
        end
        if (en && we) begin
          model[int'(addr)] = wdata;
        end
      end else begin
        wen   = (cycle < WORDS) || (next_random() % 100 < 60);
        waddr = (cycle < WORDS) ? ADDR_W'(cycle) : random_address();
        wdata = random_word();
        ren   = (cycle >= WORDS) && (next_random() % 100 < 70);
        // a quarter of the reads hit the word being written
        raddr = (wen && next_random() % 4 == 0) ? waddr : random_address();
        if (ren && model.exists(int'(raddr))) begin
          check_read = 1'b1;
          expected = model[int'(raddr)];
          read_address = raddr;
        end
        if (wen) begin
          model[int'(waddr)] = wdata;
        end
      end
    end
    @(negedge clk);
    done = 1'b1;
  end

endmodule
