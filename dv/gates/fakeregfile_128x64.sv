// Simulation model of the ASAP7 fakeregfile_128x64 one-read one-write macro.
`timescale 1ps / 1ps
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned WORDS = 128;
  localparam int unsigned CLOCK_TO_OUT = 218;  // rdata_out after rclk, Liberty cell_rise

  // Both start unknown, as after power-up.
  logic [63:0] memory[WORDS];
  logic [63:0] read_word;

  // INPUTS BEFORE THE EDGE
  // Each port's inputs pass a latch that is open while its clock is low, so
  // the edge uses the values from before it in whatever order the zero-delay
  // cells update. The read side also keeps wclk, to see a write edge that
  // falls on its own edge.
  logic        ren_low;
  logic [ 6:0] raddr_low;
  logic        wclk_low;
  logic        wen_low;
  logic [ 6:0] waddr_low;
  logic [63:0] wdata_low;
  logic [63:0] wmask_low;

  always @* begin
    if (rclk !== 1'b1) begin
      ren_low   = ren_in;
      raddr_low = raddr_in;
      wclk_low  = wclk;
    end
  end

  always @* begin
    if (wclk !== 1'b1) begin
      wen_low   = wen_in;
      waddr_low = waddr_in;
      wdata_low = wdata_in;
      wmask_low = wmask_in;
    end
  end

  // WRITE PORT
  // Masked bits only. An enable or address that is not known spoils the
  // bits it may reach. Words change in the nonblocking region, so a read on
  // the same edge sees them as they were.
  always @(posedge wclk) begin
    if (wen_low !== 1'b0) begin
      if (^waddr_low === 1'bx) begin
        for (int unsigned word = 0; word < WORDS; word++) begin
          memory[word] <= memory[word] ^ (wmask_low & 64'bx);
        end
      end else if (wen_low === 1'b1) begin
        memory[waddr_low] <= (memory[waddr_low] & ~wmask_low) | (wdata_low & wmask_low);
      end else begin
        memory[waddr_low] <= memory[waddr_low] ^ (wmask_low & 64'bx);
      end
    end
  end

  // READ PORT
  // The Liberty view does not order a read and a write of one word on the
  // same edge, so the bits that the write may change come out unknown.
  always @(posedge rclk) begin
    if (ren_low !== 1'b0) begin
      if (ren_low === 1'b1 && ^raddr_low !== 1'bx) read_word = memory[raddr_low];
      else read_word = 'x;
      if (wclk === 1'b1 && wclk_low === 1'b0 && wen_low !== 1'b0 &&
          (^waddr_low === 1'bx || ^raddr_low === 1'bx || waddr_low == raddr_low)) begin
        read_word = read_word ^ (wmask_low & 64'bx);
      end
      rdata_out <= #CLOCK_TO_OUT read_word;
    end
  end

endmodule
