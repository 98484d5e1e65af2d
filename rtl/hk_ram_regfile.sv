// Flop register file with one registered read port and one write port.
module hk_ram_regfile #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             re_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o,
    input  logic             we_i,
    input  logic [   AW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i
);

  `include "hk_assert.svh"

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  // Packed words keep synthesis from inferring a memory. The Cholesky port of
  // hk_cov relies on the old word from a read of the word being written and on
  // rdata_o holding until the next read, so a macro here must keep both.
  logic [DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [WIDTH-1:0]            rdata_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (we_i && waddr_i == AW'(index)) begin
        mem_q[index] <= wdata_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(ReadInRange, re_i |-> 32'(raddr_i) < DEPTH)
  `HK_ASSERT(WriteInRange, we_i |-> 32'(waddr_i) < DEPTH)

endmodule
