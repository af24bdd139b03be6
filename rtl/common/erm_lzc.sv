// Leading-zero counter built as a binary tree, WIDTH for an all-zero input
module erm_lzc #(
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] in_bits,
    output logic [COUNT_W-1:0] out_count
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam int unsigned LEAVES = 1 << LEVELS;

  // input left-aligned in the leaves
  logic [LEAVES-1:0] leaf_bits;
  assign leaf_bits = LEAVES'(in_bits) << (LEAVES - WIDTH);

  // heap order, node n has children 2n (high half) and 2n+1
  logic [2*LEAVES-1:1] node_found;
  logic [2*LEAVES-1:1][LEVELS-1:0] node_count;

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    assign node_found[LEAVES+leaf] = leaf_bits[LEAVES-1-leaf];
    assign node_count[LEAVES+leaf] = '0;
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned FIRST = 1 << level;
    localparam int unsigned BIT = LEVELS - 1 - level;
    for (genvar node = FIRST; node < 2 * FIRST; node++) begin : g_node
      assign node_found[node] = node_found[2*node] || node_found[2*node+1];
      assign node_count[node] = node_found[2*node] ? node_count[2*node] :
          (node_count[2*node+1] | (LEVELS'(1) << BIT));
    end
  end

  assign out_count = node_found[1] ? COUNT_W'(node_count[1]) : COUNT_W'(WIDTH);

endmodule
