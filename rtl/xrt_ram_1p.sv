// Single-port RAM, flops up to 4096 bits and fakeram7 macro tiles above.
module xrt_ram_1p #(
    parameter  int WORDS  = 64,
    parameter  int BITS   = 32,
    localparam int ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [  BITS-1:0] wdata,
    output logic [  BITS-1:0] rdata
);

  localparam int FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = WORDS * BITS > FLOP_LIMIT;

  // Read data appears the cycle after en && !we and holds until the next
  // read. A single port cannot read and write in the same cycle.
  if (!USE_MACRO) begin : g_flops
    logic [BITS-1:0] memory[WORDS];

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= memory[addr];
      end
    end
  end else begin : g_macros
    // deep arrays take 256-word tiles, the rest 64-word tiles
    localparam int TILE_WORDS = (WORDS > 128) ? 256 : 64;
    localparam int TILE_ADDR_W = $clog2(TILE_WORDS);
    localparam int TILE_BITS = 256;
    localparam int COLUMNS = (BITS + TILE_BITS - 1) / TILE_BITS;
    localparam int ROWS = (WORDS + TILE_WORDS - 1) / TILE_WORDS;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_BITS = COLUMNS * TILE_BITS;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] read_row;
    logic [PAD_BITS-1:0] padded_wdata;
    logic [PAD_BITS-1:0] row_rdata[ROWS];

    always_comb begin
      tile_addr = TILE_ADDR_W'(addr);
      row = (ROWS > 1) ? ROW_W'(addr >> TILE_ADDR_W) : '0;
      padded_wdata = PAD_BITS'(wdata);
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (TILE_WORDS == 256) begin : g_deep
          fakeram7_256x256 u_tile (
              .clk(clk),
              .ce_in(en && (row == ROW_W'(r))),
              .we_in(we),
              .addr_in(tile_addr),
              .wd_in(padded_wdata[c*TILE_BITS+:TILE_BITS]),
              .rd_out(row_rdata[r][c*TILE_BITS+:TILE_BITS])
          );
        end else begin : g_shallow
          fakeram7_64x256 u_tile (
              .clk(clk),
              .ce_in(en && (row == ROW_W'(r))),
              .we_in(we),
              .addr_in(tile_addr),
              .wd_in(padded_wdata[c*TILE_BITS+:TILE_BITS]),
              .rd_out(row_rdata[r][c*TILE_BITS+:TILE_BITS])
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
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}) && (32'(addr) < WORDS));
`endif

endmodule
