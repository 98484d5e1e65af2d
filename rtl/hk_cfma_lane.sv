// Complex lane, an operand crossbar in front of two real units.
module hk_cfma_lane
  import hk_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    input  lane_op_t  op_i,
    output lane_res_t res_o
);

  `include "hk_assert.svh"

  localparam f16_t HALF_ZERO = 16'h0000;

  // ---------------------------------------------------------------------------
  // OPERAND CROSSBAR
  // ---------------------------------------------------------------------------
  f16_t re_a;
  f16_t re_b;
  f16_t re_c;
  f16_t re_d;
  logic re_negate_ab;
  logic re_negate_cd;
  f16_t im_a;
  f16_t im_b;
  f16_t im_c;
  f16_t im_d;
  logic im_negate_ab;
  logic im_negate_cd;

  always_comb begin
    // e + x*y
    re_a = op_i.x.re;
    re_b = op_i.y.re;
    re_negate_ab = 1'b0;
    re_c = op_i.x.im;
    re_d = op_i.y.im;
    re_negate_cd = 1'b1;
    im_a = op_i.x.re;
    im_b = op_i.y.im;
    im_negate_ab = 1'b0;
    im_c = op_i.x.im;
    im_d = op_i.y.re;
    im_negate_cd = 1'b0;

    case (op_i.opc)
      LOP_MAC: ;
      LOP_MACC: begin
        re_negate_cd = 1'b0;
        im_a = op_i.x.im;
        im_b = op_i.y.re;
        im_c = op_i.x.re;
        im_d = op_i.y.im;
        im_negate_cd = 1'b1;
      end
      LOP_NMACC: begin
        re_negate_ab = 1'b1;
        im_a = op_i.x.im;
        im_b = op_i.y.re;
        im_negate_ab = 1'b1;
        im_c = op_i.x.re;
        im_d = op_i.y.im;
      end
      LOP_SQMAG: begin
        re_b = op_i.x.re;
        re_d = op_i.x.im;
        re_negate_cd = 1'b0;
        im_a = HALF_ZERO;
        im_b = HALF_ZERO;
        im_c = HALF_ZERO;
        im_d = HALF_ZERO;
      end
      LOP_SCALE: begin
        re_c = HALF_ZERO;
        re_d = HALF_ZERO;
        re_negate_cd = 1'b0;
        im_a = op_i.x.im;
        im_b = op_i.y.re;
        im_c = HALF_ZERO;
        im_d = HALF_ZERO;
      end
      LOP_SCALE2: begin
        re_c = op_i.x.re;
        re_d = op_i.y.im;
        re_negate_cd = 1'b0;
        im_a = op_i.x.im;
        im_b = op_i.y.re;
        im_c = op_i.x.im;
        im_d = op_i.y.im;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // VALID AND TAGS
  // ---------------------------------------------------------------------------
  logic [HK_LANE_STAGES-1:0] valid_q;
  logic [HK_LANE_STAGES-1:0] enable;
  lane_owner_e owner_q[HK_LANE_STAGES];
  logic [HK_DEST_W-1:0] dest_q[HK_LANE_STAGES];

  // stage enables
  assign enable = {valid_q[HK_LANE_STAGES-2:0], op_i.valid};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= enable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_i.valid) begin
      owner_q[0] <= op_i.owner;
      dest_q[0]  <= op_i.dest;
    end
    for (int unsigned stage = 1; stage < HK_LANE_STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        owner_q[stage] <= owner_q[stage-1];
        dest_q[stage]  <= dest_q[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REAL UNITS
  // ---------------------------------------------------------------------------
  cf32_t value;
  lane_status_t re_status;
  lane_status_t im_status;

  // real part
  hk_cfma_real u_real (
      .clk_i,
      .rst_ni,
      .enable_i   (enable),
      .a_i        (re_a),
      .b_i        (re_b),
      .negate_ab_i(re_negate_ab),
      .c_i        (re_c),
      .d_i        (re_d),
      .negate_cd_i(re_negate_cd),
      .e_i        (op_i.e.re),
      .result_o   (value.re),
      .status_o   (re_status)
  );

  // imaginary part
  hk_cfma_real u_imag (
      .clk_i,
      .rst_ni,
      .enable_i   (enable),
      .a_i        (im_a),
      .b_i        (im_b),
      .negate_ab_i(im_negate_ab),
      .c_i        (im_c),
      .d_i        (im_d),
      .negate_cd_i(im_negate_cd),
      .e_i        (op_i.e.im),
      .result_o   (value.im),
      .status_o   (im_status)
  );

  assign res_o = '{
          valid: valid_q[HK_LANE_STAGES-1],
          owner: owner_q[HK_LANE_STAGES-1],
          dest: dest_q[HK_LANE_STAGES-1],
          value: value,
          status: re_status | im_status
      };

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `HK_ASSERT(LegalOpcode, op_i.valid |-> op_i.opc <= LOP_SCALE2)

endmodule
