# 425 MHz system clock and 200 MHz helper clock, times in picoseconds
set clock_period 2353
set helper_period 5000
create_clock -name clk -period $clock_period [get_ports clk_i]
create_clock -name clk_dmtd -period $helper_period [get_ports clk_dmtd_i]
set_clock_uncertainty 50 [get_clocks {clk clk_dmtd}]

# the domains meet only through synchronizers and four-phase handshakes whose
# data are held stable while the request is seen
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks clk_dmtd]

set data_inputs [list psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*]
set data_outputs [all_outputs]

# apb and dac interfaces budgeted at a third of the period either side
set_input_delay -max 780 -clock clk [get_ports $data_inputs]
set_input_delay -min 50 -clock clk [get_ports $data_inputs]
set_output_delay -max 780 -clock clk $data_outputs
set_output_delay -min 50 -clock clk $data_outputs

# the sampled clocks are asynchronous data into the mixer flops; the maximum
# delay keeps the pin-to-mixer paths short so the channels stay matched
set_input_delay -max 0 -clock clk_dmtd [get_ports dd_clk_i*]
set_input_delay -min 0 -clock clk_dmtd [get_ports dd_clk_i*]
set_max_delay 400 -from [get_ports dd_clk_i*]

# The mixers may sample at any instant, so the sampled clocks have no hold
# requirement. A hold check against the helper clock's tree would pad each
# path with a chain of buffers about 300 ps long at the slow corner.
set_false_path -hold -from [get_ports dd_clk_i*]

# resets are asynchronous and only reach the reset synchronizers
set_input_delay -max 0 -clock clk [get_ports rst_ni]
set_input_delay -min 0 -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
set_input_delay -max 0 -clock clk_dmtd [get_ports rst_dmtd_ni]
set_input_delay -min 0 -clock clk_dmtd [get_ports rst_dmtd_ni]
set_false_path -from [get_ports rst_dmtd_ni]

set_load 2 $data_outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $data_inputs]
