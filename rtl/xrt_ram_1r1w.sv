// RAM with one read and one write port, flops up to 4096 bits and fakeregfile tiles above.
module xrt_ram_1r1w #(
    parameter  int WORDS  = 64,
    parameter  int BITS   = 32,
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              ren,
    input  logic [ADDR_W-1:0] raddr,
    output logic [  BITS-1:0] rdata,
    input  logic              wen,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [  BITS-1:0] wdata
);

  localparam int FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = WORDS * BITS > FLOP_LIMIT;

  // Read data appears the cycle after ren and holds until the next read. A
  // read of the word being written in the same cycle returns the old word.
  if (!USE_MACRO) begin : g_flops
    logic [BITS-1:0] memory[WORDS];

    always_ff @(posedge clk) begin
      if (wen) begin
        memory[waddr] <= wdata;
      end
      if (ren) begin
        rdata <= memory[raddr];
      end
    end
  end else begin : g_macros
    localparam int TILE_WORDS = (WORDS > 64) ? 128 : 64;
    localparam int TILE_ADDR_W = $clog2(TILE_WORDS);
    localparam int TILE_BITS = 64;
    localparam int COLUMNS = (BITS + TILE_BITS - 1) / TILE_BITS;
    localparam int ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_BITS = COLUMNS * TILE_BITS;

    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row;
    logic [PAD_BITS-1:0] padded_wdata;
    logic [PAD_BITS-1:0] row_rdata[ROWS];

    always_comb begin
      tile_raddr = TILE_ADDR_W'(raddr);
      tile_waddr = TILE_ADDR_W'(waddr);
      row = (ROWS > 1) ? ROW_W'(raddr >> TILE_ADDR_W) : '0;
      write_row = (ROWS > 1) ? ROW_W'(waddr >> TILE_ADDR_W) : '0;
      padded_wdata = PAD_BITS'(wdata);
    end

    always_ff @(posedge clk) begin
      if (ren) begin
        read_row <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (TILE_WORDS == 128) begin : g_deep
          fakeregfile_128x64 u_tile (
              .rclk(clk),
              .ren_in(ren && (row == ROW_W'(r))),
              .raddr_in(tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_BITS+:TILE_BITS]),
              .wclk(clk),
              .wen_in(wen && (write_row == ROW_W'(r))),
              .waddr_in(tile_waddr),
              .wdata_in(padded_wdata[c*TILE_BITS+:TILE_BITS]),
              .wmask_in({TILE_BITS{1'b1}})
          );
        end else begin : g_shallow
          fakeregfile_64x64 u_tile (
              .rclk(clk),
              .ren_in(ren && (row == ROW_W'(r))),
              .raddr_in(tile_raddr),
              .rdata_out(row_rdata[r][c*TILE_BITS+:TILE_BITS]),
              .wclk(clk),
              .wen_in(wen && (write_row == ROW_W'(r))),
              .waddr_in(tile_waddr),
              .wdata_in(padded_wdata[c*TILE_BITS+:TILE_BITS]),
              .wmask_in({TILE_BITS{1'b1}})
          );
        end
      end
    end

    // READ MUX
    // The row is chosen among exactly ROWS rows, and values of read_row past
    // the last row read the last row. read_row has no reset, and with one row
    // its single bit would otherwise index past the end before the first read.
    always_comb begin
      rdata = BITS'(row_rdata[ROWS-1]);
      for (int r = 0; r < ROWS - 1; r++) begin
        if (read_row == ROW_W'(r)) begin
          rdata = BITS'(row_rdata[r]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // One expression each, because the proof front end reads neither
  // implications nor $isunknown. An enable other than 1 passes, as an
  // unknown antecedent does, and an address with an unknown bit fails,
  // because its a ^ a is then not all zero.
  assert property (@(posedge clk)
      ren !== 1'b1 || ((raddr ^ raddr) === '0 && (32'(raddr) < WORDS)));
  assert property (@(posedge clk)
      wen !== 1'b1 || ((waddr ^ waddr) === '0 && (32'(waddr) < WORDS)));
`endif

endmodule
