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

# Pins of one video port's clock domain
# The top has one bit of each sync pin and one slice of the pixel bus per
# port, all chip pins. A unit built on its own with one port clock (mdp_vp or
# mdp_mon) has two kinds of pins in that domain, told apart by base name:
# - chip pins of the port, which at the top are pins of the chip: the port's
#   reset and mdp_vp's sync pins and pixel bus;
# - taps, which at the top connect a register of mdp_vp to a register of
#   mdp_mon, both on the port's clock tree: mdp_vp's outputs of its settings,
#   frame pulse, active flag, line and pair, and the matching inputs of
#   mdp_mon, whose field and pixel inputs are taken from mdp_vp's field and
#   pixel pins.
# Every other pin of a unit is in the core clock domain at the top (mdp_mon's
# results leave through its word crossing into the core domain).
set port_chip_names {i_vp_rst_n o_hsync o_vsync o_de o_field o_data}
set port_tap_names {o_port_cfg o_frame_pulse o_active o_line o_pair
                    i_port_cfg i_frame_pulse i_active i_line i_pair i_field i_data}

proc mdp_unit_pins {names} {
  set pins {}
  foreach pin [concat [all_inputs] [all_outputs]] {
    regsub {\[[0-9]+\]$} [get_full_name $pin] {} base
    if {[lsearch -exact $names $base] >= 0} {
      lappend pins $pin
    }
  }
  return $pins
}

# Chip pins of port k of num ports
proc mdp_port_pins {k num chip_names} {
  if {[llength [get_ports -quiet i_vp_clk]] == 1} {
    return [mdp_unit_pins $chip_names]
  }
  set pins {}
  foreach name {i_vp_rst_n o_vp_hsync o_vp_vsync o_vp_de o_vp_field} {
    lappend pins {*}[get_ports -quiet "$name\[$k\]"]
  }
  set data [get_ports -quiet o_vp_data*]
  set slice [expr {[llength $data] / $num}]
  for {set bit [expr {$k * $slice}]} {$bit < ($k + 1) * $slice} {incr bit} {
    lappend pins {*}[get_ports "o_vp_data\[$bit\]"]
  }
  return $pins
}

# Taps of a unit with one port clock; the top has none (its taps are nets)
proc mdp_tap_pins {tap_names} {
  if {[llength [get_ports -quiet i_vp_clk]] == 1} {
    return [mdp_unit_pins $tap_names]
  }
  return {}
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

# Reference of a unit layout's port delays
# The delays of a pin are otherwise relative to the clock edge at the clock
# port, as if the registers outside the unit had no clock tree. Once the unit
# has its own tree, every input then misses hold by the whole insertion delay
# (about 200 ps at BC), although at the top the register at the other end
# hangs on the same balanced clock tree. A layout run sets MDP_LAYOUT, and the
# delays of the core-side pins and of the taps are then taken from the clock
# at one of the unit's own registers of that clock. Chip pins keep the
# reference of the clock port, since the chip's pads are outside every tree.
proc mdp_reference {clock} {
  if {[info exists ::env(MDP_LAYOUT)] && $::env(MDP_LAYOUT)} {
    set registers [all_registers -clock [get_clocks $clock] -clock_pins]
    if {[llength $registers] > 0} {
      return [list -reference_pin [lindex $registers 0]]
    }
  }
  return {}
}

# Maximum delay of 30% of the period and minimum delay of zero on every data
# pin, against the clock of the pin's domain at the top, so that setup and
# hold are both checked at the pin
proc mdp_delays {clock max min reference pins} {
  mdp_split $pins inputs outputs
  if {[llength $inputs] > 0} {
    set_input_delay -max $max -clock $clock {*}$reference $inputs
    set_input_delay -min $min -clock $clock {*}$reference $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $max -clock $clock {*}$reference $outputs
    set_output_delay -min $min -clock $clock {*}$reference $outputs
  }
}

# Port delays
# Every data pin is timed against its own clock and is driven by a buffer. A
# unit's pins of the port domain (chip pins and taps) are timed against the
# port clock, vp_clk0 for a unit with one port clock.
set port_side {}
for {set k 0} {$k < $num_port_clocks} {incr k} {
  set pins [mdp_port_pins $k $num_port_clocks $port_chip_names]
  lappend port_side {*}$pins
  mdp_delays vp_clk$k [expr {$io_share * $port_period}] $io_min {} $pins
}
set taps [mdp_tap_pins $port_tap_names]
if {[llength $taps] > 0} {
  lappend port_side {*}$taps
  mdp_delays vp_clk0 [expr {$io_share * $port_period}] $io_min [mdp_reference vp_clk0] $taps
}

set core_side {}
foreach pin [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $pin]
  if {$name == "i_clk" || [string match "i_vp_clk*" $name]} continue
  if {[lsearch -exact $port_side $pin] < 0} {
    lappend core_side $pin
  }
}
mdp_delays core_clk [expr {$io_share * $core_period}] $io_min [mdp_reference core_clk] $core_side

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

# Clock domain crossings
# Every crossing goes through mdp_sync, mdp_pulse_sync, mdp_word_sync,
# mdp_reset_sync or mdp_afifo. Each exception below covers only paths that
# start in another clock's domain, so no path within a domain is cut, and a
# crossing that bypasses these wrappers still shows up as a failing path.
proc mdp_cell_clocks {cell} {
  foreach pin [get_pins -of_objects $cell] {
    if {[get_property $pin is_clock]} {
      return [get_property $pin clocks]
    }
  }
  return {}
}

proc mdp_other_clocks {cell} {
  set own [lmap clock [mdp_cell_clocks $cell] {get_name $clock}]
  set others {}
  foreach clock [all_clocks] {
    if {[lsearch -exact $own [get_name $clock]] < 0} {
      lappend others $clock
    }
  }
  return $others
}

proc mdp_cells {pattern regex} {
  set cells {}
  foreach cell [get_cells -quiet -hierarchical $pattern] {
    if {[regexp $regex [get_full_name $cell]]} {
      lappend cells $cell
    }
  }
  return $cells
}

set sync_names {u_a_sees_b_busy|u_a_busy_echo|u_a_sees_b_tick|u_a_tick_echo|u_b_sees_a_busy|u_b_busy_echo|u_b_sees_a_tick|u_b_tick_echo|u_dst_req|u_src_ack|u_running_sync}
set gray_names {u_rd_gray_sync|u_wr_gray_sync|u_count_sync}
set word_names {u_cfg_sync|u_evt_sync|u_uf_sync|u_result_sync}

# Group the crossing cells by the clocks of the other domains
# The cells and their clocks are all found before any exception is made,
# because each exception clears the clock propagation, and one exception is
# made per group rather than per cell.
proc mdp_group {cells} {
  set groups [dict create]
  foreach cell $cells {
    set others [mdp_other_clocks $cell]
    if {[llength $others] > 0} {
      dict lappend groups [lmap clock $others {get_name $clock}] $cell
    }
  }
  return $groups
}

set level_stages [mdp_group [mdp_cells *meta_r* "($sync_names)\[./\]meta_r"]]
set gray_stages [mdp_group [mdp_cells *meta_r* "($gray_names)\[./\]meta_r"]]
set fifo_words [mdp_group [mdp_cells *mem_r* {u_vp[./]u_fifo[./]mem_r|^u_fifo[./]mem_r|^mem_r}]]
set word_data [mdp_group [mdp_cells *src_word_r* "($word_names)\[./\]src_word_r|^src_word_r"]]

# First stage of a level synchronizer (mdp_sync in mdp_reset_sync,
# mdp_pulse_sync and the port's running flag)
# The stage samples a level that is asynchronous to it and is left to settle
# into the second stage, so the path into it is not timed.
dict for {others cells} $level_stages {
  set_false_path -from [get_clocks $others] -to $cells
}

# First stage of a Gray-code synchronizer (mdp_afifo pointers, the port's line
# count)
# The bits of a Gray code must arrive within one period of each other, so that
# the sampled code is never more than one step away from a real value. The
# paths are bounded by the core period instead of being cut.
dict for {others cells} $gray_stages {
  set_max_delay $core_period -from [get_clocks $others] -to $cells
}

# Storage of mdp_afifo, read through the read pointer
# A word is written in the same write-clock edge that advances the write
# pointer, and the read side uses it only after that pointer has passed
# three read-clock stages, so the word has at least two read-clock cycles to
# settle. The path is bounded by the core period, the shorter of the two
# periods, as for the Gray stages, so that every layout times it.
dict for {others cells} $fifo_words {
  set_max_delay $core_period -from $cells -to [get_clocks $others]
}

# Held word of mdp_word_sync (port settings, line events, the underflow count
# and the monitor's frame result)
# The word is loaded in the edge that sends the request and keeps its value
# until the request has been acknowledged. The other side captures it only
# after the request has passed its two-stage synchronizer, so the word has at
# least two cycles of the capturing clock to settle. The path is bounded by
# the core period, as above.
dict for {others cells} $word_data {
  set_max_delay $core_period -from $cells -to [get_clocks $others]
}
