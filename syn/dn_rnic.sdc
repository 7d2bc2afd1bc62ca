# -----------------------------------------------------------------------------
# dn_rnic.sdc
# Timing constraints of the engine and its units
# -----------------------------------------------------------------------------

# =============================================================================
# Clock
# =============================================================================
# Picoseconds and femtofarads, as in the cell libraries. The uncertainty is
# the jitter of the clock source, which setup alone sees.
set clock_period       3125
set clock_jitter       50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $clock_jitter [get_clocks clk]

# =============================================================================
# Port budgets
# =============================================================================
# Shares of the period taken by the logic on the far side of a port. The max
# share is its latest input arrival and its output setup need, and the min
# share its earliest input change and the output hold it needs.

# Outside logic, as the interface specification states it
set outside_max_share  0.40
set outside_min_share  0.00

# A neighbouring unit, seen only when a unit is built alone. The two sides of
# a boundary take half the period each, so a path passed at both sides fits
# one cycle. The far side may be a flop with no logic after it, so its
# minimum delay is zero, which leaves the hold margin to this side.
set unit_max_share     0.50
set unit_min_share     0.00

# Top-level interfaces, found by name, so a unit built alone may have none
#                      pattern          max share           min share
set port_groups [list \
    [list              s_axil_*         $outside_max_share  $outside_min_share] \
    [list              m_axi_*          $outside_max_share  $outside_min_share] \
    [list              m_axis_tx_*      $outside_max_share  $outside_min_share] \
    [list              s_axis_rx_*      $outside_max_share  $outside_min_share] \
]

# =============================================================================
# Port delays
# =============================================================================
# Every data port first gets the unit budget, then the interfaces of the top
# override theirs. The synchronous reset comes from the register of the
# reset synchronizer outside the block.
set data_inputs        [all_inputs -no_clocks]
set data_outputs       [all_outputs]

set_input_delay  -clock clk -max [expr {$unit_max_share * $clock_period}] $data_inputs
set_input_delay  -clock clk -min [expr {$unit_min_share * $clock_period}] $data_inputs
set_output_delay -clock clk -max [expr {$unit_max_share * $clock_period}] $data_outputs
set_output_delay -clock clk -min [expr {$unit_min_share * $clock_period}] $data_outputs

foreach group $port_groups {
    set pattern        [lindex $group 0]
    set max_delay      [expr {[lindex $group 1] * $clock_period}]
    set min_delay      [expr {[lindex $group 2] * $clock_period}]

    # Ports of the group, by direction
    set group_inputs   {}
    set group_outputs  {}
    foreach port $data_inputs {
        if {[string match $pattern [get_full_name $port]]} {
            lappend group_inputs $port
        }
    }
    foreach port $data_outputs {
        if {[string match $pattern [get_full_name $port]]} {
            lappend group_outputs $port
        }
    }

    if {[llength $group_inputs] > 0} {
        set_input_delay  -clock clk -max $max_delay $group_inputs
        set_input_delay  -clock clk -min $min_delay $group_inputs
    }
    if {[llength $group_outputs] > 0} {
        set_output_delay -clock clk -max $max_delay $group_outputs
        set_output_delay -clock clk -min $min_delay $group_outputs
    }
}

# =============================================================================
# Reset before placement
# =============================================================================
# The reset net is one unbuffered net until placement builds its tree, so
# synthesis leaves it untimed and the layout flow, which sets
# DN_TIME_RESET, times it as data with the port budget above.
if {![info exists ::env(DN_TIME_RESET)]} {
    set_false_path -from [get_ports rst]
}

# =============================================================================
# Drive and load
# =============================================================================
# Outputs see about four buffer inputs of the receiving block
set driving_cell       BUFx2_ASAP7_75t_R
set driving_pin        Y
set output_load        4.0

set_driving_cell -lib_cell $driving_cell -pin $driving_pin $data_inputs
set_load $output_load $data_outputs
