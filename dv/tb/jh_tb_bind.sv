// Binds the control checker into the top, on the signals of the same names.
bind jh_top jh_control_checker u_control_checker (.*);
