[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 16
reach: mode cover
reach: depth 58

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS kfl_tod_pkg.sv kfl_pkg.sv kfl_sync.sv kfl_acq.sv fv_acq.sv --top fv_acq
reach: read_slang -DSYNTHESIS -DFV_REACH kfl_tod_pkg.sv kfl_pkg.sv kfl_sync.sv kfl_acq.sv fv_acq.sv --top fv_acq
prep -top fv_acq

[files]
../rtl/kfl_tod_pkg.sv
../rtl/kfl_pkg.sv
../rtl/kfl_sync.sv
../rtl/kfl_acq.sv
fv_acq.sv
