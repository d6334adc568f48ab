--timescale 1ps/1ps
-F ../../rtl/kfl_gnss.f
../tb/kfl_apb_if.sv
kfl_gnss_ctl_model_pkg.sv
tb_gnss_ctl.sv
