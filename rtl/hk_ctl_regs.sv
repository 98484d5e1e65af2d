// APB4 register file, push rules, table window and interrupt status.
module hk_ctl_regs
  import hk_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // APB4 TARGET
    input  logic                            psel_i,
    input  logic                            penable_i,
    input  logic                            pwrite_i,
    input  logic        [HK_APB_ADDR_W-1:0] paddr_i,
    input  logic        [             31:0] pwdata_i,
    input  logic        [              3:0] pstrb_i,
    output logic        [             31:0] prdata_o,
    output logic                            pready_o,
    output logic                            pslverr_o,
    output logic                            irq_o,
    // QUEUE
    output logic                            push_o,
    output req_desc_t                       push_desc_o,
    input  logic        [   HK_QUEUE_W-1:0] queue_count_i,
    input  logic                            pop_i,
    // TABLES
    output tab_req_t                        tab_o,
    input  logic        [             31:0] cal_rdata_i,
    input  logic        [             31:0] steer_rdata_i,
    // RING
    output logic        [    HK_ADDR_W-1:0] ring_base_o,
    output logic        [              3:0] ring_log_o,
    output logic        [             15:0] ring_rd_o,
    input  logic        [             15:0] ring_wr_i,
    input  logic                            done_i,
    input  logic                            write_error_i,
    input  logic                            flagged_i,
    // CORRECTOR
    output iqc_cfg_t                        iqc_cfg_o,
    input  iqc_evt_t                        iqc_evt_i,
    input  iqc_reject_e [  HK_CHANNELS-1:0] iqc_reject_i,
    input  logic                            iqc_pending_i,
    input  logic                            iqc_solve_busy_i,
    output logic        [    HK_CHAN_W-1:0] iqc_coef_sel_o,
    input  iqc_coef_t                       iqc_coef_i
);

  `include "hk_assert.svh"

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  localparam int unsigned WORD_W = HK_APB_ADDR_W - 2;
  localparam logic [WORD_W-1:0] REG_ID = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] REG_CTRL = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] REG_STATUS = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] REG_IRQ_STATUS = WORD_W'(12'h00c >> 2);
  localparam logic [WORD_W-1:0] REG_IRQ_ENABLE = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] REG_REQ_ADDR = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] REG_REQ_PUSH = WORD_W'(12'h018 >> 2);
  localparam logic [WORD_W-1:0] REG_REQ_TAG = WORD_W'(12'h01c >> 2);
  localparam logic [WORD_W-1:0] REG_PUSH_ERR = WORD_W'(12'h020 >> 2);
  localparam logic [WORD_W-1:0] REG_RING_BASE = WORD_W'(12'h024 >> 2);
  localparam logic [WORD_W-1:0] REG_RING_LOG = WORD_W'(12'h028 >> 2);
  localparam logic [WORD_W-1:0] REG_RING_WR = WORD_W'(12'h02c >> 2);
  localparam logic [WORD_W-1:0] REG_RING_RD = WORD_W'(12'h030 >> 2);
  localparam logic [WORD_W-1:0] REG_TAB_ADDR = WORD_W'(12'h034 >> 2);
  localparam logic [WORD_W-1:0] REG_TAB_DATA = WORD_W'(12'h038 >> 2);
  localparam logic [WORD_W-1:0] REG_IQC_CTRL = WORD_W'(12'h040 >> 2);
  localparam logic [WORD_W-1:0] REG_IQC_STATUS = WORD_W'(12'h044 >> 2);
  localparam logic [WORD_W-1:0] REG_IQC_REJECT0 = WORD_W'(12'h048 >> 2);
  localparam logic [WORD_W-1:0] REG_IQC_REJECT1 = WORD_W'(12'h04c >> 2);
  localparam logic [WORD_W-1:0] REG_IQC_COEF_SEL = WORD_W'(12'h050 >> 2);
  localparam logic [WORD_W-1:0] REG_IQC_CIQ = WORD_W'(12'h054 >> 2);
  localparam logic [WORD_W-1:0] REG_IQC_CQQ = WORD_W'(12'h058 >> 2);
  localparam logic [WORD_W-1:0] REG_IQC_DC = WORD_W'(12'h05c >> 2);
  localparam logic [WORD_W-1:0] REG_IQC_DISCARDS = WORD_W'(12'h060 >> 2);
  localparam logic [WORD_W-1:0] REG_IQC_SEQ_ERRORS = WORD_W'(12'h064 >> 2);
  localparam logic [WORD_W-1:0] REG_IQC_WINDOWS = WORD_W'(12'h068 >> 2);
  localparam logic [WORD_W-1:0] REG_IQC_SWAPS = WORD_W'(12'h06c >> 2);

  localparam logic [31:0] BLOCK_ID = 32'h484b_0100;
  localparam int unsigned IRQ_BITS = 10;
  localparam int unsigned RING_BASE_LSB = $clog2(HK_RECORD_BYTES);
  localparam int unsigned ALIGN_W = $clog2(HK_ROW_ALIGN);
  localparam int unsigned FLIGHT_W = 8;
  localparam int unsigned TAB_SEL_BIT = 16;
  localparam int unsigned REJECT_FIELDS = 8;  // channels per reject word
  localparam logic [HK_WLOG_W-1:0] WLOG_RESET = HK_WLOG_W'(HK_WLOG_MIN);

  // interrupt status bits
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_PUSH_ERR = 1;
  localparam int unsigned IRQ_WRITE_ERR = 2;
  localparam int unsigned IRQ_REQ_FLAGGED = 3;
  localparam int unsigned IRQ_IQC_SEQ = 4;
  localparam int unsigned IRQ_IQC_SOLVED = 5;
  localparam int unsigned IRQ_IQC_REJECT = 6;
  localparam int unsigned IRQ_IQC_OVERRUN = 7;
  localparam int unsigned IRQ_IQC_SWAP = 8;
  localparam int unsigned IRQ_IQC_DISCARD = 9;

  // push refusal causes
  localparam int unsigned CAUSE_FULL = 0;
  localparam int unsigned CAUSE_MISALIGNED = 1;
  localparam int unsigned CAUSE_NO_ADDR = 2;
  localparam int unsigned CAUSE_DISABLED = 3;

  // table window wait states
  localparam logic [1:0] TAB_WAITS = 2'd2;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic                                 queue_en_q;
  logic     [             IRQ_BITS-1:0] irq_status_q;
  logic     [             IRQ_BITS-1:0] irq_enable_q;
  logic     [            HK_ADDR_W-1:0] req_addr_q;
  logic                                 staged_q;
  logic     [             HK_TAG_W-1:0] tag_q;
  logic     [                      3:0] push_err_q;
  logic     [HK_ADDR_W-1:RING_BASE_LSB] ring_base_q;
  logic     [                      3:0] ring_log_q;
  logic     [                     15:0] ring_rd_q;
  logic     [        HK_TAB_ADDR_W-1:0] tab_index_q;
  tab_sel_e                             tab_sel_q;
  logic                                 correct_en_q;
  logic                                 estimate_en_q;
  logic     [            HK_WLOG_W-1:0] wlog_q;
  logic     [            HK_CHAN_W-1:0] coef_sel_q;
  logic     [                     31:0] discards_q;
  logic     [                     31:0] seq_errors_q;
  logic     [                     31:0] windows_q;
  logic     [                     31:0] swaps_q;
  logic     [             FLIGHT_W-1:0] in_flight_q;
  logic                                 irq_q;

  // ---------------------------------------------------------------------------
  // APB TRANSFER
  // ---------------------------------------------------------------------------
  // A transfer is decided in its setup cycle, and its read word and response
  // are registered at the end of the setup phase, so no port input reaches a
  // port output. An access phase whose setup phase fell in reset is decided
  // in its first cycle instead and takes one wait state.
  logic     [               WORD_W-1:0] word;
  logic                                 take;
  logic                                 complete;
  logic                                 strobes_ok;
  logic                                 reg_write;
  logic                                 is_tab;
  logic                                 mapped;
  logic                                 read_only;
  logic                                 reg_error;
  logic     [                     31:0] read_data;
  logic                                 busy;
  logic                                 xfer_q;
  logic                                 ready_q;
  logic                                 slverr_q;
  logic     [                     31:0] rdata_q;
  logic                                 tab_read_q;
  logic     [                      1:0] tab_wait_q;
  logic                                 tab_valid_q;
  logic                                 tab_write_q;
  tab_sel_e                             tab_req_sel_q;
  logic     [        HK_TAB_ADDR_W-1:0] tab_addr_q;
  logic     [                     31:0] tab_wdata_q;

  assign word       = paddr_i[HK_APB_ADDR_W-1:2];
  assign take       = psel_i && !xfer_q;
  assign complete   = psel_i && penable_i && ready_q;
  assign strobes_ok = pstrb_i == 4'hf;
  assign reg_write  = take && pwrite_i && strobes_ok;
  assign is_tab     = word == REG_TAB_DATA;
  assign busy       = (queue_count_i != '0) || (in_flight_q != '0);

  // ---------------------------------------------------------------------------
  // PUSH RULES
  // ---------------------------------------------------------------------------
  logic       push_write;
  logic [3:0] push_causes;
  logic       push_refused;
  logic       push_accepted;

  assign push_write = reg_write && (word == REG_REQ_PUSH);
  assign push_causes[CAUSE_FULL] = queue_count_i >= HK_QUEUE_W'(HK_QUEUE_DEPTH);
  assign push_causes[CAUSE_MISALIGNED] = req_addr_q[ALIGN_W-1:0] != '0;
  assign push_causes[CAUSE_NO_ADDR] = !staged_q;
  assign push_causes[CAUSE_DISABLED] = !queue_en_q;
  assign push_refused = push_write && (push_causes != '0);
  assign push_accepted = push_write && (push_causes == '0);

  // ---------------------------------------------------------------------------
  // TABLE WINDOW
  // ---------------------------------------------------------------------------
  logic tab_index_ok;
  logic tab_err;

  assign tab_index_ok = (tab_sel_q == TAB_CAL) ? (32'(tab_index_q) < HK_ROW_LEN) :
      (32'(tab_index_q) < HK_STEER_WORDS);
  assign tab_err = busy || !tab_index_ok || (pwrite_i && !strobes_ok);

  // ---------------------------------------------------------------------------
  // READ MUX AND ACCESS RULES
  // ---------------------------------------------------------------------------
  logic      [1:0][31:0] reject_word;
  logic                  coef_sel_ok;
  iqc_coef_t             coef_shown;

  // reject word packing
  always_comb begin
    reject_word = '0;
    for (int unsigned channel = 0; channel < HK_CHANNELS; channel++) begin
      reject_word[channel/REJECT_FIELDS][4*(channel%REJECT_FIELDS)+:4] = 4'(iqc_reject_i[channel]);
    end
  end

  // absent channel reads zero
  assign coef_sel_ok = 32'(coef_sel_q) < HK_CHANNELS;
  assign coef_shown  = coef_sel_ok ? iqc_coef_i : '0;

  // read data
  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    read_data = '0;
    case (word)
      REG_ID: begin
        read_data = BLOCK_ID;
        read_only = 1'b1;
      end
      REG_CTRL: read_data = {31'h0, queue_en_q};
      REG_STATUS: begin
        read_data = {15'h0, staged_q, in_flight_q, 8'(queue_count_i)};
        read_only = 1'b1;
      end
      REG_IRQ_STATUS: read_data = 32'(irq_status_q);
      REG_IRQ_ENABLE: read_data = 32'(irq_enable_q);
      REG_REQ_ADDR: read_data = req_addr_q;
      REG_REQ_PUSH: read_data = '0;
      REG_REQ_TAG: begin
        read_data = 32'(tag_q);
        read_only = 1'b1;
      end
      REG_PUSH_ERR: begin
        read_data = 32'(push_err_q);
        read_only = 1'b1;
      end
      REG_RING_BASE: read_data = {ring_base_q, RING_BASE_LSB'(0)};
      REG_RING_LOG: read_data = 32'(ring_log_q);
      REG_RING_WR: begin
        read_data = 32'(ring_wr_i);
        read_only = 1'b1;
      end
      REG_RING_RD: read_data = 32'(ring_rd_q);
      REG_TAB_ADDR: begin
        read_data = 32'(tab_index_q);
        read_data[TAB_SEL_BIT] = tab_sel_q;
      end
      REG_TAB_DATA: read_data = '0;
      REG_IQC_CTRL: read_data = {19'h0, wlog_q, 6'h0, estimate_en_q, correct_en_q};
      REG_IQC_STATUS: begin
        read_data = {30'h0, iqc_solve_busy_i, iqc_pending_i};
        read_only = 1'b1;
      end
      REG_IQC_REJECT0: begin
        read_data = reject_word[0];
        read_only = 1'b1;
      end
      REG_IQC_REJECT1: begin
        read_data = reject_word[1];
        read_only = 1'b1;
      end
      REG_IQC_COEF_SEL: read_data = 32'(coef_sel_q);
      REG_IQC_CIQ: begin
        read_data = {{(32 - HK_COEF_W) {coef_shown.c_iq[HK_COEF_W-1]}}, coef_shown.c_iq};
        read_only = 1'b1;
      end
      REG_IQC_CQQ: begin
        read_data = {{(32 - HK_COEF_W) {coef_shown.c_qq[HK_COEF_W-1]}}, coef_shown.c_qq};
        read_only = 1'b1;
      end
      REG_IQC_DC: begin
        read_data = {coef_shown.dc_q, coef_shown.dc_i};
        read_only = 1'b1;
      end
      REG_IQC_DISCARDS: begin
        read_data = discards_q;
        read_only = 1'b1;
      end
      REG_IQC_SEQ_ERRORS: begin
        read_data = seq_errors_q;
        read_only = 1'b1;
      end
      REG_IQC_WINDOWS: begin
        read_data = windows_q;
        read_only = 1'b1;
      end
      REG_IQC_SWAPS: begin
        read_data = swaps_q;
        read_only = 1'b1;
      end
      default: mapped = 1'b0;
    endcase
  end

  // write rules
  logic wlog_ok;
  logic ring_locked;

  assign wlog_ok = (pwdata_i[12:8] >= HK_WLOG_W'(HK_WLOG_MIN)) &&
      (pwdata_i[12:8] <= HK_WLOG_W'(HK_WLOG_MAX));
  assign ring_locked = busy && ((word == REG_RING_BASE) || (word == REG_RING_LOG));

  always_comb begin
    reg_error = !mapped;
    if (pwrite_i) begin
      if (!strobes_ok || read_only || ring_locked || push_refused) begin
        reg_error = 1'b1;
      end
      if ((word == REG_IQC_CTRL) && !wlog_ok) begin
        reg_error = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESPONSE
  // ---------------------------------------------------------------------------
  // table answer in third access cycle
  logic [31:0] tab_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xfer_q      <= 1'b0;
      ready_q     <= 1'b0;
      slverr_q    <= 1'b0;
      rdata_q     <= '0;
      tab_read_q  <= 1'b0;
      tab_wait_q  <= '0;
      tab_valid_q <= 1'b0;
    end else begin
      tab_valid_q <= 1'b0;
      if (complete) begin
        xfer_q     <= 1'b0;
        ready_q    <= 1'b0;
        tab_read_q <= 1'b0;
      end
      if (take) begin
        xfer_q <= 1'b1;
        if (is_tab) begin
          tab_wait_q <= TAB_WAITS;
          slverr_q <= tab_err;
          rdata_q <= '0;
          tab_read_q <= !pwrite_i && !tab_err;
          tab_valid_q <= !tab_err;
        end else begin
          ready_q  <= 1'b1;
          slverr_q <= reg_error;
          rdata_q  <= (!pwrite_i && !reg_error) ? read_data : '0;
        end
      end else if (tab_wait_q != '0) begin
        tab_wait_q <= tab_wait_q - 1'b1;
        ready_q    <= tab_wait_q == 2'd1;
      end
    end
  end

  // TABLE REQUEST FIELDS
  // The steering table is kept through reset, and its RAM takes these fields
  // at its pins without a register between. They have no reset, so that an
  // asynchronous reset can only drop tab_valid_q and never moves the address,
  // data or write select of a write in progress.
  always_ff @(posedge clk_i) begin
    if (take && is_tab) begin
      tab_write_q   <= pwrite_i;
      tab_req_sel_q <= tab_sel_q;
      tab_addr_q    <= tab_index_q;
      tab_wdata_q   <= pwdata_i;
    end
  end

  assign tab_word = (tab_sel_q == TAB_STEER) ? steer_rdata_i : cal_rdata_i;
  assign pready_o = ready_q;
  assign pslverr_o = ready_q && slverr_q;
  assign prdata_o = !ready_q ? '0 : (tab_read_q ? tab_word : rdata_q);
  assign tab_o = '{
          valid: tab_valid_q,
          write: tab_write_q,
          sel: tab_req_sel_q,
          addr: tab_addr_q,
          wdata: tab_wdata_q
      };

  // ---------------------------------------------------------------------------
  // PUSH
  // ---------------------------------------------------------------------------
  assign push_o = push_accepted;
  assign push_desc_o = '{
          row_addr: req_addr_q,
          lambda: pwdata_i[31:16],
          cell_idx: pwdata_i[HK_CELL_W-1:0],
          tag: tag_q
      };

  // ---------------------------------------------------------------------------
  // HOST REGISTERS
  // ---------------------------------------------------------------------------
  // A write lands at the end of its setup cycle. Each register loads from its
  // own word match and pwdata_i, never through the read mux or the error
  // decode, to keep the paths from the APB inputs short.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_en_q    <= 1'b0;
      irq_enable_q  <= '0;
      req_addr_q    <= '0;
      staged_q      <= 1'b0;
      tag_q         <= '0;
      push_err_q    <= '0;
      ring_base_q   <= '0;
      ring_log_q    <= '0;
      ring_rd_q     <= '0;
      tab_index_q   <= '0;
      tab_sel_q     <= TAB_CAL;
      correct_en_q  <= 1'b0;
      estimate_en_q <= 1'b0;
      wlog_q        <= WLOG_RESET;
      coef_sel_q    <= '0;
    end else begin
      if (reg_write) begin
        case (word)
          REG_CTRL:         queue_en_q <= pwdata_i[0];
          REG_IRQ_ENABLE:   irq_enable_q <= pwdata_i[IRQ_BITS-1:0];
          REG_REQ_ADDR: begin
            req_addr_q <= pwdata_i;
            staged_q   <= 1'b1;
          end
          REG_RING_BASE: begin
            if (!busy) begin
              ring_base_q <= pwdata_i[HK_ADDR_W-1:RING_BASE_LSB];
            end
          end
          REG_RING_LOG: begin
            if (!busy) begin
              ring_log_q <= pwdata_i[3:0];
            end
          end
          REG_RING_RD:      ring_rd_q <= pwdata_i[15:0];
          REG_TAB_ADDR: begin
            tab_index_q <= pwdata_i[HK_TAB_ADDR_W-1:0];
            tab_sel_q   <= tab_sel_e'(pwdata_i[TAB_SEL_BIT]);
          end
          REG_IQC_CTRL: begin
            if (wlog_ok) begin
              correct_en_q  <= pwdata_i[0];
              estimate_en_q <= pwdata_i[1];
              wlog_q        <= pwdata_i[12:8];
            end
          end
          REG_IQC_COEF_SEL: coef_sel_q <= pwdata_i[HK_CHAN_W-1:0];
          default:          ;
        endcase
      end
      if (push_accepted) begin
        staged_q <= 1'b0;
        tag_q    <= tag_q + 1'b1;
      end
      if (push_refused) begin
        push_err_q <= push_causes;
      end
      if (take && is_tab && !tab_err) begin
        tab_index_q <= tab_index_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUESTS IN FLIGHT
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + FLIGHT_W'(pop_i) - FLIGHT_W'(done_i);
    end
  end

  // ---------------------------------------------------------------------------
  // INTERRUPTS AND COUNTERS
  // ---------------------------------------------------------------------------
  // An event selects the incremented count rather than entering its carry
  // chain.
  logic [IRQ_BITS-1:0] irq_event;
  logic [IRQ_BITS-1:0] irq_clear;

  assign irq_event[IRQ_DONE] = done_i;
  assign irq_event[IRQ_PUSH_ERR] = push_refused;
  assign irq_event[IRQ_WRITE_ERR] = write_error_i;
  assign irq_event[IRQ_REQ_FLAGGED] = flagged_i;
  assign irq_event[IRQ_IQC_SEQ] = iqc_evt_i.seq_error;
  assign irq_event[IRQ_IQC_SOLVED] = iqc_evt_i.solved;
  assign irq_event[IRQ_IQC_REJECT] = iqc_evt_i.rejected;
  assign irq_event[IRQ_IQC_OVERRUN] = iqc_evt_i.overrun;
  assign irq_event[IRQ_IQC_SWAP] = iqc_evt_i.swapped;
  assign irq_event[IRQ_IQC_DISCARD] = iqc_evt_i.discard;

  // event wins over clear
  assign irq_clear = (reg_write && (word == REG_IRQ_STATUS)) ? pwdata_i[IRQ_BITS-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
      discards_q   <= '0;
      seq_errors_q <= '0;
      windows_q    <= '0;
      swaps_q      <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      irq_q        <= |(irq_status_q & irq_enable_q);
      if (iqc_evt_i.discard) begin
        discards_q <= discards_q + 1'b1;
      end
      if (iqc_evt_i.seq_error) begin
        seq_errors_q <= seq_errors_q + 1'b1;
      end
      if (iqc_evt_i.solved) begin
        windows_q <= windows_q + 1'b1;
      end
      if (iqc_evt_i.swapped) begin
        swaps_q <= swaps_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  assign irq_o          = irq_q;
  assign ring_base_o    = {ring_base_q, RING_BASE_LSB'(0)};
  assign ring_log_o     = ring_log_q;
  assign ring_rd_o      = ring_rd_q;
  assign iqc_coef_sel_o = coef_sel_ok ? coef_sel_q : '0;
  assign iqc_cfg_o      = '{correct_en: correct_en_q, estimate_en: estimate_en_q, wlog: wlog_q};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(ApbSetupToAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `HK_ASSERT(ApbStable, psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable
                        (paddr_i) && $stable(pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i))
  `HK_ASSERT(ApbEnableAfterReady, complete |=> !penable_i)
  `HK_ASSERT(RegisterNoWait, take && !is_tab && !penable_i |=> pready_o)
  `HK_ASSERT(TabTwoWaitStates,
             take && is_tab && !penable_i |=> !pready_o ##1 !pready_o ##1 pready_o)
  `HK_ASSERT(ResponseOnce, pready_o |-> xfer_q)
  `HK_ASSERT(TabNeverBusy, tab_o.valid |-> !busy)
  `HK_ASSERT(TabInRange, tab_o.valid && (tab_o.sel == TAB_CAL) |-> 32'(tab_o.addr) < HK_ROW_LEN)
  `HK_ASSERT(SteerInRange,
             tab_o.valid && (tab_o.sel == TAB_STEER) |-> 32'(tab_o.addr) < HK_STEER_WORDS)
  `HK_ASSERT(CoefSelectInRange, 32'(iqc_coef_sel_o) < HK_CHANNELS)
  `HK_ASSERT(PushNeedsRoom, push_o |-> queue_count_i < HK_QUEUE_W'(HK_QUEUE_DEPTH))
  `HK_ASSERT(FlightNoUnderflow, done_i |-> in_flight_q != '0 || pop_i)
  `HK_ASSERT(FlightNoOverflow, pop_i |-> in_flight_q != '1)
  `HK_ASSERT(IrqFollowsStatus, irq_o == $past(|(irq_status_q & irq_enable_q)))
  `HK_ASSERT(PushAnsweredOkay, push_o |=> pready_o && !pslverr_o)
  `HK_ASSERT(RefusedWriteClearsNothing, take && pwrite_i && reg_error |-> irq_clear == '0)
  `HK_ASSERT(RefusedWriteNoEffect, take && pwrite_i && !is_tab && reg_error |=> $stable
                                   ({queue_en_q, irq_enable_q, req_addr_q, staged_q, tag_q,
                                     ring_base_q, ring_log_q, ring_rd_q, tab_index_q, tab_sel_q,
                                     correct_en_q, estimate_en_q, wlog_q, coef_sel_q}))

  // COVER POINTS
  `HK_COVER(CtlQueueFullPush, push_write && push_causes[CAUSE_FULL])
  `HK_COVER(CtlPushRejected, push_refused)

endmodule
