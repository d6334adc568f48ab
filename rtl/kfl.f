kfl_tod_pkg.sv
kfl_pkg.sv
kfl_rst_sync.sv
kfl_sync.sv
kfl_mul.sv
kfl_arb.sv
kfl_seq.sv
kfl_acq.sv
kfl_lia.sv
kfl_alu.sv
kfl_srv.sv
kfl_syn.sv
kfl_tod.sv
kfl_reg.sv
kfl_top.sv
