// Formal harness for the request queue of hk_ctl, driven over APB.
module fv_ctl
  import hk_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            psel_i,
    input logic                            penable_i,
    input logic                            pwrite_i,
    input logic        [HK_APB_ADDR_W-1:0] paddr_i,
    input logic        [             31:0] pwdata_i,
    input logic        [              3:0] pstrb_i,
    input logic        [              2:0] pprot_i,
    input logic                            m_axi_awready_i,
    input logic                            m_axi_wready_i,
    input logic                            m_axi_bvalid_i,
    input logic        [  HK_AXI_ID_W-1:0] m_axi_bid_i,
    input logic        [              1:0] m_axi_bresp_i,
    input logic                            req_pop_i,
    input logic        [             31:0] cal_rdata_i,
    input logic        [             31:0] steer_rdata_i,
    input logic                            res_valid_i,
    input result_t                         res_i,
    input logic                            credit_take_i,
    input iqc_evt_t                        iqc_evt_i,
    input iqc_reject_e [  HK_CHANNELS-1:0] iqc_reject_i,
    input logic                            iqc_pending_i,
    input logic                            iqc_solve_busy_i,
    input iqc_coef_t                       iqc_coef_i
);

  // byte offsets, bits 1:0 ignored
  localparam logic [HK_APB_ADDR_W-1:2] WordReqAddr = 10'(12'h014 >> 2);
  localparam logic [HK_APB_ADDR_W-1:2] WordReqPush = 10'(12'h018 >> 2);
  localparam int unsigned OccW = HK_QUEUE_W + 1;

  // ---------------------------------------------------------------------------
  // RESET AND WATCHED PUSH
  // ---------------------------------------------------------------------------
  logic                first_q = 1'b1;
  logic [HK_TAG_W-1:0] watch_q;  // free initial value, held

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    watch_q <= watch_q;
  end

  reset_first :
  assume property (@(posedge clk_i) rst_ni == !first_q);

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic      [             31:0] prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          awvalid;
  logic      [  HK_AXI_ID_W-1:0] awid;
  logic      [    HK_ADDR_W-1:0] awaddr;
  logic      [              7:0] awlen;
  logic      [              2:0] awsize;
  logic      [              1:0] awburst;
  logic                          awlock;
  logic      [              3:0] awcache;
  logic      [              2:0] awprot;
  logic                          wvalid;
  logic      [HK_AXI_DATA_W-1:0] wdata;
  logic      [HK_AXI_STRB_W-1:0] wstrb;
  logic                          wlast;
  logic                          bready;
  logic                          irq;
  logic                          req_valid;
  req_desc_t                     req;
  tab_req_t                      tab;
  logic                          credit_ok;
  iqc_cfg_t                      iqc_cfg;
  logic      [    HK_CHAN_W-1:0] iqc_coef_sel;

  hk_ctl u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .psel_i          (psel_i),
      .penable_i       (penable_i),
      .pwrite_i        (pwrite_i),
      .paddr_i         (paddr_i),
      .pwdata_i        (pwdata_i),
      .pstrb_i         (pstrb_i),
      .pprot_i         (pprot_i),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (m_axi_awready_i),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_awlock_o  (awlock),
      .m_axi_awcache_o (awcache),
      .m_axi_awprot_o  (awprot),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (m_axi_wready_i),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_bvalid_i  (m_axi_bvalid_i),
      .m_axi_bready_o  (bready),
      .m_axi_bid_i     (m_axi_bid_i),
      .m_axi_bresp_i   (m_axi_bresp_i),
      .irq_o           (irq),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .req_pop_i       (req_pop_i),
      .tab_o           (tab),
      .cal_rdata_i     (cal_rdata_i),
      .steer_rdata_i   (steer_rdata_i),
      .res_valid_i     (res_valid_i),
      .res_i           (res_i),
      .credit_ok_o     (credit_ok),
      .credit_take_i   (credit_take_i),
      .iqc_cfg_o       (iqc_cfg),
      .iqc_evt_i       (iqc_evt_i),
      .iqc_reject_i    (iqc_reject_i),
      .iqc_pending_i   (iqc_pending_i),
      .iqc_solve_busy_i(iqc_solve_busy_i),
      .iqc_coef_sel_o  (iqc_coef_sel),
      .iqc_coef_i      (iqc_coef_i)
  );

  // ---------------------------------------------------------------------------
  // APB MASTER RULES
  // ---------------------------------------------------------------------------
  logic second_q;
  logic setup_q;
  logic waiting_q;
  logic done_q;
  logic [HK_APB_ADDR_W-1:0] paddr_q;
  logic pwrite_q;
  logic [31:0] pwdata_q;
  logic [3:0] pstrb_q;

  always_ff @(posedge clk_i) begin
    second_q  <= first_q;
    setup_q   <= psel_i && !penable_i;
    waiting_q <= psel_i && penable_i && !pready;
    done_q    <= psel_i && penable_i && pready;
    paddr_q   <= paddr_i;
    pwrite_q  <= pwrite_i;
    pwdata_q  <= pwdata_i;
    pstrb_q   <= pstrb_i;
  end

  apb_enable_needs_select :
  assume property (@(posedge clk_i) !penable_i || psel_i);
  apb_enable_after_setup :
  assume property (@(posedge clk_i) first_q || !penable_i || setup_q || waiting_q);
  apb_access_follows_setup :
  assume property (@(posedge clk_i)
      first_q || !(setup_q || waiting_q) ||
      (psel_i && penable_i && paddr_i == paddr_q && pwrite_i == pwrite_q &&
       pwdata_i == pwdata_q && pstrb_i == pstrb_q));
  apb_idle_after_done :
  assume property (@(posedge clk_i) first_q || !done_q || !penable_i);
  pop_only_head :
  assume property (@(posedge clk_i) !req_pop_i || req_valid);
  credit_rule :
  assume property (@(posedge clk_i) !credit_take_i || credit_ok);

  // ---------------------------------------------------------------------------
  // PORT-LEVEL QUEUE MODEL
  // ---------------------------------------------------------------------------
  // A push counts when its transfer completes without PSLVERR. The unit may
  // queue it earlier in the transfer, so while a push transfer is under way
  // the queue may hold one request more than the completed pushes.
  logic                        write_done;
  logic                        in_push;
  logic                        push_accepted;
  logic                        staged_q;
  logic        [HK_ADDR_W-1:0] staged_addr_q;
  logic        [ HK_TAG_W-1:0] pushes_q;
  logic        [ HK_TAG_W-1:0] pops_q;
  logic signed [     OccW-1:0] occupancy_q;
  logic signed [     OccW-1:0] visible;
  logic                        recorded_q;
  req_desc_t                   recorded_desc_q;
  req_desc_t                   push_desc;

  assign write_done = psel_i && penable_i && pready && pwrite_i && !pslverr;
  assign in_push = psel_i && pwrite_i && paddr_i[HK_APB_ADDR_W-1:2] == WordReqPush;
  assign push_accepted = write_done && in_push;
  assign visible = occupancy_q + OccW'(in_push);
  assign push_desc = '{
          row_addr: staged_addr_q,
          lambda: pwdata_i[31:16],
          cell_idx: pwdata_i[HK_CELL_W-1:0],
          tag: pushes_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q        <= 1'b0;
      staged_addr_q   <= '0;
      pushes_q        <= '0;
      pops_q          <= '0;
      occupancy_q     <= '0;
      recorded_q      <= 1'b0;
      recorded_desc_q <= '0;
    end else begin
      if (write_done && paddr_i[HK_APB_ADDR_W-1:2] == WordReqAddr) begin
        staged_q      <= 1'b1;
        staged_addr_q <= pwdata_i;
      end
      if (push_accepted) begin
        staged_q <= 1'b0;
        pushes_q <= pushes_q + 1'b1;
        if (pushes_q == watch_q) begin
          recorded_q      <= 1'b1;
          recorded_desc_q <= push_desc;
        end
      end
      if (req_pop_i && pops_q == watch_q) begin
        recorded_q <= 1'b0;
      end
      if (req_pop_i) begin
        pops_q <= pops_q + 1'b1;
      end
      occupancy_q <= occupancy_q + OccW'(push_accepted) - OccW'(req_pop_i);
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  push_needs_staged_address :
  assert property (@(posedge clk_i) !rst_ni || !push_accepted || staged_q);
  push_never_overflows :
  assert property (@(posedge clk_i)
      !rst_ni || !push_accepted || occupancy_q < OccW'(HK_QUEUE_DEPTH));
  pop_never_underflows :
  assert property (@(posedge clk_i) !rst_ni || visible >= 0);
  nothing_lost :
  assert property (@(posedge clk_i) !rst_ni || occupancy_q <= 0 || req_valid);
  nothing_invented :
  assert property (@(posedge clk_i) !rst_ni || !req_valid || visible > 0);
  head_tag_in_order :
  assert property (@(posedge clk_i) !rst_ni || !req_valid || req.tag == pops_q);
  head_descriptor_kept :
  assert property (@(posedge clk_i)
      !rst_ni || !(req_valid && pops_q == watch_q) ||
      (recorded_q ? req == recorded_desc_q : (!in_push || pushes_q != watch_q || req == push_desc)));
  count_matches :
  assert property (@(posedge clk_i) !rst_ni || HK_TAG_W'(occupancy_q) == pushes_q - pops_q);

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
  // The model state matches the push register, the staged address, the tag
  // counter and the queue entries, which closes the proof by induction.
  localparam int unsigned PtrW = $clog2(HK_QUEUE_DEPTH);

  logic                           completed_write;
  req_desc_t [HK_QUEUE_DEPTH-1:0] entry;
  logic      [HK_QUEUE_DEPTH-1:0] entry_ok;
  logic      [          PtrW-1:0] read_ptr;

  assign completed_write = psel_i && penable_i && pready && pwrite_i && !pslverr;
  assign read_ptr = u_dut.u_queue.rd_ptr_q;

  for (genvar slot = 0; slot < HK_QUEUE_DEPTH; slot++) begin : g_entry
    assign entry[slot] = u_dut.u_queue.u_ram.g_flops.mem_q[slot];
  end

  always_comb begin
    for (int unsigned offset = 0; offset < HK_QUEUE_DEPTH; offset++) begin
      entry_ok[offset] = 1'b1;
      if (OccW'(offset) < occupancy_q) begin
        entry_ok[offset] = entry[PtrW'(read_ptr+PtrW'(offset))].tag == pops_q + HK_TAG_W'(offset);
        if (recorded_q && pops_q + HK_TAG_W'(offset) == watch_q) begin
          entry_ok[offset] &= entry[PtrW'(read_ptr+PtrW'(offset))] == recorded_desc_q;
        end
      end
    end
  end

  queue_count :
  assert property (@(posedge clk_i)
      !rst_ni || (occupancy_q >= 0 && occupancy_q <= OccW'(HK_QUEUE_DEPTH) &&
                  u_dut.u_queue.count_q == HK_QUEUE_W'(occupancy_q)));
  queue_pointers :
  assert property (@(posedge clk_i)
      !rst_ni || u_dut.u_queue.wr_ptr_q == PtrW'(read_ptr + PtrW'(occupancy_q)));
  queue_entries :
  assert property (@(posedge clk_i) !rst_ni || entry_ok == '1);
  queue_head_word :
  assert property (@(posedge clk_i)
      !rst_ni || (u_dut.u_queue.bypass_q ? u_dut.u_queue.bypass_desc_q :
                  req_desc_t'(u_dut.u_queue.u_ram.g_flops.rdata_q)) == entry[read_ptr]);
  recorded_in_queue :
  assert property (@(posedge clk_i)
      !rst_ni || !recorded_q || HK_TAG_W'(watch_q - pops_q) < HK_TAG_W'(occupancy_q));
  register_tag :
  assert property (@(posedge clk_i) !rst_ni || u_dut.u_regs.tag_q == pushes_q);
  register_staged :
  assert property (@(posedge clk_i)
      !rst_ni || (u_dut.u_regs.staged_q == staged_q &&
                  (!staged_q || u_dut.u_regs.req_addr_q == staged_addr_q)));
  register_push :
  assert property (@(posedge clk_i) !rst_ni || u_dut.u_regs.push_q == push_accepted);
  register_push_desc :
  assert property (@(posedge clk_i)
      !rst_ni || !push_accepted || u_dut.u_regs.push_desc_q == push_desc);
  register_write :
  assert property (@(posedge clk_i)
      !rst_ni || !u_dut.u_regs.wr_q ||
      (completed_write && u_dut.u_regs.wr_word_q == paddr_i[HK_APB_ADDR_W-1:2] &&
       u_dut.u_regs.wr_data_q == pwdata_i));
  localparam logic [HK_APB_ADDR_W-1:2] WordTabData = 10'(12'h038 >> 2);

  logic transfer;
  logic table_transfer;

  assign transfer = u_dut.u_regs.xfer_q;
  assign table_transfer = transfer && paddr_i[HK_APB_ADDR_W-1:2] == WordTabData;

  transfer_state :
  assert property (@(posedge clk_i) !rst_ni || transfer == ((setup_q || waiting_q) && !second_q));
  transfer_idle :
  assert property (@(posedge clk_i)
      !rst_ni || transfer || (!pready && u_dut.u_regs.tab_wait_q == '0 && !u_dut.u_regs.wr_q &&
                              !u_dut.u_regs.push_q));
  transfer_register :
  assert property (@(posedge clk_i)
      !rst_ni || !transfer || table_transfer ||
      (pready && u_dut.u_regs.tab_wait_q == '0 &&
       u_dut.u_regs.wr_q == (pwrite_i && !u_dut.u_regs.slverr_q) &&
       u_dut.u_regs.push_q == (in_push && !u_dut.u_regs.slverr_q)));
  transfer_table :
  assert property (@(posedge clk_i)
      !rst_ni || !table_transfer ||
      (pready == (u_dut.u_regs.tab_wait_q == '0) && u_dut.u_regs.tab_wait_q != 2'd3 &&
       !u_dut.u_regs.wr_q && !u_dut.u_regs.push_q));

endmodule
