[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 48
reach: mode cover
reach: depth 120

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS kfl_tod_pkg.sv kfl_pkg.sv kfl_seq.sv fv_seq.sv --top fv_seq
prep -top fv_seq

[files]
../rtl/kfl_tod_pkg.sv
../rtl/kfl_pkg.sv
../rtl/kfl_seq.sv
fv_seq.sv
