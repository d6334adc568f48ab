kfl_tod_pkg.sv
kfl_gnss_pkg.sv
kfl_rst_sync.sv
kfl_sync.sv
kfl_mul.sv
kfl_arb.sv
kfl_tod.sv
kfl_gnss_pps.sv
kfl_gnss_mac.sv
kfl_gnss_srv.sv
kfl_gnss_reg.sv
kfl_gnss_top.sv
