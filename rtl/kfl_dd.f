kfl_dd_pkg.sv
kfl_rst_sync.sv
kfl_sync.sv
kfl_mul.sv
kfl_arb.sv
kfl_dd_cdc.sv
kfl_dd_hctl.sv
kfl_dd_tag.sv
kfl_dd_pd.sv
kfl_dd_mac.sv
kfl_dd_srv.sv
kfl_dd_reg.sv
kfl_dd_top.sv
