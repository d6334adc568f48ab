[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 40

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS kfl_dd_pkg.sv kfl_dd_srv.sv fv_dd_srv.sv --top fv_dd_srv
prep -top fv_dd_srv

[files]
../rtl/kfl_dd_pkg.sv
../rtl/kfl_dd_srv.sv
fv_dd_srv.sv
