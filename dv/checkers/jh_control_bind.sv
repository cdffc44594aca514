// Binds the control checker to the unit-boundary signals of the hub top.
bind jh_top jh_control_checker u_control_checker (
    .out_ctx_active(u_out.u_writer.ctx_active_q),
    .*
);

bind jh_top jh_drain_checker u_drain_checker (
    .out_write_done(u_out.u_writer.w1_done),
    .out_write_ctx (u_out.u_writer.w1_ctx),
    .*
);
