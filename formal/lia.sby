[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 20
reach: mode cover
reach: depth 30

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS kfl_tod_pkg.sv kfl_pkg.sv kfl_lia.sv fv_lia.sv --top fv_lia
prep -top fv_lia

[files]
../rtl/kfl_tod_pkg.sv
../rtl/kfl_pkg.sv
../rtl/kfl_lia.sv
fv_lia.sv
