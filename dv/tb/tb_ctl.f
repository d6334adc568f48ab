-F ../../rtl/kfl.f
kfl_apb_if.sv
kfl_adc_model.sv
kfl_ctl_model_pkg.sv
tb_ctl.sv
