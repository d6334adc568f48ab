--timescale 1ps/1ps
../tb/kfl_apb_if.sv
../ddmtd/kfl_dd_reg_model_pkg.sv
../ddmtd/tb_dd_ctl.sv
