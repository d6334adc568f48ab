--timescale 1ps/1ps
tb_gnss_reset.sv
