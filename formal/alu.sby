[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 8
reach: mode cover
reach: depth 34

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS kfl_tod_pkg.sv kfl_pkg.sv kfl_mul.sv kfl_arb.sv kfl_alu.sv fv_alu.sv --top fv_alu
prep -top fv_alu
memory_map

[files]
../rtl/kfl_tod_pkg.sv
../rtl/kfl_pkg.sv
../rtl/kfl_mul.sv
../rtl/kfl_arb.sv
../rtl/kfl_alu.sv
fv_alu.sv
