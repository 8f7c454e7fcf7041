// FIFO that stores its entries in a 1R1W RAM behind a two-entry flop output queue.
module xrt_fifo_ram #(
    parameter type T = logic,
    parameter int DEPTH = 16,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  T                   in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output T                   out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int BITS = $bits(T);
  localparam int POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int QUEUE_W = 2;  // counts 0 to 2 queue entries

  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic [COUNT_W-1:0] stored;  // words in the RAM not yet read
  logic reading;  // a RAM read was issued last cycle
  T queue_head;
  T queue_tail;
  logic [QUEUE_W-1:0] queue_count;

  logic push;
  logic pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [BITS-1:0] ram_rdata;
  logic [QUEUE_W-1:0] incoming;  // words entering the queue, RAM data first
  T first_data;
  logic [QUEUE_W-1:0] after_pop;
  logic [QUEUE_W-1:0] queue_count_next;
  logic [COUNT_W-1:0] count_next;

  function automatic logic [POINTER_W-1:0] advance(logic [POINTER_W-1:0] pointer);
    return (32'(pointer) == DEPTH - 1) ? '0 : pointer + POINTER_W'(1);
  endfunction

  // A push goes straight to the queue, behind a RAM word arriving in the same
  // cycle, while the RAM holds nothing older. A RAM read is issued only when
  // the queue can take its data, so the queue never runs dry while the RAM
  // holds words.
  always_comb begin
    push = in_valid && in_ready;
    pop = out_valid && out_ready;
    after_pop = queue_count - QUEUE_W'(pop);
    bypass = push && (stored == '0) && (after_pop + QUEUE_W'(reading) < QUEUE_W'(2));
    ram_write = push && !bypass;
    incoming = QUEUE_W'(reading) + QUEUE_W'(bypass);
    first_data = reading ? T'(ram_rdata) : in_data;
    queue_count_next = after_pop + incoming;
    ram_read = (stored != '0) && (queue_count_next <= QUEUE_W'(1));
    count_next = count + COUNT_W'(push) - COUNT_W'(pop);
  end

  xrt_ram_1r1w #(
      .WORDS(DEPTH),
      .BITS (BITS)
  ) u_ram (
      .clk  (clk),
      .ren  (ram_read),
      .raddr(read_pointer),
      .rdata(ram_rdata),
      .wen  (ram_write),
      .waddr(write_pointer),
      .wdata(in_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer <= '0;
      stored <= '0;
      reading <= 1'b0;
      queue_count <= '0;
      count <= '0;
      in_ready <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      if (ram_write) begin
        write_pointer <= advance(write_pointer);
      end
      if (ram_read) begin
        read_pointer <= advance(read_pointer);
      end
      stored <= stored + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      reading <= ram_read;
      queue_count <= queue_count_next;
      count <= count_next;
      in_ready <= count_next != COUNT_W'(DEPTH);
      out_valid <= queue_count_next != '0;
    end
  end

  // OUTPUT QUEUE
  always_ff @(posedge clk) begin
    if (pop) begin
      queue_head <= queue_tail;
    end
    if (incoming != '0 && after_pop == '0) begin
      queue_head <= first_data;
    end
    if (incoming != '0 && after_pop == QUEUE_W'(1)) begin
      queue_tail <= first_data;
    end
    if (incoming == QUEUE_W'(2)) begin
      queue_tail <= in_data;
    end
  end

  assign out_data = queue_head;

`ifndef SYNTHESIS
  // ASSERTIONS
  // disable iff samples rst_n on the clock, which Verilator reports as a
  // synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(stored) + 32'(reading) + 32'(queue_count) == 32'(count));
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) + 32'(reading) <= 2);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (queue_count != '0));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> in_ready == (count != COUNT_W'(DEPTH)));
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
