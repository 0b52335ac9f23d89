# Baelo-AE timing constraints, one 64 MHz core clock
current_design bae_top

set clk_name core_clock
set clk_period 15.625
create_clock -name $clk_name -period $clk_period [get_ports clk_i]

# Jitter of the clock source, and skew left before clock tree synthesis
set_clock_uncertainty -setup 0.3 [get_clocks $clk_name]
set_clock_uncertainty -hold 0.1 [get_clocks $clk_name]

# Lane words and the fast-command line come from registers of the
# deserializer on the same clock. The maximum allows their clock-to-output
# and a wire across the chip (a quarter of the period). The minimum is a fast
# clock-to-output with the shortest wire.
set_input_delay -max 4.0 -clock $clk_name [get_ports {lane_word_i[*]}]
set_input_delay -min 0.3 -clock $clk_name [get_ports {lane_word_i[*]}]
set_input_delay -max 4.0 -clock $clk_name [get_ports fcmd_i]
set_input_delay -min 0.3 -clock $clk_name [get_ports fcmd_i]

# The I2C pins are asynchronous and meet a two-flop synchronizer first, so
# these delays only bound the wire from the pad ring (a third of the period).
# The address straps are static.
set_input_delay -max 5.0 -clock $clk_name [get_ports {scl_i sda_i}]
set_input_delay -min 0.3 -clock $clk_name [get_ports {scl_i sda_i}]
set_input_delay -max 5.0 -clock $clk_name [get_ports {i2c_address_i[*]}]
set_input_delay -min 0.3 -clock $clk_name [get_ports {i2c_address_i[*]}]

# rst_ni is asserted asynchronously and released through the reset
# synchronizer. Its delays bound the wire from the chip's reset controller.
set_input_delay -max 5.0 -clock $clk_name [get_ports rst_ni]
set_input_delay -min 0.3 -clock $clk_name [get_ports rst_ni]

# The link serializer captures the output words on the same clock edge. The
# maximum leaves a quarter of the period for its wire and setup, and the
# minimum covers its hold time of up to 0.1 ns with no credit for the wire.
set_output_delay -max 4.0 -clock $clk_name [get_ports {link_word_o[*] link_sof_o link_valid_o}]
set_output_delay -min -0.1 -clock $clk_name [get_ports {link_word_o[*] link_sof_o link_valid_o}]

# The SDA pull-down drives the pad, and the bus is far slower than the
# clock. The maximum bounds the wire to the pad ring, and the pad needs no
# hold time.
set_output_delay -max 5.0 -clock $clk_name [get_ports sda_oe_o]
set_output_delay -min 0.0 -clock $clk_name [get_ports sda_oe_o]
