// =============================================================================
// wsc_adapt_bind.sv: proved properties of the gradient engine in simulation
// =============================================================================

bind wsc_grad_accum wsc_coef_arb_checker u_coef_arb_checker (.*);

bind wsc_grad_accum wsc_accum_sat_checker #(.T(T)) u_accum_sat_checker (.*);

bind wsc_grad_rotate wsc_rotate_sat_checker u_rotate_sat_checker (.*);

bind wsc_grad_increment wsc_increment_sat_checker #(.T(T)) u_increment_sat_checker (.*);
