// Simulation model of the ASAP7 fakeram7_256x32 single-port macro.
`timescale 1ps / 1ps
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned CLOCK_TO_OUT = 218;  // rd_out after clk, Liberty cell_rise

  // Both start unknown, as after power-up.
  logic [31:0] memory[WORDS];
  logic [31:0] read_word;

  // INPUTS BEFORE THE EDGE
  // The inputs pass a latch that is open while clk is low, so the edge uses
  // the values from before it in whatever order the zero-delay cells update.
  logic        ce_low;
  logic        we_low;
  logic [ 7:0] addr_low;
  logic [31:0] wd_low;

  always @* begin
    if (clk !== 1'b1) begin
      ce_low   = ce_in;
      we_low   = we_in;
      addr_low = addr_in;
      wd_low   = wd_in;
    end
  end

  // ACCESS
  // An enable or address that is not known spoils every word it may reach.
  // The Liberty view does not say what rd_out shows after a write, so it
  // goes unknown.
  always @(posedge clk) begin
    if (ce_low !== 1'b0) begin
      if (we_low === 1'b0) begin
        read_word = (ce_low === 1'b1 && ^addr_low !== 1'bx) ? memory[addr_low] : 'x;
      end else begin
        if (^addr_low === 1'bx) begin
          for (int unsigned word = 0; word < WORDS; word++) memory[word] = 'x;
        end else if (ce_low === 1'b1 && we_low === 1'b1) begin
          memory[addr_low] = wd_low;
        end else begin
          memory[addr_low] = 'x;
        end
        read_word = 'x;
      end
      rd_out <= #CLOCK_TO_OUT read_word;
    end
  end

endmodule
