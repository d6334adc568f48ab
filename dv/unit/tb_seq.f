../../rtl/kfl_tod_pkg.sv
../../rtl/kfl_pkg.sv
../../rtl/kfl_seq.sv
seq_bench.sv
tb_seq.sv
