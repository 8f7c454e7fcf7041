// Node cache tags, valid bits and tree pseudo-LRU state, with the S1 lookup.
module xrt_fetch_tags
  import xrt_pkg::*;
#(
    parameter xrt_cfg_t CFG = XRT_CFG_DEFAULT,
    localparam int Ways = CFG.cache_ways,
    localparam int WayW = $clog2(Ways)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             invalidate,
    // S1 lookup
    input  line_t            lookup_line,
    output logic             lookup_hit,
    output logic  [WayW-1:0] lookup_way,
    input  logic             touch_valid,    // the lookup fired as a hit
    // S2 install
    input  line_t            install_line,
    input  logic             install_valid,
    output logic  [WayW-1:0] victim_way
);

  localparam int Sets = CFG.cache_sets;
  localparam int SetW = $clog2(Sets);
  localparam int TagW = LINE_W - SetW;
  localparam int TreeW = Ways - 1;

  typedef logic [TagW-1:0] cache_tag_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [TreeW-1:0] tree_t;

  // TREE PSEUDO-LRU
  // A node bit of 0 sends the victim search to the lower half.

  function automatic way_t tree_victim(tree_t tree);
    way_t way;
    int   node;
    way  = '0;
    node = 0;
    for (int level = 0; level < WayW; level++) begin
      way[WayW-1-level] = tree[node];
      node = 2 * node + 1 + int'(tree[node]);
    end
    return way;
  endfunction

  function automatic tree_t tree_touch(tree_t tree, way_t way);
    tree_t result;
    int node;
    result = tree;
    node   = 0;
    for (int level = 0; level < WayW; level++) begin
      result[node] = !way[WayW-1-level];
      node = 2 * node + 1 + int'(way[WayW-1-level]);
    end
    return result;
  endfunction

  // STATE

  cache_tag_t lookup_tags[Ways];  // tag of each way in the lookup set
  cache_tag_t install_tags[Ways];  // tag of each way in the install set
  logic [Ways-1:0] valid[Sets];
  tree_t tree[Sets];

  // VICTIM
  // An invalid way is taken first, then the pseudo-LRU way.

  set_t install_set;
  cache_tag_t install_tag;
  logic [Ways-1:0] install_valid_ways;

  assign install_set = install_line[SetW-1:0];
  assign install_tag = install_line[LINE_W-1:SetW];
  assign install_valid_ways = valid[install_set];

  always_comb begin
    victim_way = tree_victim(tree[install_set]);
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!install_valid_ways[w]) victim_way = way_t'(w);
    end
  end

  // LOOKUP

  set_t lookup_set;
  cache_tag_t lookup_tag;
  logic [Ways-1:0] match;

  assign lookup_set = lookup_line[SetW-1:0];
  assign lookup_tag = lookup_line[LINE_W-1:SetW];

  // The install lands at the end of this cycle: a hit on the way it replaces
  // is a miss, and a lookup of the installing line hits the new way.
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      match[w] = valid[lookup_set][w] && (lookup_tags[w] == lookup_tag);
    end
    if (install_valid && (install_set == lookup_set)) begin
      match[victim_way] = 1'b0;
      if (install_tag == lookup_tag) begin
        match = '0;
        match[victim_way] = 1'b1;
      end
    end
  end

  always_comb begin
    lookup_way = '0;
    for (int w = 0; w < Ways; w++) begin
      if (match[w]) lookup_way = lookup_way | way_t'(w);
    end
  end

  assign lookup_hit = |match;

  // UPDATE

  // One array per way keeps every array under the flop memory limit.
  for (genvar w = 0; w < Ways; w++) begin : g_way
    cache_tag_t tags[Sets];

    always_ff @(posedge clk) begin
      if (install_valid && victim_way == way_t'(w)) tags[install_set] <= install_tag;
    end

    assign lookup_tags[w]  = tags[lookup_set];
    assign install_tags[w] = tags[install_set];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Sets; s++) valid[s] <= '0;
    end else if (invalidate) begin
      for (int s = 0; s < Sets; s++) valid[s] <= '0;
    end else if (install_valid) begin
      valid[install_set][victim_way] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Sets; s++) tree[s] <= '0;
    end else begin
      for (int s = 0; s < Sets; s++) begin
        tree_t next;
        next = tree[s];
        if (install_valid && (install_set == set_t'(s))) next = tree_touch(next, victim_way);
        if (touch_valid && (lookup_set == set_t'(s))) next = tree_touch(next, lookup_way);
        tree[s] <= next;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // The checks sample rst_n in their disable condition, which is harmless.
  /* verilator lint_off SYNCASYNCNET */

  logic [Ways-1:0] raw_match;
  logic [Ways-1:0] install_match;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      raw_match[w] = valid[lookup_set][w] && (lookup_tags[w] == lookup_tag);
      install_match[w] = valid[install_set][w] && (install_tags[w] == install_tag);
    end
  end

  hit_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(raw_match));
  install_not_cached :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid |-> install_match == '0);
  touch_is_hit :
  assert property (@(posedge clk) disable iff (!rst_n) touch_valid |-> lookup_hit);
  ways_power_of_two :
  assert property (@(posedge clk) (1 << WayW) == Ways && Ways >= 2);
`endif

endmodule
