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
