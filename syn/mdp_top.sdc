# Murree-DPU timing constraints

set core_period 2222
set port_period 3367

# Share of a period taken outside the block by a port's driver or receiver
set io_share 0.3
set io_min 0

# Clocks
create_clock -name core_clk -period $core_period [get_ports i_clk]

set port_clock_pins [get_ports -quiet i_vp_clk*]
set num_port_clocks [llength $port_clock_pins]
foreach pin $port_clock_pins {
  set k 0
  regexp {\[(\d+)\]} [get_full_name $pin] -> k
  create_clock -name vp_clk$k -period $port_period $pin
}

# Pins of one video port
# The top has one bit of each sync pin and one slice of the pixel bus per
# port. A port unit (mdp_vp) built on its own names its port-side pins.
proc mdp_port_pins {k num} {
  if {[llength [get_ports -quiet i_vp_clk]] == 1} {
    return [get_ports -quiet {i_vp_rst_n o_hsync o_vsync o_de o_field o_data* o_port_cfg*
                              o_frame_pulse o_active o_line* o_pair*}]
  }
  set pins {}
  foreach name {i_vp_rst_n o_vp_hsync o_vp_vsync o_vp_de o_vp_field} {
    lappend pins {*}[get_ports -quiet "$name\\\[$k\\\]"]
  }
  set data [get_ports -quiet o_vp_data*]
  set slice [expr {[llength $data] / $num}]
  for {set bit [expr {$k * $slice}]} {$bit < ($k + 1) * $slice} {incr bit} {
    lappend pins {*}[get_ports "o_vp_data\\\[$bit\\\]"]
  }
  return $pins
}

proc mdp_split {pins inputs_var outputs_var} {
  upvar $inputs_var inputs
  upvar $outputs_var outputs
  set inputs {}
  set outputs {}
  foreach pin $pins {
    if {[get_property $pin direction] == "input"} {
      lappend inputs $pin
    } else {
      lappend outputs $pin
    }
  }
}

# Port delays
# Every data port is timed against its own clock and is driven by a buffer.
set port_side {}
for {set k 0} {$k < $num_port_clocks} {incr k} {
  set pins [mdp_port_pins $k $num_port_clocks]
  lappend port_side {*}$pins
  mdp_split $pins inputs outputs
  set_input_delay -max [expr {$io_share * $port_period}] -clock vp_clk$k $inputs
  set_input_delay -min $io_min -clock vp_clk$k $inputs
  set_output_delay -max [expr {$io_share * $port_period}] -clock vp_clk$k $outputs
  set_output_delay -min $io_min -clock vp_clk$k $outputs
}

set core_side {}
foreach pin [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $pin]
  if {$name == "i_clk" || [string match "i_vp_clk*" $name]} continue
  if {[lsearch -exact $port_side $pin] < 0} {
    lappend core_side $pin
  }
}
mdp_split $core_side inputs outputs
set_input_delay -max [expr {$io_share * $core_period}] -clock core_clk $inputs
set_input_delay -min $io_min -clock core_clk $inputs
set_output_delay -max [expr {$io_share * $core_period}] -clock core_clk $outputs
set_output_delay -min $io_min -clock core_clk $outputs

set data_inputs [concat [all_inputs -no_clocks]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Reset pins before placement
# Each reset pin reaches every register of its domain with no buffer until
# the layout's repair step, so its timing is not read before placement. A
# layout run sets MDP_TIME_RESETS to time it with the rest.
if {![info exists ::env(MDP_TIME_RESETS)] || !$::env(MDP_TIME_RESETS)} {
  set_false_path -from [get_ports -quiet {i_rst_n i_vp_rst_n*}]
}
