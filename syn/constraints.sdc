# Azurite-GNSS timing constraints (picoseconds)

set core_period 1880
set fe_period [expr {13 * $core_period}]

# Setup keeps 40 ps for jitter and the skew of an unbuilt clock tree. Hold needs only the skew and
# on-chip variation left once the tree is built and propagated, so it gets 10 ps; the jitter of one
# edge cancels in a same-edge hold check.
set setup_uncertainty 40
set hold_uncertainty 10

# Define the clocks
create_clock -name core_clk -period $core_period [get_ports core_clk_i]
create_clock -name fe_clk -period $fe_period [get_ports fe_clk_i]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks {core_clk fe_clk}]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks {core_clk fe_clk}]

# Group the ports by clock
set fe_inputs [get_ports {fe_rst_ni fe_valid_i fe_sample_i*}]
set core_inputs [get_ports -filter "direction == input" {core_rst_ni time_mark_i s_axil_* m_axi_*}]
set core_outputs [get_ports -filter "direction == output" {s_axil_* m_axi_* irq_o pps_o}]

# Budget 30% of the period outside the block, and at least 5% for hold
set_input_delay -max [expr {0.30 * $core_period}] -clock core_clk $core_inputs
set_input_delay -min [expr {0.05 * $core_period}] -clock core_clk $core_inputs
set_output_delay -max [expr {0.30 * $core_period}] -clock core_clk $core_outputs
set_output_delay -min [expr {-0.05 * $core_period}] -clock core_clk $core_outputs
set_input_delay -max [expr {0.30 * $fe_period}] -clock fe_clk $fe_inputs
set_input_delay -min [expr {0.05 * $fe_period}] -clock fe_clk $fe_inputs

# Cut each reset port into its own reset synchronizer (instances named u_*reset*_sync), which
# takes it asynchronously. The paths between the synchronizer's stages stay timed. A reset
# reaches the other clock domain only through the sample FIFO's handshake flags, bounded below.
set_false_path -from [get_ports {fe_rst_ni core_rst_ni}] \
  -to [get_cells -hierarchical *_reset*_sync.*]

# Bound the sample FIFO's crossings by one core period instead of cutting them: the Gray pointers,
# the hold and echo flags of its reset handshake, and the word. A pointer can change once per
# period of its own clock, and the read pointer does so in every core cycle while the sequencer
# flushes, so the bound is the core period in both directions. Every pointer bit then reaches its
# synchronizer before the next change, so the other side never sees two bits change, and a word
# settles before the write pointer that covers it passes the two synchronizer stages. Clock
# latency is left out and hold is not checked, because the phase between the clocks is unknown.
set_max_delay -ignore_clock_latency $core_period -from [get_clocks fe_clk] \
  -to [get_cells -hierarchical {*_wr_gray_sync.* *_wr_held_sync.* *_rd_echo_sync.*}]
set_max_delay -ignore_clock_latency $core_period -from [get_clocks core_clk] \
  -to [get_cells -hierarchical {*_rd_gray_sync.* *_rd_held_sync.* *_wr_echo_sync.*}]
set_max_delay -ignore_clock_latency $core_period -from [get_clocks fe_clk] \
  -through [get_pins -hierarchical *memory_q*/Q*] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks fe_clk] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks fe_clk]
