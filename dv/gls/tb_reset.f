tb_reset.sv
