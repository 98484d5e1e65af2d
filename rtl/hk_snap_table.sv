// Calibration coefficient table with its host window and element read port.
module hk_snap_table
  import hk_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  tab_req_t                    tab_i,
    output logic     [            31:0] rdata_o,
    input  logic     [HK_ROW_IDX_W-1:0] index_i,
    output cf16_t                       coef_o
);

  `include "hk_assert.svh"

  localparam cf16_t COEF_ONE = '{re: 16'h3c00, im: 16'h0000};

  cf16_t [  HK_ROW_LEN-1:0] coef_q;
  logic                     read_q;
  logic  [HK_ROW_IDX_W-1:0] read_index_q;
  logic  [            31:0] rdata_q;
  logic                     host_write;
  logic                     host_read;
  cf16_t                    host_word;

  assign host_write = tab_i.valid && tab_i.write && (tab_i.sel == TAB_CAL);
  assign host_read  = tab_i.valid && !tab_i.write && (tab_i.sel == TAB_CAL);

  // ---------------------------------------------------------------------------
  // COEFFICIENTS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned element = 0; element < HK_ROW_LEN; element++) begin
        coef_q[element] <= COEF_ONE;
      end
    end else if (host_write) begin
      coef_q[tab_i.addr[HK_ROW_IDX_W-1:0]] <= tab_i.wdata;
    end
  end

  assign coef_o    = coef_q[index_i];
  assign host_word = coef_q[tab_i.addr[HK_ROW_IDX_W-1:0]];

  // ---------------------------------------------------------------------------
  // HOST READ, TWO CYCLES
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      read_index_q <= '0;
      rdata_q      <= '0;
    end else begin
      read_q <= host_read;
      if (host_read) begin
        read_index_q <= tab_i.addr[HK_ROW_IDX_W-1:0];
      end
      if (read_q) begin
        rdata_q <= coef_q[read_index_q];
      end
    end
  end

  assign rdata_o = rdata_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(TableIndexRange,
             tab_i.valid && (tab_i.sel == TAB_CAL) |-> tab_i.addr < HK_TAB_ADDR_W'(HK_ROW_LEN))
  `HK_ASSERT(TableReadLatency, host_read |-> ##HK_TAB_RD_LAT rdata_o == 32'($past(host_word,
                                                                                  HK_TAB_RD_LAT)))

endmodule
