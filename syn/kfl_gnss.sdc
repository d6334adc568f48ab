# 425 MHz, times in picoseconds
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [list psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*]
set data_outputs [all_outputs]

# apb, time scale and steering interfaces budgeted at a third of the period either side
set_input_delay -max 780 -clock clk [get_ports $data_inputs]
set_input_delay -min 50 -clock clk [get_ports $data_inputs]
set_output_delay -max 780 -clock clk $data_outputs
set_output_delay -min 50 -clock clk $data_outputs

# gnss_pps_i is asynchronous and enters a two-flop synchronizer
set_input_delay -max 0 -clock clk [get_ports gnss_pps_i]
set_input_delay -min 0 -clock clk [get_ports gnss_pps_i]
set_false_path -from [get_ports gnss_pps_i]

# rst_ni is asynchronous and only reaches the reset synchronizer
set_input_delay -max 0 -clock clk [get_ports rst_ni]
set_input_delay -min 0 -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

set_load 2 $data_outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports $data_inputs]
