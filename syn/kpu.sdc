# CLOCK
# Times are in ps and loads in fF, the units of the ASAP7 libraries.
set clock_period 2353
create_clock -name clk -period $clock_period [get_ports clk]

# PORT GROUPS
set apb_inputs [get_ports {s_apb_psel s_apb_penable s_apb_pwrite \
  s_apb_paddr[*] s_apb_pwdata[*] s_apb_pstrb[*] s_apb_pprot[*]}]
set sync_inputs [get_ports {rst_n droop_margin[*] activity[*] m_clk_ack[*]}]
set synchronized_inputs [get_ports {prochot_n_i pwrbrk_n_i vrhot_n_i[*] m_vr_ack[*] \
  sensor_toggle[*] vr_imon_toggle[*]}]
set bundled_inputs [get_ports {sensor_code[*] vr_imon[*]}]
set async_inputs [concat $synchronized_inputs $bundled_inputs]
set apb_outputs [get_ports {s_apb_prdata[*] s_apb_pready s_apb_pslverr}]
set core_outputs [get_ports {irq prochot_n_oe thermtrip_n m_vr_vid[*] \
  m_vr_req[*] m_clk_ratio[*] core_clk_en[*] core_skip[*]}]

# INPUT DELAYS
# The APB bridge and the core-side sources launch from flops on clk. The
# APB address and data decode in the first cycle, so they get the larger
# share of the period. The asynchronous pins get delays as well, so that
# every input has a minimum and a maximum, and their exceptions follow below.
set_input_delay -clock clk -max 800 $apb_inputs
set_input_delay -clock clk -min 50 $apb_inputs
set_input_delay -clock clk -max 600 $sync_inputs
set_input_delay -clock clk -min 50 $sync_inputs
set_input_delay -clock clk -max 600 $async_inputs
set_input_delay -clock clk -min 50 $async_inputs

# OUTPUT DELAYS
set_output_delay -clock clk -max 800 $apb_outputs
set_output_delay -clock clk -min -50 $apb_outputs
set_output_delay -clock clk -max 600 $core_outputs
set_output_delay -clock clk -min -50 $core_outputs

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \
  [concat $apb_inputs $sync_inputs $async_inputs]
set_load 2.0 [concat $apb_outputs $core_outputs]

# ASYNCHRONOUS INPUTS
# These pins change with no relation to clk and reach only the first flop of
# a two-flop synchronizer, so no path from them is timed.
set_false_path -from $synchronized_inputs

# BUNDLED CODES
# sensor_code and vr_imon are not synchronized. Each code settles at the pins
# before its toggle, and the flop that the synchronized toggle enables loads
# it on the third edge after the toggle reaches the synchronizer, at least
# two periods later. We bound the code's path to one period, input delay
# included and clock latency left out, which keeps the other period for the
# capture flop's setup and the clock skew between it and the synchronizer.
set_max_delay -ignore_clock_latency $clock_period -from $bundled_inputs
