// One-port RAM wrapper with one cycle of read latency.
module hk_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  `include "hk_assert.svh"

  // layout flow macros only
`ifdef HK_SYNTH_MACROS
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef HK_SYNTH_MACROS
    if (WIDTH == 32 && DEPTH == 256) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end else begin : g_unsupported
      $error("hk_ram_1p: no macro for %0dx%0d", DEPTH, WIDTH);
    end
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    // READ DATA AFTER A WRITE
    // The flops keep the last word read, but the macro's read data is not
    // defined after a write. Simulation inverts the held word until the next
    // read instead of driving X, because Verilator turns an X into a fixed
    // random value that can match the held word, and the inverse differs
    // from it in every bit in any simulator.
`ifdef HK_FORMAL
    assign rdata_o = rdata_q;
`elsif SYNTHESIS
    assign rdata_o = rdata_q;
`else
    logic written_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        written_q <= we_i;
      end
    end

    assign rdata_o = rdata_q ^ {WIDTH{written_q}};
`endif
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(AddressInRange, en_i |-> 32'(addr_i) < DEPTH)

endmodule
