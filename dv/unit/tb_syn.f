../../rtl/kfl_tod_pkg.sv
../../rtl/kfl_pkg.sv
../../rtl/kfl_syn.sv
tb_syn.sv
