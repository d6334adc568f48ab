../../rtl/kfl_tod_pkg.sv
../../rtl/kfl_pkg.sv
../../rtl/kfl_mul.sv
../../rtl/kfl_arb.sv
../../rtl/kfl_alu.sv
../../rtl/kfl_srv.sv
+define+KFL_COVER_UNIT
../cov/kfl_cover.sv
srv_model_pkg.sv
tb_srv.sv
