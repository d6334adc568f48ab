[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 8
reach: mode cover
reach: depth 40

[engines]
prove: smtbmc yices
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS kfl_tod_pkg.sv kfl_gnss_pkg.sv kfl_sync.sv kfl_gnss_pps.sv fv_gnss_pps.sv --top fv_gnss_pps
prep -top fv_gnss_pps

[files]
../rtl/kfl_tod_pkg.sv
../rtl/kfl_gnss_pkg.sv
../rtl/kfl_sync.sv
../rtl/kfl_gnss_pps.sv
fv_gnss_pps.sv
