// AXI4 master for node reads, stack fills and stack spills.
module xrt_mem_port
  import xrt_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT,
    parameter type axi_req_t = xrt_pkg::axi_req_t,
    parameter type axi_rsp_t = xrt_pkg::axi_rsp_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  addr_t                   window_base,
    input  logic       [  LINE_W:0] window_lines,
    input  addr_t                   spill_base,
    // node reads
    input  logic                    node_ar_valid,
    output logic                    node_ar_ready,
    input  logic       [MSHR_W-1:0] node_ar_id,
    input  line_t                   node_ar_line,
    input  logic                    node_ar_record,  // one 64-byte instance record half
    input  logic                    node_ar_half,
    output logic                    node_r_valid,
    output logic       [MSHR_W-1:0] node_r_id,
    output beat_data_t              node_r_data,
    output logic                    node_r_error,
    output logic                    node_r_last,
    // stack fills
    input  logic                    fill_ar_valid,
    output logic                    fill_ar_ready,
    input  slot_t                   fill_ar_slot,
    input  logic       [       4:0] fill_ar_block,
    output logic                    fill_r_valid,
    output beat_data_t              fill_r_data,
    output logic                    fill_r_error,
    // stack spills
    input  logic                    spill_valid,
    output logic                    spill_ready,
    input  slot_t                   spill_slot,
    input  logic       [       4:0] spill_block,
    input  beat_data_t              spill_data,
    output logic                    spill_b_valid,
    output logic                    spill_b_error,
    output logic                    outstanding,
    // AXI4
    output axi_req_t                axi_req,
    input  axi_rsp_t                axi_rsp
);

  localparam int NodeIds = 1 << MSHR_W;
  localparam int CountW = SLOT_W + 3;
  localparam logic [7:0] NodeLen = 8'(BEATS_PER_LINE - 1);
  localparam logic [7:0] RecordLen = 8'(BEATS_PER_LINE / 2 - 1);
  localparam logic [2:0] BeatSize = 3'd5;
  localparam logic [3:0] AxCache = 4'b0011;

  // Ports accept from the first edge after reset, not during it.
  logic live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // NODE ADDRESS STAGE

  logic node_stage_valid;
  axi_ax_t node_stage;
  logic node_take;

  assign node_ar_ready = live && (!node_stage_valid || node_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) node_stage_valid <= 1'b0;
    else if (node_ar_ready) node_stage_valid <= node_ar_valid;
  end

  always_ff @(posedge clk) begin
    if (node_ar_ready && node_ar_valid) begin
      node_stage.id    <= {1'b0, node_ar_id};
      node_stage.addr  <= window_base + {11'b0, node_ar_line, node_ar_record && node_ar_half, 6'b0};
      node_stage.len   <= node_ar_record ? RecordLen : NodeLen;
      node_stage.size  <= BeatSize;
      node_stage.burst <= AXI_BURST_INCR;
      node_stage.cache <= AxCache;
      node_stage.prot  <= 3'b000;
    end
  end

  // FILL ADDRESS STAGE

  logic fill_stage_valid;
  axi_ax_t fill_stage;
  logic fill_take;

  assign fill_ar_ready = live && (!fill_stage_valid || fill_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_stage_valid <= 1'b0;
    else if (fill_ar_ready) fill_stage_valid <= fill_ar_valid;
  end

  always_ff @(posedge clk) begin
    if (fill_ar_ready && fill_ar_valid) begin
      fill_stage.id    <= AXI_ID_FILL;
      fill_stage.addr  <= spill_base + {30'b0, fill_ar_slot, fill_ar_block, 5'b0};
      fill_stage.len   <= 8'd0;
      fill_stage.size  <= BeatSize;
      fill_stage.burst <= AXI_BURST_INCR;
      fill_stage.cache <= AxCache;
      fill_stage.prot  <= 3'b000;
    end
  end

  // AR ARBITRATION

  logic ar_valid;
  axi_ax_t ar;
  logic ar_load;
  logic fill_last;  // the last grant went to a fill
  logic grant_fill;

  assign ar_load = !ar_valid || axi_rsp.ar_ready;
  assign grant_fill = fill_stage_valid && (!node_stage_valid || !fill_last);
  assign node_take = ar_load && node_stage_valid && !grant_fill;
  assign fill_take = ar_load && grant_fill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid  <= 1'b0;
      fill_last <= 1'b0;
    end else if (ar_load) begin
      ar_valid <= node_stage_valid || fill_stage_valid;
      if (node_stage_valid || fill_stage_valid) fill_last <= grant_fill;
    end
  end

  always_ff @(posedge clk) begin
    if (node_take) ar <= node_stage;
    else if (fill_take) ar <= fill_stage;
  end

  // SPILL STAGE

  // AW and W leave the stage separately, each as soon as its own channel
  // register is free, so neither channel waits for the other's ready.
  logic aw_pending;
  logic w_pending;
  axi_ax_t spill_aw;
  beat_data_t spill_w;
  logic aw_valid;
  axi_ax_t aw;
  logic w_valid;
  beat_data_t w_data;
  logic aw_load;
  logic w_load;
  logic aw_move;
  logic w_move;

  assign aw_load = !aw_valid || axi_rsp.aw_ready;
  assign w_load = !w_valid || axi_rsp.w_ready;
  assign aw_move = aw_pending && aw_load;
  assign w_move = w_pending && w_load;
  assign spill_ready = live && (!aw_pending || aw_move) && (!w_pending || w_move);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending <= 1'b0;
      w_pending  <= 1'b0;
    end else if (spill_ready && spill_valid) begin
      aw_pending <= 1'b1;
      w_pending  <= 1'b1;
    end else begin
      if (aw_move) aw_pending <= 1'b0;
      if (w_move) w_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (spill_ready && spill_valid) begin
      spill_aw.id    <= AXI_ID_SPILL;
      spill_aw.addr  <= spill_base + {30'b0, spill_slot, spill_block, 5'b0};
      spill_aw.len   <= 8'd0;
      spill_aw.size  <= BeatSize;
      spill_aw.burst <= AXI_BURST_INCR;
      spill_aw.cache <= AxCache;
      spill_aw.prot  <= 3'b000;
      spill_w        <= spill_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      w_valid  <= 1'b0;
    end else begin
      if (aw_load) aw_valid <= aw_move;
      if (w_load) w_valid <= w_move;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_move) aw <= spill_aw;
    if (w_move) w_data <= spill_w;
  end

  // AXI REQUEST

  always_comb begin
    axi_req          = '0;
    axi_req.ar_valid = ar_valid;
    axi_req.ar       = ar;
    axi_req.aw_valid = aw_valid;
    axi_req.aw       = aw;
    axi_req.w_valid  = w_valid;
    axi_req.w.data   = w_data;
    axi_req.w.strb   = '1;
    axi_req.w.last   = 1'b1;
    axi_req.r_ready  = live;
    axi_req.b_ready  = live;
  end

  // RESPONSE ROUTING

  logic r_fire;
  logic r_fill;
  logic b_fire;

  assign r_fire = axi_rsp.r_valid && live;
  assign r_fill = axi_rsp.r.id[AXI_ID_W-1];
  assign b_fire = axi_rsp.b_valid && live;

  assign node_r_valid = r_fire && !r_fill;
  assign node_r_id = axi_rsp.r.id[MSHR_W-1:0];
  assign node_r_data = axi_rsp.r.data;
  assign node_r_error = axi_rsp.r.resp != AXI_RESP_OKAY;
  assign node_r_last = axi_rsp.r.last;

  assign fill_r_valid = r_fire && r_fill;
  assign fill_r_data = axi_rsp.r.data;
  assign fill_r_error = axi_rsp.r.resp != AXI_RESP_OKAY;

  assign spill_b_valid = b_fire;
  assign spill_b_error = axi_rsp.b.resp != AXI_RESP_OKAY;

  // OUTSTANDING COUNT

  logic [CountW-1:0] reads_open;
  logic [CountW-1:0] writes_open;
  logic [1:0] read_in;  // a node read and a fill can be accepted in one cycle
  logic read_done;
  logic write_in;

  assign read_in   = 2'(node_ar_valid && node_ar_ready) + 2'(fill_ar_valid && fill_ar_ready);
  assign read_done = r_fire && axi_rsp.r.last;
  assign write_in  = spill_valid && spill_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      reads_open  <= reads_open + CountW'(read_in) - CountW'(read_done);
      writes_open <= writes_open + CountW'(write_in) - CountW'(b_fire);
    end
  end

  assign outstanding = (reads_open != '0) || (writes_open != '0);

  // Only the data path of the fetch unit reads the ID and the upper window
  // bound, so the configuration is otherwise unused here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{axi_rsp.b.id, window_lines, CFG.num_slots};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample rst_n in their disable condition, which is harmless.
  /* verilator lint_off SYNCASYNCNET */

  logic [NodeIds-1:0] node_open;
  logic [ CountW-1:0] fill_open;
  logic [ CountW-1:0] aw_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_open <= '0;
      fill_open <= '0;
      aw_open   <= '0;
    end else begin
      if (axi_req.ar_valid && axi_rsp.ar_ready && !axi_req.ar.id[AXI_ID_W-1])
        node_open[axi_req.ar.id[MSHR_W-1:0]] <= 1'b1;
      if (node_r_valid && node_r_last) node_open[node_r_id] <= 1'b0;
      fill_open <= fill_open
          + CountW'(axi_req.ar_valid && axi_rsp.ar_ready && axi_req.ar.id[AXI_ID_W-1])
          - CountW'(fill_r_valid);
      aw_open <= aw_open + CountW'(axi_req.aw_valid && axi_rsp.aw_ready) - CountW'(b_fire);
    end
  end

  function automatic logic in_window(addr_t addr, logic [7:0] len);
    logic [ADDR_W+1:0] first;
    logic [ADDR_W+1:0] last;
    logic [ADDR_W+1:0] limit;
    first = {2'b0, addr};
    last  = first + ((ADDR_W + 2)'(len) + 1) * BEAT_BITS / 8;
    limit = {2'b0, window_base} + {12'b0, window_lines, 7'b0};
    return (first >= {2'b0, window_base}) && (last <= limit);
  endfunction

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.ar_valid && !axi_rsp.ar_ready |=> axi_req.ar_valid && $stable(
      axi_req.ar
  ));
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.aw_valid && !axi_rsp.aw_ready |=> axi_req.aw_valid && $stable(
      axi_req.aw
  ));
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.w_valid && !axi_rsp.w_ready |=> axi_req.w_valid && $stable(
      axi_req.w
  ));
  ar_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) axi_req.ar_valid |-> in_window(
      axi_req.ar.addr, axi_req.ar.len
  ));
  aw_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) axi_req.aw_valid |-> in_window(
      axi_req.aw.addr, axi_req.aw.len
  ));
  node_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_req.ar_valid && !axi_req.ar.id[AXI_ID_W-1] |-> !node_open[axi_req.ar.id[MSHR_W-1:0]]);
  node_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) node_r_valid |-> node_open[node_r_id]);
  fill_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) fill_r_valid |-> fill_open != '0);
  fill_r_single :
  assert property (@(posedge clk) disable iff (!rst_n) fill_r_valid |-> axi_rsp.r.last);
  b_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_fire |-> aw_open != '0 && axi_rsp.b.id == AXI_ID_SPILL);
  ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> axi_req.r_ready
      && axi_req.b_ready)
  else $error("RREADY or BREADY low out of reset");
  counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(reads_open == '0 && read_done && (read_in == '0)) && !(writes_open == '0 && b_fire && !write_in));
`endif

endmodule
