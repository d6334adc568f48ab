[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 40

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS kfl_tod_pkg.sv kfl_gnss_pkg.sv kfl_gnss_srv.sv fv_gnss_srv.sv --top fv_gnss_srv
reach: read_slang -DSYNTHESIS -DGNSS_REACH kfl_tod_pkg.sv kfl_gnss_pkg.sv kfl_gnss_srv.sv fv_gnss_srv.sv --top fv_gnss_srv
prep -top fv_gnss_srv

[files]
../rtl/kfl_tod_pkg.sv
../rtl/kfl_gnss_pkg.sv
../rtl/kfl_gnss_srv.sv
fv_gnss_srv.sv
