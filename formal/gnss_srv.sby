[tasks]
prove
reach
order
queue

[options]
prove: mode prove
reach: mode cover
reach: depth 40
order: mode bmc
order: depth 8
queue: mode prove

[engines]
prove: abc pdr
reach: smtbmc yices
order: smtbmc yices
queue: abc pdr

[script]
prove: read_slang -DSYNTHESIS kfl_tod_pkg.sv kfl_gnss_pkg.sv kfl_gnss_srv.sv fv_gnss_srv.sv --top fv_gnss_srv
reach: read_slang -DSYNTHESIS -DGNSS_REACH kfl_tod_pkg.sv kfl_gnss_pkg.sv kfl_gnss_srv.sv fv_gnss_srv.sv --top fv_gnss_srv
order: read_slang -DSYNTHESIS -DGNSS_ORDER kfl_tod_pkg.sv kfl_gnss_pkg.sv kfl_gnss_srv.sv fv_gnss_srv.sv --top fv_gnss_srv
queue: read_slang -DSYNTHESIS -DGNSS_QUEUE kfl_tod_pkg.sv kfl_gnss_pkg.sv kfl_gnss_srv.sv fv_gnss_srv.sv --top fv_gnss_srv
prep -top fv_gnss_srv

[files]
../rtl/kfl_tod_pkg.sv
../rtl/kfl_gnss_pkg.sv
../rtl/kfl_gnss_srv.sv
fv_gnss_srv.sv
