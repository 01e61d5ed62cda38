// =============================================================================
// wsc_ctrl_bind.sv: proved properties of the control unit in simulation
// =============================================================================

bind wsc_commit wsc_commit_checker #(.S(S)) u_commit_checker (.*);

bind wsc_seq wsc_seq_checker u_seq_checker (.*);

bind wsc_event_counters wsc_counter_checker #(
    .NUM_COUNTERS(NUM_COUNTERS),
    .WIDTH       (WIDTH)
) u_counter_checker (.*);

bind wsc_apb_regs wsc_apb_checker #(.T(T)) u_apb_checker (.*);

// Counters in register order from CNT_RSAT: CNT_LOAD is 3 and CNT_CANCEL 4
bind wsc_ctrl wsc_coef_request_checker u_coef_request_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .soft_reset    (soft_reset),
    .load_raise    (load_write || seq_load),
    .reinit_raise  (singular || pilot_events_i.duplicate),
    .rotate_raise  (rot_req_i),
    .shift_raise   (shift_req),
    .rotate_epoch  (rot_req_epoch_i),
    .acc_epoch     (acc_epoch_i),
    .load_pending  (load_pending),
    .reinit_pending(reinit_pending),
    .rotate_pending(rotate_pending),
    .shift_pending (shift_pending),
    .op_ack        (op_ack),
    .load_event    (events[EV_LOAD]),
    .reinit_event  (events[EV_REINIT]),
    .rotate_event  (events[EV_ROTATE]),
    .cancel_event  (events[EV_CANCEL]),
    .load_clear    (counter_clear[3]),
    .cancel_clear  (counter_clear[4]),
    .load_count    (counters[3]),
    .cancel_count  (counters[4])
);
