package hk_tb_pkg;
  import hk_pkg::*;

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h00c;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [11:0] REG_REQ_ADDR = 12'h014;
  localparam logic [11:0] REG_REQ_PUSH = 12'h018;
  localparam logic [11:0] REG_REQ_TAG = 12'h01c;
  localparam logic [11:0] REG_PUSH_ERR = 12'h020;
  localparam logic [11:0] REG_RING_BASE = 12'h024;
  localparam logic [11:0] REG_RING_LOG = 12'h028;
  localparam logic [11:0] REG_RING_WR = 12'h02c;
  localparam logic [11:0] REG_RING_RD = 12'h030;
  localparam logic [11:0] REG_TAB_ADDR = 12'h034;
  localparam logic [11:0] REG_TAB_DATA = 12'h038;
  localparam logic [11:0] REG_IQC_CTRL = 12'h040;
  localparam logic [11:0] REG_IQC_STATUS = 12'h044;
  localparam logic [11:0] REG_IQC_REJECT0 = 12'h048;
  localparam logic [11:0] REG_IQC_REJECT1 = 12'h04c;
  localparam logic [11:0] REG_IQC_COEF_SEL = 12'h050;
  localparam logic [11:0] REG_IQC_CIQ = 12'h054;
  localparam logic [11:0] REG_IQC_CQQ = 12'h058;
  localparam logic [11:0] REG_IQC_DC = 12'h05c;
  localparam logic [11:0] REG_IQC_DISCARDS = 12'h060;
  localparam logic [11:0] REG_IQC_SEQ_ERRORS = 12'h064;
  localparam logic [11:0] REG_IQC_WINDOWS = 12'h068;
  localparam logic [11:0] REG_IQC_SWAPS = 12'h06c;

  localparam logic [31:0] ID_VALUE = 32'h484b_0100;
  localparam logic [31:0] IQC_CTRL_RESET = 32'h0000_0e00;
  localparam logic [31:0] IQC_CQQ_RESET = 32'h0000_4000;

  typedef struct {
    logic [11:0] addr;
    string       name;
    bit          writable;
    logic [31:0] reset_value;
    bit          reset_known;
  } reg_info_t;

  // Every mapped register with its reset value. TAB_DATA has no reset
  // value and REQ_PUSH reads as zero, being write-only.
  function automatic void register_map(output reg_info_t map[$]);
    map.delete();
    map.push_back('{REG_ID, "ID", 0, ID_VALUE, 1});
    map.push_back('{REG_CTRL, "CTRL", 1, 32'h0, 1});
    map.push_back('{REG_STATUS, "STATUS", 0, 32'h0, 1});
    map.push_back('{REG_IRQ_STATUS, "IRQ_STATUS", 1, 32'h0, 1});
    map.push_back('{REG_IRQ_ENABLE, "IRQ_ENABLE", 1, 32'h0, 1});
    map.push_back('{REG_REQ_ADDR, "REQ_ADDR", 1, 32'h0, 1});
    map.push_back('{REG_REQ_PUSH, "REQ_PUSH", 1, 32'h0, 1});
    map.push_back('{REG_REQ_TAG, "REQ_TAG", 0, 32'h0, 1});
    map.push_back('{REG_PUSH_ERR, "PUSH_ERR", 0, 32'h0, 1});
    map.push_back('{REG_RING_BASE, "RING_BASE", 1, 32'h0, 1});
    map.push_back('{REG_RING_LOG, "RING_LOG", 1, 32'h0, 1});
    map.push_back('{REG_RING_WR, "RING_WR", 0, 32'h0, 1});
    map.push_back('{REG_RING_RD, "RING_RD", 1, 32'h0, 1});
    map.push_back('{REG_TAB_ADDR, "TAB_ADDR", 1, 32'h0, 1});
    map.push_back('{REG_TAB_DATA, "TAB_DATA", 1, 32'h0, 0});
    map.push_back('{REG_IQC_CTRL, "IQC_CTRL", 1, IQC_CTRL_RESET, 1});
    map.push_back('{REG_IQC_STATUS, "IQC_STATUS", 0, 32'h0, 1});
    map.push_back('{REG_IQC_REJECT0, "IQC_REJECT0", 0, 32'h0, 1});
    map.push_back('{REG_IQC_REJECT1, "IQC_REJECT1", 0, 32'h0, 1});
    map.push_back('{REG_IQC_COEF_SEL, "IQC_COEF_SEL", 1, 32'h0, 1});
    map.push_back('{REG_IQC_CIQ, "IQC_CIQ", 0, 32'h0, 1});
    map.push_back('{REG_IQC_CQQ, "IQC_CQQ", 0, IQC_CQQ_RESET, 1});
    map.push_back('{REG_IQC_DC, "IQC_DC", 0, 32'h0, 1});
    map.push_back('{REG_IQC_DISCARDS, "IQC_DISCARDS", 0, 32'h0, 1});
    map.push_back('{REG_IQC_SEQ_ERRORS, "IQC_SEQ_ERRORS", 0, 32'h0, 1});
    map.push_back('{REG_IQC_WINDOWS, "IQC_WINDOWS", 0, 32'h0, 1});
    map.push_back('{REG_IQC_SWAPS, "IQC_SWAPS", 0, 32'h0, 1});
  endfunction

  // ---------------------------------------------------------------------------
  // FIELDS
  // ---------------------------------------------------------------------------
  localparam int unsigned CTRL_QUEUE_EN = 0;
  localparam int unsigned STATUS_STAGED = 16;

  localparam int unsigned PUSH_ERR_FULL = 0;
  localparam int unsigned PUSH_ERR_MISALIGNED = 1;
  localparam int unsigned PUSH_ERR_NO_ADDR = 2;
  localparam int unsigned PUSH_ERR_DISABLED = 3;

  localparam int unsigned IQC_CORRECT_EN = 0;
  localparam int unsigned IQC_ESTIMATE_EN = 1;
  localparam int unsigned IQC_WLOG_LSB = 8;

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
  localparam int unsigned IRQ_BITS = 10;

  localparam int unsigned FLAG_ROW_NONFINITE = 0;
  localparam int unsigned FLAG_READ_ERROR = 1;
  localparam int unsigned FLAG_PIVOT_CLAMP = 2;
  localparam int unsigned FLAG_DEN_NAN = 3;
  localparam int unsigned FLAG_SCALE_INVALID = 4;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ---------------------------------------------------------------------------
  // TARGETS
  // ---------------------------------------------------------------------------
  // The requirements' figures, kept apart from hk_pkg so that a changed
  // package value cannot move a target. The bench compares the two at time
  // zero.
  localparam int unsigned LATENCY_TARGET = 4600;  // last snapshot beat to last result write
  localparam int unsigned PERIOD_TARGET = 4800;  // one request per this many cycles
  localparam int unsigned PERIOD_READ_LATENCY = 64;  // memory of the period target
  localparam int unsigned MAX_READS = 4;  // read bursts outstanding
`ifdef HK_PROOF_SIZE
  localparam int unsigned QUEUE_DEPTH = 4;  // specification, Sizes
`else
  localparam int unsigned QUEUE_DEPTH = 32;
`endif
  localparam int unsigned RESULT_CREDITS = 2;  // specification, Lane ownership

  // Issue periods and fixed phases as the specification gives them
  localparam int unsigned FETCH_LEAD = 192;
  localparam int unsigned LANE_STAGES = 6;
  localparam int unsigned LANE_LOOP = 9;  // P_C and P_S at proof size

  function automatic int unsigned ceil_div(input int unsigned a, input int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic int unsigned max_of(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic int unsigned cov_issue_cycles();
    int unsigned elements;
    elements = HK_SUB_LEN * (HK_SUB_LEN + 1) / 2;
    return (HK_ROW_LEN - HK_SUB_LEN + 1) * max_of(ceil_div(elements, HK_LANES), LANE_LOOP);
  endfunction

  function automatic int unsigned sub_issue_cycles();
    int unsigned steps;
    steps = HK_SUB_LEN * (HK_SUB_LEN - 1) / 2 + 2 * HK_SUB_LEN;
    return steps * max_of(HK_ANGLES / HK_LANES, LANE_LOOP);
  endfunction

  function automatic int unsigned chol_cycles();
    return (HK_SUB_LEN - 1) * HK_CHOL_COL_CYCLES + HK_SFU_LAT + 6;
  endfunction

  // The specification's Latency bound formula. It gives no figure for the
  // calibration drain, the averaging, the column and reciprocal times, the
  // spectrum and the record write, nor for the drain after the last lane
  // issue, so those come from the package's phase constants by name.
  function automatic int unsigned latency_bound();
    return FETCH_LEAD + HK_CAL_CYCLES + cov_issue_cycles() + (HK_COV_CYCLES - HK_COV_ISSUE) +
        HK_FB_CYCLES + chol_cycles() + sub_issue_cycles() + (HK_SUB_CYCLES - HK_SUB_ISSUE) +
        HK_SPEC_CYCLES + HK_WRITE_CYCLES;
  endfunction

  // ---------------------------------------------------------------------------
  // RECORDS
  // ---------------------------------------------------------------------------
  typedef logic [8*HK_RECORD_BYTES-1:0] record_bits_t;

  function automatic logic [15:0] record_tag(input record_bits_t r);
    return r[15:0];
  endfunction

  function automatic logic [7:0] record_flags(input record_bits_t r);
    return r[39:32];
  endfunction

  function automatic logic [7:0] record_count(input record_bits_t r);
    return r[47:40];
  endfunction

  function automatic logic signed [15:0] record_exp(input record_bits_t r);
    return r[63:48];
  endfunction

  function automatic logic [15:0] record_angle(input record_bits_t r, input int unsigned k);
    return r[64+16*k+:16];
  endfunction

  function automatic logic [31:0] record_power(input record_bits_t r, input int unsigned k);
    return r[128+32*k+:32];
  endfunction

  function automatic string record_text(input record_bits_t r);
    logic signed [15:0] exponent;
    int exponent_value;
    exponent = r[63:48];
    exponent_value = int'(exponent);
    return $sformatf(
        "tag %0d cell %0d flags %02h count %0d e %0d angles %h %h %h %h powers %h %h %h %h",
        r[15:0],
        r[31:16],
        r[39:32],
        r[47:40],
        exponent_value,
        r[64+:16],
        r[80+:16],
        r[96+:16],
        r[112+:16],
        r[128+:32],
        r[160+:32],
        r[192+:32],
        r[224+:32]
    );
  endfunction

  // ---------------------------------------------------------------------------
  // AXI LOGS
  // ---------------------------------------------------------------------------
  localparam int unsigned LogBeats = 16;  // longest write burst kept

  typedef struct {
    logic [HK_ADDR_W-1:0] addr;
    int unsigned          len;
    longint unsigned      cycle;
  } addr_event_t;

  typedef struct {
    logic [HK_ADDR_W-1:0] addr;
    longint unsigned      ar_cycle;
    longint unsigned      first_cycle;
    longint unsigned      last_cycle;
    logic                 error;
  } read_event_t;

  typedef struct {
    logic [HK_ADDR_W-1:0]                   addr;
    logic [HK_AXI_ID_W-1:0]                 id;
    int unsigned                            len;
    int unsigned                            beats;
    logic [LogBeats-1:0][HK_AXI_DATA_W-1:0] data;
    logic [LogBeats-1:0][HK_AXI_STRB_W-1:0] strb;
    longint unsigned                        aw_cycle;
    longint unsigned                        wlast_cycle;
    longint unsigned                        b_cycle;
    logic [1:0]                             resp;
    int unsigned                            index;
  } write_event_t;

  // binary32 to real, exact for every finite value
  function automatic real f32_to_real(input logic [31:0] bits);
    int signed exponent;
    real mantissa;
    real value;
    exponent = int'(bits[30:23]);
    if (exponent == 255) begin
      if (bits[22:0] != 0) return $bitstoreal(64'h7ff8_0000_0000_0000);
      return $bitstoreal({bits[31], 63'h7ff0_0000_0000_0000});
    end
    if (exponent == 0) begin
      mantissa = real'(bits[22:0]);
      exponent = -149;
    end else begin
      mantissa = real'({1'b1, bits[22:0]});
      exponent = exponent - 150;
    end
    value = mantissa * (2.0 ** exponent);
    return bits[31] ? -value : value;
  endfunction

  // ---------------------------------------------------------------------------
  // RANDOM NUMBERS
  // ---------------------------------------------------------------------------
  // Next state of a xorshift32 generator (shifts 13, 17 and 5). A zero state
  // stays zero.
  function automatic logic [31:0] xorshift32(input logic [31:0] state);
    logic [31:0] x;
    x = state ^ (state << 13);
    x = x ^ (x >> 17);
    return x ^ (x << 5);
  endfunction

endpackage
