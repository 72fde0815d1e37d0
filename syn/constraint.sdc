# ASAP7 times are in picoseconds
set clk_period 2604.0
create_clock -name core_clk -period $clk_period [get_ports i_clk]

set inputs  [delete_from_list [all_inputs] [get_ports i_clk]]
set outputs [all_outputs]

# Ports are registered or one gate from a register on both sides
set_input_delay  -clock core_clk -max [expr {0.40 * $clk_period}] $inputs
set_input_delay  -clock core_clk -min [expr {0.05 * $clk_period}] $inputs
set_output_delay -clock core_clk -max [expr {0.40 * $clk_period}] $outputs
set_output_delay -clock core_clk -min [expr {0.00 * $clk_period}] $outputs

# MSHR UNIT
# Port groups driven straight from a register on the other side get a smaller budget than the
# 40% above; the whole-design synthesis times these paths through both units.
if {[llength [get_ports -quiet o_fill_line*]] > 0} {
  # The banks' allocation requests leave their B2 register
  set_input_delay -clock core_clk -max [expr {0.15 * $clk_period}] \
    [get_ports {i_alloc_valid* i_alloc*}]
}
