// Request queue order of hk_ctl over APB, for the proof and for simulation.
module fv_ctl_check
  import hk_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   psel_i,
    input logic                                   penable_i,
    input logic                                   pwrite_i,
    input logic      [         HK_APB_ADDR_W-1:0] paddr_i,
    input logic      [                      31:0] pwdata_i,
    input logic      [                       3:0] pstrb_i,
    input logic                                   pready_i,
    input logic                                   pslverr_i,
    input logic                                   req_valid_i,
    input req_desc_t                              req_i,
    input logic                                   req_pop_i,
    input logic                                   credit_ok_i,
    input logic                                   credit_take_i,
    // unit registers for the inductive strengthening
    input logic      [$clog2(HK_QUEUE_DEPTH)-1:0] queue_rd_ptr_i,
    input logic      [$clog2(HK_QUEUE_DEPTH)-1:0] queue_wr_ptr_i,
    input logic      [            HK_QUEUE_W-1:0] queue_count_i,
    input logic                                   queue_bypass_i,
    input req_desc_t                              queue_bypass_desc_i,
    input logic      [     $bits(req_desc_t)-1:0] queue_rdata_i,
    input logic      [     $bits(req_desc_t)-1:0] queue_entry_i      [HK_QUEUE_DEPTH],
    input logic      [              HK_TAG_W-1:0] regs_tag_i,
    input logic                                   regs_staged_i,
    input logic      [             HK_ADDR_W-1:0] regs_req_addr_i,
    input logic                                   regs_xfer_i,
    input logic      [                       1:0] regs_tab_wait_i,
    input logic                                   regs_slverr_i
);

  `include "hk_assert.svh"
  `include "fv_env.svh"

  // byte offsets, bits 1:0 ignored
  localparam logic [HK_APB_ADDR_W-1:2] WORD_REQ_ADDR = 10'(12'h014 >> 2);
  localparam logic [HK_APB_ADDR_W-1:2] WORD_REQ_PUSH = 10'(12'h018 >> 2);
  localparam logic [HK_APB_ADDR_W-1:2] WORD_TAB_DATA = 10'(12'h038 >> 2);
  localparam int unsigned OCC_W = HK_QUEUE_W + 1;
  localparam int unsigned PTR_W = $clog2(HK_QUEUE_DEPTH);

  // ---------------------------------------------------------------------------
  // APB MASTER RULES
  // ---------------------------------------------------------------------------
  // Setup before access, stable signals until PREADY and PENABLE low after a
  // completed transfer. The bus is followed through reset, and the rules skip
  // the first cycle after it, because a transfer may start in reset and end
  // after it, or be dropped by a master that was reset too.
  logic                     first_cycle_q;  // first cycle after reset
  logic                     setup_q;
  logic                     waiting_q;
  logic                     done_q;
  logic [HK_APB_ADDR_W-1:0] paddr_q;
  logic                     pwrite_q;
  logic [             31:0] pwdata_q;
  logic [              3:0] pstrb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_cycle_q <= 1'b1;
    end else begin
      first_cycle_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    setup_q   <= psel_i && !penable_i;
    waiting_q <= psel_i && penable_i && !pready_i;
    done_q    <= psel_i && penable_i && pready_i;
    paddr_q   <= paddr_i;
    pwrite_q  <= pwrite_i;
    pwdata_q  <= pwdata_i;
    pstrb_q   <= pstrb_i;
  end

  `FV_ENV(ApbEnableNeedsSelect, !penable_i || psel_i)
  `FV_ENV(ApbEnableAfterSetup, first_cycle_q || !penable_i || setup_q || waiting_q)
  `FV_ENV(
      ApbAccessFollowsSetup,
      first_cycle_q || !(setup_q || waiting_q) || (psel_i && penable_i && paddr_i == paddr_q && pwrite_i == pwrite_q && pwdata_i == pwdata_q && pstrb_i == pstrb_q))
  `FV_ENV(ApbIdleAfterDone, first_cycle_q || !done_q || !penable_i)
  `FV_ENV(PopOnlyHead, !req_pop_i || req_valid_i)
  `FV_ENV(CreditRule, !credit_take_i || credit_ok_i)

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
  logic signed [    OCC_W-1:0] occupancy_q;
  logic signed [    OCC_W-1:0] visible;
  req_desc_t                   push_desc;

  assign write_done = psel_i && penable_i && pready_i && pwrite_i && !pslverr_i;
  assign in_push = psel_i && pwrite_i && paddr_i[HK_APB_ADDR_W-1:2] == WORD_REQ_PUSH;
  assign push_accepted = write_done && in_push;
  assign visible = occupancy_q + OCC_W'(in_push);
  assign push_desc = '{
          row_addr: staged_addr_q,
          lambda: pwdata_i[31:16],
          cell_idx: pwdata_i[HK_CELL_W-1:0],
          tag: pushes_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q      <= 1'b0;
      staged_addr_q <= '0;
      pushes_q      <= '0;
      pops_q        <= '0;
      occupancy_q   <= '0;
    end else begin
      if (write_done && paddr_i[HK_APB_ADDR_W-1:2] == WORD_REQ_ADDR) begin
        staged_q      <= 1'b1;
        staged_addr_q <= pwdata_i;
      end
      if (push_accepted) begin
        staged_q <= 1'b0;
        pushes_q <= pushes_q + 1'b1;
      end
      if (req_pop_i) begin
        pops_q <= pops_q + 1'b1;
      end
      occupancy_q <= occupancy_q + OCC_W'(push_accepted) - OCC_W'(req_pop_i);
    end
  end

  // ---------------------------------------------------------------------------
  // WATCHED PUSH
  // ---------------------------------------------------------------------------
  logic      [HK_TAG_W-1:0] watch_q;
  logic                     recorded_q;
  req_desc_t                recorded_desc_q;

`ifdef HK_FORMAL
  // free initial value, held
  always_ff @(posedge clk_i) watch_q <= watch_q;
`else
  // Simulation picks the watched push at random at reset and picks a later
  // one each time it is popped, so every run watches many pushes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q <= HK_TAG_W'($urandom_range(2, 0));
    end else if (req_pop_i && pops_q == watch_q) begin
      watch_q <= pushes_q + HK_TAG_W'(push_accepted) + HK_TAG_W'($urandom_range(2, 0));
    end
  end
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recorded_q      <= 1'b0;
      recorded_desc_q <= '0;
    end else begin
      if (push_accepted && pushes_q == watch_q) begin
        recorded_q      <= 1'b1;
        recorded_desc_q <= push_desc;
      end
      if (req_pop_i && pops_q == watch_q) begin
        recorded_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  `HK_PROVE(PushNeedsStagedAddress, !push_accepted || staged_q)
  `HK_PROVE(PushNeverOverflows, !push_accepted || occupancy_q < OCC_W'(HK_QUEUE_DEPTH))
  `HK_PROVE(PopNeverUnderflows, visible >= 0)
  `HK_PROVE(NothingLost, occupancy_q <= 0 || req_valid_i)
  `HK_PROVE(NothingInvented, !req_valid_i || visible > 0)
  `HK_PROVE(HeadTagInOrder, !req_valid_i || req_i.tag == pops_q)
  `HK_PROVE(
      HeadDescriptorKept,
      !(req_valid_i && pops_q == watch_q) || (recorded_q ? req_i == recorded_desc_q : (!in_push || pushes_q != watch_q || req_i == push_desc)))
  `HK_PROVE(CountMatches, HK_TAG_W'(occupancy_q) == pushes_q - pops_q)

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
  // The model state matches the tag counter, the staged address and the
  // queue entries, which closes the proof by induction. A register write has
  // taken effect by its access phase, one cycle or more before the model
  // counts it at completion, so a push or address write in its access phase
  // is added to the model state here.
  req_desc_t   [HK_QUEUE_DEPTH-1:0] entry;
  logic        [HK_QUEUE_DEPTH-1:0] entry_ok;
  logic                             table_transfer;
  logic                             write_access;
  logic                             pending_push;
  logic                             pending_addr;
  logic signed [         OCC_W-1:0] queued;

  assign table_transfer = regs_xfer_i && paddr_i[HK_APB_ADDR_W-1:2] == WORD_TAB_DATA;
  assign write_access = regs_xfer_i && !table_transfer && psel_i && pwrite_i && !regs_slverr_i;
  assign pending_push = write_access && paddr_i[HK_APB_ADDR_W-1:2] == WORD_REQ_PUSH;
  assign pending_addr = write_access && paddr_i[HK_APB_ADDR_W-1:2] == WORD_REQ_ADDR;
  assign queued = occupancy_q + OCC_W'(pending_push);

  for (genvar slot = 0; slot < HK_QUEUE_DEPTH; slot++) begin : g_entry
    assign entry[slot] = req_desc_t'(queue_entry_i[slot]);
  end

  always_comb begin
    for (int unsigned offset = 0; offset < HK_QUEUE_DEPTH; offset++) begin
      entry_ok[offset] = 1'b1;
      if (OCC_W'(offset) < queued) begin
        entry_ok[offset] =
            entry[PTR_W'(queue_rd_ptr_i+PTR_W'(offset))].tag == pops_q + HK_TAG_W'(offset);
        if (recorded_q && pops_q + HK_TAG_W'(offset) == watch_q) begin
          entry_ok[offset] &= entry[PTR_W'(queue_rd_ptr_i+PTR_W'(offset))] == recorded_desc_q;
        end
        if (pending_push && OCC_W'(offset) == occupancy_q) begin
          entry_ok[offset] &= entry[PTR_W'(queue_rd_ptr_i+PTR_W'(offset))] == push_desc;
        end
      end
    end
  end

  `HK_PROVE(
      QueueCount,
      occupancy_q >= 0 && queued <= OCC_W'(HK_QUEUE_DEPTH) && queue_count_i == HK_QUEUE_W'(queued))
  `HK_PROVE(QueuePointers, queue_wr_ptr_i == PTR_W'(queue_rd_ptr_i + PTR_W'(queued)))
  `HK_PROVE(QueueEntries, entry_ok == '1)
  `HK_PROVE(
      QueueHeadWord,
      (queue_bypass_i ? queue_bypass_desc_i : req_desc_t'(queue_rdata_i)) == entry[queue_rd_ptr_i])
  `HK_PROVE(RecordedInQueue, !recorded_q || HK_TAG_W'(watch_q - pops_q) < HK_TAG_W'(occupancy_q))
  `HK_PROVE(RegisterTag, regs_tag_i == pushes_q + HK_TAG_W'(pending_push))
  `HK_PROVE(
      RegisterStaged,
      pending_push ? !regs_staged_i : pending_addr ? (regs_staged_i && regs_req_addr_i == pwdata_i) : (regs_staged_i == staged_q && (!staged_q || regs_req_addr_i == staged_addr_q)))
  `HK_PROVE(PushFindsAddress, !pending_push || staged_q)
  `HK_PROVE(TransferState, regs_xfer_i == ((setup_q || waiting_q) && !first_cycle_q))
  `HK_PROVE(TransferIdle, regs_xfer_i || (!pready_i && regs_tab_wait_i == '0))
  `HK_PROVE(TransferRegister, !regs_xfer_i || table_transfer || (pready_i && regs_tab_wait_i == '0))
  `HK_PROVE(TransferTable,
            !table_transfer || (pready_i == (regs_tab_wait_i == '0) && regs_tab_wait_i != 2'd3))

endmodule
