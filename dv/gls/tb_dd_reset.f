--timescale 1ps/1ps
tb_dd_reset.sv
