// Resolves the two triangles of a line in order against the ray's hit state.
module xrt_tri_combine
  import xrt_pkg::*;
  import xrt_fp_pkg::*;
  import xrt_tri_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  line_side_t        line,
    input  tri_result_t [1:0] result,
    output logic              out_valid,
    output tri_out_t          out_data
);

  if (COMBINE_LAT != 2) begin : g_bad_latency
    $error("xrt_tri_combine has two stages, COMBINE_LAT is %0d", COMBINE_LAT);
  end

  // COMPARE

  logic [1:0] compare_valid;
  logic [1:0] eligible;
  logic [1:0] opaque;
  logic [1:0] above_tmin;  // tmin <= t
  logic [1:0] below_best;  // t < t_best
  logic [1:0] within_best;  // t <= t_best
  logic second_below_first;  // t1 < t0
  tri_hit_t [1:0] hit;
  slot_t compare_slot;
  logic compare_has_hit;
  logic compare_terminate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid <= '0;
    end else begin
      compare_valid <= {compare_valid[0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      logic front;
      logic facing_cull;
      front = result[i].det_positive ^ line.flip;
      facing_cull = front ? line.cull_front : line.cull_back;
      eligible[i] <= result[i].side.live && result[i].pass && !facing_cull;
      opaque[i] <= result[i].side.opaque;
      above_tmin[i] <= fp_le(line.tmin, result[i].t);
      below_best[i] <= fp_lt(result[i].t, line.t_best);
      within_best[i] <= fp_le(result[i].t, line.t_best);
      hit[i] <= '{
          t: result[i].t,
          u: result[i].u,
          v: result[i].v,
          prim_id: result[i].side.prim_id,
          front_face: front
      };
    end
    second_below_first <= fp_lt(result[1].t, result[0].t);
    compare_slot <= line.slot;
    compare_has_hit <= line.has_hit;
    compare_terminate <= line.terminate;
  end

  // RESOLVE

  logic first_hit;
  logic first_commit;
  logic first_cand;
  logic first_stops;
  logic second_hit;
  logic second_commit;
  logic second_cand;

  always_comb begin
    first_hit = eligible[0] && above_tmin[0] &&
        (below_best[0] || (!compare_has_hit && within_best[0]));
    first_commit = first_hit && opaque[0];
    first_cand = first_hit && !opaque[0];
    first_stops = first_cand || (first_commit && compare_terminate);

    // After a commit of triangle 0 the ray has a hit at t0.
    if (first_stops) begin
      second_hit = 1'b0;
    end else if (first_commit) begin
      second_hit = eligible[1] && above_tmin[1] && second_below_first;
    end else begin
      second_hit = eligible[1] && above_tmin[1] &&
          (below_best[1] || (!compare_has_hit && within_best[1]));
    end
    second_commit = second_hit && opaque[1];
    second_cand   = second_hit && !opaque[1];
  end

  always_ff @(posedge clk) begin
    out_data.slot <= compare_slot;
    out_data.commit <= first_commit || second_commit;
    out_data.commit_hit <= second_commit ? hit[1] : hit[0];
    out_data.terminate <= compare_terminate && (first_commit || second_commit);
    out_data.cand <= first_cand || second_cand;
    out_data.cand_index <= !first_cand;
    out_data.cand_hit <= first_cand ? hit[0] : hit[1];
  end

  assign out_valid = compare_valid[1];

`ifndef SYNTHESIS
  // ASSERTIONS
  // The disable condition reads rst_n as data, which is harmless in checks.
  /* verilator lint_off SYNCASYNCNET */
  logic commit_nan;
  logic cand_nan;
  assign commit_nan = fp_is_nan(out_data.commit_hit.t);
  assign cand_nan   = fp_is_nan(out_data.cand_hit.t);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_data.commit |-> !commit_nan);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_data.cand |-> !cand_nan);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
