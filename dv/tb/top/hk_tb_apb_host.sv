module hk_tb_apb_host
  import hk_pkg::*;
(
    input  logic                     clk_i,
    output logic                     psel_o,
    output logic                     penable_o,
    output logic                     pwrite_o,
    output logic [HK_APB_ADDR_W-1:0] paddr_o,
    output logic [             31:0] pwdata_o,
    output logic [              3:0] pstrb_o,
    output logic [              2:0] pprot_o,
    input  logic [             31:0] prdata_i,
    input  logic                     pready_i,
    input  logic                     pslverr_i
);

  int unsigned     wait_limit = 10000;  // access-phase cycles before a transfer is called hung
  longint unsigned transfers = 0;
  int unsigned     hung = 0;
  int unsigned     failures = 0;
  bit              busy = 1'b0;  // one transfer at a time for every process of the test

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // One transfer. The host drives on falling edges and reads the block's
  // outputs at rising edges, as they were before the edge. A transfer that
  // starts when another ends follows it without an idle cycle. Verilator
  // 5.052 can drop one of two nonblocking assignments to a signal in the
  // same time step from a timed task, so the bus is driven with blocking
  // assignments at the falling edge instead.
  task automatic transfer(input logic write, input logic [HK_APB_ADDR_W-1:0] addr,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          output logic [31:0] rdata, output logic error, output int unsigned waits,
                          input logic [2:0] prot = 3'h0);
    while (busy) @(posedge clk_i);
    busy = 1'b1;
    @(negedge clk_i);
    psel_o = 1'b1;
    penable_o = 1'b0;
    pwrite_o = write;
    paddr_o = addr;
    pwdata_o = write ? wdata : 32'h0;
    pstrb_o = write ? strb : 4'h0;
    pprot_o = prot;
    @(negedge clk_i);
    penable_o = 1'b1;
    waits = 0;
    forever begin
      @(posedge clk_i);
      if (pready_i) break;
      waits++;
      if (waits >= wait_limit) begin
        hung++;
        failures++;
        $display("ERROR apb: transfer to %h hung for %0d cycles", addr, waits);
        break;
      end
    end
    rdata = prdata_i;
    error = pslverr_i;
    transfers++;
    if ((write || error) && prdata_i != 32'h0) begin
      failures++;
      $display("ERROR apb: PRDATA %h with PWRITE %0d and PSLVERR %0d at %h, expected zero",
               prdata_i, write, error, addr);
    end
    busy = 1'b0;
  endtask

  // The bus goes idle at the falling edge after a transfer unless the next
  // one has already claimed it.
  always @(negedge clk_i) begin
    if (!busy) begin
      psel_o = 1'b0;
      penable_o = 1'b0;
    end
  end

  task automatic write(input logic [HK_APB_ADDR_W-1:0] addr, input logic [31:0] data,
                       output logic error, output int unsigned waits);
    logic [31:0] unused_rdata;
    transfer(1'b1, addr, data, 4'hf, unused_rdata, error, waits);
  endtask

  task automatic read(input logic [HK_APB_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic error, output int unsigned waits);
    transfer(1'b0, addr, 32'h0, 4'h0, data, error, waits);
  endtask

endmodule
