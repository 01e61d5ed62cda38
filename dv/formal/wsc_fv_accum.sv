// =============================================================================
// wsc_fv_accum.sv: formal bench of accumulator and rotation saturation
// =============================================================================

module wsc_fv_accum
  import wsc_pkg::*;
  import wsc_adapt_pkg::*;
#(
    parameter int unsigned T = 3
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     clear,
    input logic                                     adapt,
    input logic                                     freeze,
    input logic                                     inc_valid,
    input inc_t  [NUM_POL-1:0][NUM_POL-1:0][T-1:0]  inc,
    input logic                                     op_load,
    input coef_t [NUM_POL-1:0][NUM_POL-1:0][T-1:0]  stage,
    input logic                                     stage_identity,
    input logic                                     op_reinit,
    input logic                                     op_rotate,
    input logic  [ROT_ANGLE_W-1:0]                  rot_angle
);

  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  // ===========================================================================
  // Operation of each clock, granted as the control unit does
  // ===========================================================================

  coef_op_e op_grant;

  always_comb begin
    op_grant = OP_NONE;
    if (op_load) begin
      op_grant = OP_LOAD;
    end else if (!u_accum.rotate_busy && op_reinit) begin
      op_grant = OP_REINIT;
    end else if (!u_accum.rotate_busy && op_rotate) begin
      op_grant = OP_ROTATE;
    end
  end

  wsc_grad_accum #(
      .T(T)
  ) u_accum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear),
      .adapt_i     (adapt),
      .freeze_i    (freeze),
      .inc_valid_i (inc_valid),
      .inc_i       (inc),
      .op_grant_i  (op_grant),
      .op_load_i   (op_load),
      .stage_i     (stage),
      .stage_identity_i(stage_identity),
      .op_reinit_i (op_reinit),
      .centre_shift_i('0),
      .op_shift_i  (1'b0),
      .shift_i     ('0),
      .op_rotate_i (op_rotate),
      .rot_angle_i (rot_angle),
      .acc_sat_o   (),
      .acc_o       (),
      .acc_top_o   (),
      .epoch_o     (),
      .epoch_step_o(),
      .coef_o      (),
      .coef_epoch_o(),
      .coef_delay_o(),
      .coef_load_o ()
  );

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic coef_taken;

  assign coef_taken = u_accum.u_accum_sat_checker.take_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Saturated updates and coefficients
      acc_high_c: cover (u_accum.update_en && u_accum.update_sat[0][0][0]
                         && (u_accum.updated[0][0][0].re == ACC_MAX));
      acc_low_c: cover (u_accum.update_en && u_accum.update_sat[0][0][0]
                        && (u_accum.updated[0][0][0].re == ACC_MIN));
      coef_high_c: cover (coef_taken && (u_accum.coef_q[0][0][0].re == COEF_MAX));
      coef_low_c: cover (coef_taken && (u_accum.coef_q[0][0][0].im == COEF_MIN));

      // Operations on the accumulators
      reinit_c: cover ((u_accum.op_apply == OP_REINIT) && (u_accum.acc_q[0][0][0].re != '0)
                       && (u_accum.acc_q[0][1][0].im != '0));
      rotate_high_c: cover (u_accum.u_rotate.write_o
                            && (u_accum.u_rotate.round_q[0][0].im > ROT_RND_W'(ACC_MAX)));
      rotate_low_c: cover (u_accum.u_rotate.write_o
                           && (u_accum.u_rotate.round_q[1][0].re < -ROT_RND_W'(ACC_MAX)));
    end
  end

endmodule

bind wsc_grad_accum wsc_accum_sat_checker #(.T(T)) u_accum_sat_checker (.*);
bind wsc_grad_rotate wsc_rotate_sat_checker u_rotate_sat_checker (.*);
