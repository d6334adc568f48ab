[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 20
reach: mode cover
reach: depth 40

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS kfl_tod_pkg.sv kfl_pkg.sv kfl_reg.sv fv_reg.sv --top fv_reg
prep -top fv_reg

[files]
../rtl/kfl_tod_pkg.sv
../rtl/kfl_pkg.sv
../rtl/kfl_reg.sv
fv_reg.sv
