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
      .op_load_i   (op_load),
      .stage_i     (stage),
      .op_reinit_i (op_reinit),
      .centre_shift_i('0),
      .op_shift_i  (1'b0),
      .shift_i     ('0),
      .op_rotate_i (op_rotate),
      .rot_angle_i (rot_angle),
      .op_ack_o    (),
      .op_cancel_o (),
      .acc_sat_o   (),
      .acc_o       (),
      .acc_top_o   (),
      .epoch_o     (),
      .epoch_step_o(),
      .coef_o      (),
      .coef_epoch_o(),
      .coef_shift_o(),
      .coef_load_o ()
  );

endmodule

bind wsc_grad_accum wsc_accum_sat_checker #(.T(T)) u_accum_sat_checker (.*);
bind wsc_grad_rotate wsc_rotate_sat_checker u_rotate_sat_checker (.*);
