--timescale 1ps/1ps
-O0
-F ../../rtl/kfl_dd.f
../tb/kfl_apb_if.sv
kfl_dd_reg_model_pkg.sv
tb_dd_ctl.sv
