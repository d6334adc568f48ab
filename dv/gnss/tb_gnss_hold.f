--timescale 1ps/1ps
-F ../../rtl/kfl_gnss.f
../tb/kfl_apb_if.sv
kfl_gnss_plant_pkg.sv
kfl_gnss_edge_pkg.sv
tb_gnss_hold.sv
