// Two-flop reset synchronizer, asserted asynchronously, released on clk_i.
module hk_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  `include "hk_assert.svh"

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The first check is never disabled, because it watches the reset itself.
  `HK_ASSERT_CLK(HeldAfterReset, clk_i, 1'b1, !rst_ni |=> !rst_no ##1 !rst_no)
  `HK_ASSERT(ReleaseAfterTwoEdges, $rose(rst_no) |-> $past(rst_ni) && $past(rst_ni, 2))

endmodule
