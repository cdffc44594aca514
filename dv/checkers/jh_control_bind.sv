// Binds the control checker to the unit-boundary signals of the hub top.
bind jh_top jh_control_checker u_control_checker (
    .out_ctx_active(u_out.ctx_active_q),
    .*
);
