--timescale 1ps/1ps
../../rtl/kfl_dd_pkg.sv
../../rtl/kfl_rst_sync.sv
../../rtl/kfl_sync.sv
../../rtl/kfl_dd_cdc.sv
../../rtl/kfl_dd_hctl.sv
../../rtl/kfl_dd_tag.sv
kfl_dd_tag_model_pkg.sv
tb_dd_tag.sv
