--timescale 1ps/1ps
../tb/kfl_apb_if.sv
../gnss/kfl_gnss_ctl_model_pkg.sv
../gnss/tb_gnss_ctl.sv
