--timescale 1ps/1ps
../../rtl/kfl_dd_pkg.sv
../tb/kfl_apb_if.sv
../ddmtd/kfl_dd_clk_pkg.sv
../ddmtd/kfl_dd_model_pkg.sv
../ddmtd/tb_dd.sv
