// One-port RAM wrapper with one cycle of read latency.
module hk_ram_1p #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 256,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             en_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

`ifdef HK_SYNTH_MACROS
  if (WIDTH * DEPTH > 4096) begin : g_macro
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
  end else begin : g_flops
`else
  begin : g_flops
`endif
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

    assign rdata_o = rdata_q;
  end

endmodule
