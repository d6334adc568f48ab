--timescale 1ps/1ps
-F ../../rtl/kfl.f
kfl_apb_if.sv
kfl_adc_model.sv
kfl_loop_pkg.sv
kfl_ref_pkg.sv
tb_loop.sv
