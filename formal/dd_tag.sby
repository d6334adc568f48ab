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
read_slang -DSYNTHESIS kfl_dd_pkg.sv kfl_sync.sv kfl_dd_tag.sv fv_dd_tag.sv --top fv_dd_tag
prep -top fv_dd_tag

[files]
../rtl/kfl_dd_pkg.sv
../rtl/kfl_sync.sv
../rtl/kfl_dd_tag.sv
fv_dd_tag.sv
