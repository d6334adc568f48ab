--timescale 1ps/1ps
../../rtl/kfl_dd_pkg.sv
../../rtl/kfl_mul.sv
../../rtl/kfl_arb.sv
../../rtl/kfl_dd_mac.sv
../../rtl/kfl_dd_srv.sv
kfl_dd_srv_model_pkg.sv
tb_dd_srv.sv
