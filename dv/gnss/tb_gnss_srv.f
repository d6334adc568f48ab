--timescale 1ps/1ps
../../rtl/kfl_tod_pkg.sv
../../rtl/kfl_gnss_pkg.sv
../../rtl/kfl_mul.sv
../../rtl/kfl_arb.sv
../../rtl/kfl_gnss_mac.sv
../../rtl/kfl_gnss_srv.sv
kfl_gnss_srv_model_pkg.sv
tb_gnss_srv.sv
