jh_chan_coeffs_pkg.sv
jh_chan.sv
jh_chan_branch.sv
jh_chan_fft8.sv
jh_chan_dft4.sv
jh_chan_combine.sv
jh_chan_reorder.sv
jh_chan_checker.sv
