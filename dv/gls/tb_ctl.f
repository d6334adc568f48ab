../tb/kfl_apb_if.sv
../tb/kfl_adc_model.sv
../tb/kfl_ctl_model_pkg.sv
../tb/tb_ctl.sv
