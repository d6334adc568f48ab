[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 60
multiclock on

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS kfl_dd_pkg.sv kfl_sync.sv kfl_rst_sync.sv kfl_dd_cdc.sv kfl_dd_hctl.sv fv_dd_cdc.sv --top fv_dd_cdc
prep -top fv_dd_cdc
select -assert-min 1 fv_dd_cdc/w:gclk %co:+[CLK] fv_dd_cdc/w:gclk %d
formalff -clk2ff fv_dd_cdc/w:gclk %co:+[CLK] fv_dd_cdc/w:gclk %d

[files]
../rtl/kfl_dd_pkg.sv
../rtl/kfl_sync.sv
../rtl/kfl_rst_sync.sv
../rtl/kfl_dd_cdc.sv
../rtl/kfl_dd_hctl.sv
fv_dd_cdc.sv
