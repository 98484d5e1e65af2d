// Request queue between the APB push and the row fetch.
module hk_ctl_queue
  import hk_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_i,
    input  req_desc_t                  push_desc_i,
    input  logic                       pop_i,
    output logic                       valid_o,
    output req_desc_t                  head_o,
    output logic      [HK_QUEUE_W-1:0] count_o
);

  `include "hk_assert.svh"

  localparam int unsigned PTR_W = $clog2(HK_QUEUE_DEPTH);
  localparam int unsigned DESC_W = $bits(req_desc_t);

  logic      [     PTR_W-1:0] wr_ptr_q;
  logic      [     PTR_W-1:0] rd_ptr_q;
  logic      [     PTR_W-1:0] rd_ptr_d;
  logic      [HK_QUEUE_W-1:0] count_q;
  logic                       bypass_q;
  req_desc_t                  bypass_desc_q;
  logic      [    DESC_W-1:0] ram_rdata;

  // ---------------------------------------------------------------------------
  // POINTERS
  // ---------------------------------------------------------------------------
  assign rd_ptr_d = pop_i ? rd_ptr_q + 1'b1 : rd_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      bypass_q <= 1'b0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      count_q  <= count_q + HK_QUEUE_W'(push_i) - HK_QUEUE_W'(pop_i);
      bypass_q <= push_i && (wr_ptr_q == rd_ptr_d);
    end
  end

  // The RAM's read of the head slot is not defined when the slot is written
  // in the same cycle, so the pushed descriptor is forwarded for that cycle.
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      bypass_desc_q <= push_desc_i;
    end
  end

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  hk_ram_1r1w #(
      .WIDTH(DESC_W),
      .DEPTH(HK_QUEUE_DEPTH),
      .READ_WHILE_WRITE(1'b1)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (1'b1),
      .raddr_i(rd_ptr_d),
      .rdata_o(ram_rdata),
      .we_i   (push_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_desc_i),
      .wmask_i({DESC_W{1'b1}})
  );

  assign valid_o = count_q != '0;
  assign head_o  = bypass_q ? bypass_desc_q : req_desc_t'(ram_rdata);
  assign count_o = count_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  if ((1 << PTR_W) != HK_QUEUE_DEPTH) begin : g_depth_check
    $error("hk_ctl_queue: HK_QUEUE_DEPTH must be a power of two");
  end

  `HK_ASSERT(QueueNoOverflow, push_i |-> count_q < HK_QUEUE_W'(HK_QUEUE_DEPTH))
  `HK_ASSERT(QueueNoUnderflow, pop_i |-> count_q != '0)
  `HK_ASSERT(QueueCountRange, count_q <= HK_QUEUE_W'(HK_QUEUE_DEPTH))
  `HK_ASSERT(QueueHeadStable, valid_o && !pop_i |=> $stable(head_o))

endmodule
