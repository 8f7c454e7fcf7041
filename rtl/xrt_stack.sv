// Stack manager: the on-chip ring of child references of every ray.
module xrt_stack
  import xrt_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           op_valid,
    input  stack_op_t                      op,
    output logic                           rsp_valid,
    output stack_rsp_t                     rsp,
    output logic       [CFG.num_slots-1:0] slot_axi_busy,
    output logic                           err_valid,
    output err_event_t                     err
);

  localparam int SLOTS = CFG.num_slots;
  localparam int INDEX_W = $clog2(SLOTS);
  localparam int ENTRIES = CFG.ring_depth;
  localparam int POS_W = $clog2(ENTRIES);
  localparam int MAX_PUSH = 3;

  typedef child_ref_t [ENTRIES-1:0] row_t;

  // Spill and fill are not built yet, so no slot has AXI traffic and no
  // spill error can be reported.
  assign slot_axi_busy = '0;
  assign err_valid     = 1'b0;
  assign err           = '0;

  // READ
  row_t row_rd;
  logic read_valid;
  stack_op_t read_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= op_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_op <= op;
  end

  // MERGE AND WRITE BACK
  row_t row_wr;
  logic [POS_W-1:0] top;

  always_comb begin
    row_wr = row_rd;
    for (int k = 0; k < MAX_PUSH; k++) begin
      if (2'(k) < read_op.push_count) begin
        row_wr[read_op.depth[POS_W-1:0]+POS_W'(k)] = read_op.push[k];
      end
    end
    top = read_op.depth[POS_W-1:0] + POS_W'(read_op.push_count) - 1'b1;
  end

  xrt_ram_1r1w #(
      .WORDS(SLOTS),
      .BITS ($bits(row_t))
  ) u_ring (
      .clk  (clk),
      .ren  (op_valid),
      .raddr(op.slot[INDEX_W-1:0]),
      .rdata(row_rd),
      .wen  (read_valid && (read_op.push_count != '0)),
      .waddr(read_op.slot[INDEX_W-1:0]),
      .wdata(row_wr)
  );

  // RESPONSE
  // A pop is answered two cycles after its operation, one for the row read
  // and one for the merge. Traversal control relies on that latency.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= read_valid && read_op.pop;
    end
  end

  always_ff @(posedge clk) begin
    rsp.slot   <= read_op.slot;
    rsp.popped <= read_op.pop;
    rsp.entry  <= row_wr[top];
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // disable iff samples rst_n on the clock, which Verilator reports as a
  // synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (ENTRIES == (1 << POS_W))
    else $error("ring depth must be a power of two");
  end

  // A second operation of a slot would read the row before the first wrote it.
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && read_valid |-> op.slot != read_op.slot)
  else $error("two stack operations of slot %0d in flight", op.slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid |-> (32'(op.depth) + 32'(op.push_count)) <= ENTRIES)
  else $error("push beyond the ring of slot %0d", op.slot);

  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op.pop |-> (op.depth != '0) || (op.push_count != '0))
  else $error("pop of the empty stack of slot %0d", op.slot);

  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> (32'(op.slot) < SLOTS))
  else $error("stack operation for slot %0d out of range", op.slot);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
