[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 20

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS kfl_dd_pkg.sv kfl_dd_reg.sv fv_dd_hset.sv --top fv_dd_hset
prep -top fv_dd_hset

[files]
../rtl/kfl_dd_pkg.sv
../rtl/kfl_dd_reg.sv
fv_dd_hset.sv
