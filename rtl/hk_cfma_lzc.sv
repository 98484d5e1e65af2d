// Leading-zero count as a balanced tree, for the lane normalization.
module hk_cfma_lzc #(
    parameter  int unsigned WIDTH  = 134,
    localparam int unsigned LEVELS = $clog2(WIDTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [ WIDTH-1:0] value_i,
    output logic [LEVELS-1:0] count_o,
    output logic              zero_o
);

  `include "hk_assert.svh"

  localparam int unsigned PADDED_W = 1 << LEVELS;

  // TREE
  // A node of level k covers 2^k bits and holds their leading-zero count in
  // k+1 bits, so a node of zeros counts exactly 2^k and sets its top bit.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = PADDED_W >> level;
    logic [NODES-1:0][level:0] count;

    if (level == 0) begin : g_leaf
      logic [PADDED_W-1:0] padded;
      assign padded = {value_i, {(PADDED_W - WIDTH) {1'b0}}};
      for (genvar node = 0; node < NODES; node++) begin : g_node
        assign count[node] = !padded[node];
      end
    end else begin : g_merge
      for (genvar node = 0; node < NODES; node++) begin : g_node
        logic [level-1:0] upper;
        logic [level-1:0] lower;
        assign upper = g_level[level-1].count[2*node+1];
        assign lower = g_level[level-1].count[2*node];
        if (level == 1) begin : g_pair
          assign count[node] = upper[0] ? {lower[0], !lower[0]} : 2'b00;
        end else begin : g_wide
          assign count[node] = upper[level-1] ?
              {lower[level-1], !lower[level-1], lower[level-2:0]} : {1'b0, upper};
        end
      end
    end
  end

  assign count_o = g_level[LEVELS].count[0][LEVELS-1:0];
  assign zero_o  = g_level[LEVELS].count[0][LEVELS];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // bit-scan reference count
  function automatic int unsigned leading_zeros(input logic [WIDTH-1:0] word);
    int unsigned zeros;
    zeros = WIDTH;
    for (int unsigned index = 0; index < WIDTH; index++) begin
      if (word[index]) begin
        zeros = WIDTH - 1 - index;
      end
    end
    return zeros;
  endfunction

  `HK_ASSERT(ZeroFlag, zero_o == (value_i == '0))
  `HK_ASSERT(CountInWidth, !zero_o |-> 32'(count_o) < WIDTH)
  `HK_ASSERT(CountMatchesScan, !zero_o |-> 32'(count_o) == leading_zeros(value_i))
`endif

endmodule
