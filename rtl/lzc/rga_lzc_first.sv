// Lowest set bit of a vector, as a balanced tree
module rga_lzc_first #(
    parameter int unsigned WIDTH = 257,
    localparam int unsigned INDEX_WIDTH = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [      WIDTH-1:0] first_bits,
    output logic                   first_found,
    output logic [INDEX_WIDTH-1:0] first_index
);

  localparam int unsigned LEVELS = INDEX_WIDTH;
  localparam int unsigned LEAVES = 1 << LEVELS;

  logic [LEAVES-1:0] leaf_found;

  assign leaf_found = LEAVES'(first_bits);

  // Each level halves the node count and keeps the lower half on a tie
  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;

    logic [NODES-1:0] found;
    logic [NODES-1:0][level-1:0] index;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level == 1) begin : g_pair
        assign found[node] = leaf_found[2*node] || leaf_found[2*node+1];
        assign index[node] = !leaf_found[2*node];
      end else begin : g_join
        assign found[node] = g_level[level-1].found[2*node] || g_level[level-1].found[2*node+1];
        assign index[node] = g_level[level-1].found[2*node]
            ? {1'b0, g_level[level-1].index[2*node]} : {1'b1, g_level[level-1].index[2*node+1]};
      end
    end
  end

  assign first_found = g_level[LEVELS].found[0];
  assign first_index = g_level[LEVELS].index[0];

endmodule
