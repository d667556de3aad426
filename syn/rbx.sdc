# Ratchaburi-XPDR timing constraints, 64 MHz single clock

set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.3 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# ADC samples of both uplink channels
set adc_in [get_ports {adc_data[*] adc1_data[*]}]
set_input_delay -clock clk -max 5.0 $adc_in
set_input_delay -clock clk -min 1.0 $adc_in

# APB requests and AXI4-Stream ready
set apb_in [get_ports {paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*] tc_tready tc1_tready}]
set_input_delay -clock clk -max 6.0 $apb_in
set_input_delay -clock clk -min 0.5 $apb_in

# Resets, PPS and telemetry data are asynchronous and pass synchronizers
# inside the block. They still get delays so that every port is timed.
set async_in [get_ports {rst_n presetn pps tm_data}]
set_input_delay -clock clk -max 5.0 $async_in
set_input_delay -clock clk -min 0.5 $async_in

# DAC word
set_output_delay -clock clk -max 4.0 [get_ports {dac_data[*]}]
set_output_delay -clock clk -min -0.5 [get_ports {dac_data[*]}]

# APB responses, AXI4-Stream and slow outputs
set other_out [get_ports {prdata[*] pready pslverr irq tc_tdata[*] tc_tvalid tc_bit tc_clk tc_lock tm_clk agc_gain[*]
    tc1_tdata[*] tc1_tvalid tc1_bit tc1_clk tc1_lock agc1_gain[*]}]
set_output_delay -clock clk -max 6.0 $other_out
set_output_delay -clock clk -min -0.5 $other_out

# port loading
set_input_transition 0.2 [all_inputs]
set_load 0.02 [all_outputs]

# exceptions of the reset-assertion paths
source [file join [file dirname [info script]] rbx_reset.sdc]
