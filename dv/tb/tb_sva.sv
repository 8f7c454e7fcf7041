module tb_sva
  import xrt_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     ray_valid,
    input logic     ray_ready,
    input ray_req_t ray,
    input logic     resume_valid,
    input logic     resume_ready,
    input resume_t  resume,
    input logic     resp_valid,
    input logic     resp_ready,
    input resp_t    resp,
    input axi_req_t axi_req,
    input axi_rsp_t axi_rsp,
    input apb_req_t apb_req,
    input apb_rsp_t apb_rsp,
    input logic     irq
);

  // RESET

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !ray_ready && !resume_ready && !resp_valid && !axi_req.ar_valid && !axi_req.aw_valid &&
      !axi_req.w_valid && !axi_req.r_ready && !axi_req.b_ready && !apb_rsp.pready)
  else $error("a valid or ready output is high in reset");

  a_r_b_ready :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> axi_req.r_ready && axi_req.b_ready)
  else $error("RREADY or BREADY low out of reset");

  // HANDSHAKES

  a_resp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid && !resp_ready |=> resp_valid && $stable(resp))
  else $error("response changed before it was accepted");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.ar_valid && !axi_rsp.ar_ready |=> axi_req.ar_valid && $stable(axi_req.ar))
  else $error("AR changed before it was accepted");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.aw_valid && !axi_rsp.aw_ready |=> axi_req.aw_valid && $stable(axi_req.aw))
  else $error("AW changed before it was accepted");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.w_valid && !axi_rsp.w_ready |=> axi_req.w_valid && $stable(axi_req.w))
  else $error("W changed before it was accepted");

  // AXI TRANSFER ATTRIBUTES

  a_ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.ar_valid |-> axi_req.ar.size == 3'd5 && axi_req.ar.burst == AXI_BURST_INCR &&
      axi_req.ar.cache == 4'b0011 && axi_req.ar.prot == 3'b000 &&
      (axi_req.ar.id == AXI_ID_FILL ? axi_req.ar.len == 8'd0 && axi_req.ar.addr[4:0] == 5'd0 :
       axi_req.ar.id < 8'd128 && (axi_req.ar.len == 8'd3 && axi_req.ar.addr[6:0] == 7'd0 ||
       axi_req.ar.len == 8'd1 && axi_req.ar.addr[5:0] == 6'd0)))
  else $error("AR with wrong attributes");

  a_aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.aw_valid |-> axi_req.aw.id == AXI_ID_SPILL && axi_req.aw.len == 8'd0 &&
      axi_req.aw.size == 3'd5 && axi_req.aw.burst == AXI_BURST_INCR &&
      axi_req.aw.cache == 4'b0011 && axi_req.aw.prot == 3'b000 && axi_req.aw.addr[4:0] == 5'd0)
  else $error("AW with wrong attributes");

  a_w_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.w_valid |-> &axi_req.w.strb && axi_req.w.last)
  else $error("W beat without full strobes or WLAST");

  // WINDOW AND SPILL AREA

  // Register copies follow the APB writes that complete without PSLVERR
  logic [ADDR_W-1:0] window_base;
  logic [ADDR_W-1:0] window_limit;
  logic [ADDR_W-1:0] spill_base;
  logic              apb_write;
  logic [31:0]       apb_data;

  assign apb_write = apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready &&
      !apb_rsp.pslverr;

  always_comb begin
    case (apb_req.paddr)
      12'h010: apb_data = window_base[31:0];
      12'h014: apb_data = 32'(window_base[47:32]);
      12'h018: apb_data = window_limit[31:0];
      12'h01C: apb_data = 32'(window_limit[47:32]);
      12'h020: apb_data = spill_base[31:0];
      12'h024: apb_data = 32'(spill_base[47:32]);
      default: apb_data = '0;
    endcase
    for (int b = 0; b < 4; b++) if (apb_req.pstrb[b]) apb_data[8*b+:8] = apb_req.pwdata[8*b+:8];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_base  <= '0;
      window_limit <= '0;
      spill_base   <= '0;
    end else if (apb_write) begin
      case (apb_req.paddr)
        12'h010: window_base[31:0] <= apb_data & 32'hFFFF_FF80;
        12'h014: window_base[47:32] <= apb_data[15:0];
        12'h018: window_limit[31:0] <= apb_data & 32'hFFFF_FF80;
        12'h01C: window_limit[47:32] <= apb_data[15:0];
        12'h020: spill_base[31:0] <= apb_data & 32'hFFFF_FC00;
        12'h024: spill_base[47:32] <= apb_data[15:0];
        default: ;
      endcase
    end
  end

  a_ar_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.ar_valid |-> axi_req.ar.addr >= window_base &&
      49'(axi_req.ar.addr) + 49'({axi_req.ar.len, 5'd0}) + 49'd32 <= 49'(window_limit))
  else $error("read outside the window");

  a_fill_in_spill_area :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.ar_valid && axi_req.ar.id == AXI_ID_FILL |-> axi_req.ar.addr >= spill_base &&
      49'(axi_req.ar.addr) + 49'd32 <= 49'(spill_base) + 49'(256 * 1024))
  else $error("fill read outside the spill area");

  a_spill_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_req.aw_valid |-> axi_req.aw.addr >= window_base && axi_req.aw.addr >= spill_base &&
      49'(axi_req.aw.addr) + 49'd32 <= 49'(window_limit) &&
      49'(axi_req.aw.addr) + 49'd32 <= 49'(spill_base) + 49'(256 * 1024))
  else $error("spill write outside the window or the spill area");

  // RESPONSES

  a_resp_known :
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> !$isunknown(resp))
  else $error("response payload unknown");

  a_candidate_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid && resp.kind == RESP_CANDIDATE |-> resp.hit && resp.status == ST_HIT)
  else $error("candidate without hit or with a status");

  a_final_no_hit_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid && resp.kind == RESP_FINAL && resp.status != ST_HIT |->
      !resp.hit && resp.fields == '0)
  else $error("final response without HIT carries hit fields");

  a_intake_handle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid && resp.kind == RESP_FINAL &&
      resp.status inside {[ST_BAD_ORIGIN:ST_MASK_ZERO], ST_BAD_TIME} |-> resp.handle == '0)
  else $error("ray retired at intake with a nonzero handle");

  // APB

  a_apb_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_req.psel && apb_req.penable |-> apb_rsp.pready)
  else $error("APB access phase with PREADY low");

  a_apb_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown({ray_ready, resume_ready, resp_valid, axi_req.ar_valid, axi_req.aw_valid,
                   axi_req.w_valid, apb_rsp.pready, irq}))
  else $error("control output unknown");

endmodule

bind xrt_top tb_sva u_tb_sva (.*);
