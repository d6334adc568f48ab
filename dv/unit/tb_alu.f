../../rtl/kfl_tod_pkg.sv
../../rtl/kfl_pkg.sv
../../rtl/kfl_mul.sv
../../rtl/kfl_arb.sv
../../rtl/kfl_alu.sv
tb_alu.sv
