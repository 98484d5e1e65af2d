// Record timing of hk_spec, for the proof and for simulation.
module fv_spec_check
  import hk_pkg::*;
#(
    // Assert the Cholesky side's burst rules. Off only where a testbench
    // drives the unit with a wider pattern than hk_chol produces.
    parameter bit CHECK_ENV = 1'b1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       den_valid_i,
    input logic      [HK_CHAIN_W-1:0] den_chain_i,
    input logic                       den_last_i,
    input chol_ctx_t                  den_ctx_i,
    input logic                       res_valid_i,
    input result_t                    res_i
);

  `include "hk_assert.svh"
  `include "fv_env.svh"

  localparam int unsigned TIME_W = 12;
  localparam int unsigned C = HK_CHAINS;

  // ---------------------------------------------------------------------------
  // DENOMINATOR BURSTS
  // ---------------------------------------------------------------------------
  logic                       active_q;
  logic      [HK_CHAIN_W-1:0] chain_q;
  logic                       started_q;
  logic      [    TIME_W-1:0] since_last_q;
  chol_ctx_t                  ctx_at_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      chain_q       <= '0;
      started_q     <= 1'b0;
      since_last_q  <= '0;
      ctx_at_last_q <= '0;
    end else begin
      if (den_valid_i) begin
        ctx_at_last_q <= den_ctx_i;
      end
      active_q <= den_valid_i && !den_last_i;
      chain_q  <= den_chain_i + 1'b1;
      if (den_last_i) begin
        started_q    <= 1'b1;
        since_last_q <= TIME_W'(1);
      end else if (since_last_q != '1) begin
        since_last_q <= since_last_q + 1'b1;
      end
    end
  end

  // Denominators come as the Cholesky proof shows them: C consecutive cycles
  // with chains in order, the last marked, at least one lane occupancy after
  // the previous last.
  if (CHECK_ENV) begin : g_env
    `FV_ENV(DenContiguous, !active_q || den_valid_i)
    `FV_ENV(DenChainOrder, !den_valid_i || den_chain_i == (active_q ? chain_q : '0))
    `FV_ENV(DenLastChain, den_last_i == (den_valid_i && den_chain_i == HK_CHAIN_W'(C - 1)))
    `FV_ENV(
        DenSpacing,
        !(den_valid_i && !active_q) || !started_q || since_last_q >= TIME_W'(HK_LANE_WORK - C + 1))
    `FV_ENV(DenContextStable, !active_q || den_ctx_i == ctx_at_last_q)
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  `HK_PROVE(RecordTiming, res_valid_i == (started_q && since_last_q == TIME_W'(HK_SPEC_CYCLES)))
  `HK_PROVE(
      RecordContext,
      !res_valid_i || (res_i.tag == ctx_at_last_q.req.tag && res_i.cell_idx == ctx_at_last_q.req.cell_idx && res_i.scale_exp == ctx_at_last_q.scale_exp))

endmodule
