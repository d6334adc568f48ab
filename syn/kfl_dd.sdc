# 425 MHz system clock and 200 MHz helper clock, times in picoseconds
set clock_period 2353
set helper_period 5000
create_clock -name clk -period $clock_period [get_ports clk_i]
create_clock -name clk_dmtd -period $helper_period [get_ports clk_dmtd_i]
set_clock_uncertainty 50 [get_clocks {clk clk_dmtd}]

# crossings
# The clocks have no phase relation, so every path between them is bounded to
# one period of the receiving clock, without clock latency, in place of a
# check between edges. The handshake's transfer times, counted in edges, hold
# only while each crossing path arrives within one receiving cycle.
# Into the system clock the synchronizer bound is half a period: the phase
# detector judges a LOS toggle one tick after it, which holds only while bits
# launched at one helper edge settle at most one system edge apart.
set crossings [list clk clk_dmtd $helper_period $helper_period \
  clk_dmtd clk $clock_period [expr {$clock_period / 2}]]

foreach {source target bound sync_bound} $crossings {
  # held word of each kfl_dd_cdc, loaded two receiving edges or more after
  # its request reaches the synchronizer
  set_max_delay $bound -ignore_clock_latency -from [get_cells -hierarchical *.src_data_q*] \
    -to [get_clocks $target]

  # First flop of each kfl_sync that the other clock feeds: req and ack of the
  # handshakes and the helper-domain levels. The mixers match too, because
  # the input delays of dd_clk_i name clk_dmtd, and keep the tighter bound of
  # their pins below.
  set_max_delay $sync_bound -ignore_clock_latency -from [get_clocks $source] \
    -to [get_pins -hierarchical *.meta_q*/D]
}

# A synchronizer's first flop may take either value, and a held word does not
# change from its request until the receiving side has loaded it, so the
# crossings have no hold requirement.
set_false_path -hold -from [get_clocks clk] -to [get_clocks clk_dmtd]
set_false_path -hold -from [get_clocks clk_dmtd] -to [get_clocks clk]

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
