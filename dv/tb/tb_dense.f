-F ../../rtl/kfl.f
kfl_apb_if.sv
kfl_adc_model.sv
tb_dense.sv
