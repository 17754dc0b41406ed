# Lomma-HJP floorplan hook

# Time data pins only until the clock tree. The reset net is one unbuffered
# net to every register until the placement repair buffers it, so its recovery
# and removal checks would send the floorplan repair after paths that do not
# exist in the layout. The setting is written into the constraints of every
# later step, and pnr/cts_pre.tcl turns the checks on again.
set ::sta_recovery_removal_checks_enabled 0
puts "floorplan: recovery and removal checks off until the clock tree"

# Keep the logic behind unit outputs
# The flow removes logic whose outputs are not used before it builds the
# floorplan. In a netlist that keeps its units as modules, that logic includes
# the drivers of unit outputs that lhj_top leaves unread or that the reading
# unit ignores, and those outputs would be left undriven, so the routed unit
# could no longer be proved equal to its RTL. The step is replaced with a
# message here, which keeps a few hundred cells that drive nothing.
if {[info commands eliminate_dead_logic] ne "" && [info commands flow_eliminate_dead_logic] eq ""} {
  rename eliminate_dead_logic flow_eliminate_dead_logic
  proc eliminate_dead_logic {args} {
    puts "floorplan: the logic behind unit outputs is kept"
  }
}

# Keep the module ports that nothing reads
# A repair that rebuilds a net, such as the tie repair of this step, the
# buffer removal before global placement or the rebuffering of the placement
# and timing repairs, reconnects only the cell inputs of the net. A port
# branch with no cell input behind it is dropped, and its port is left
# without a driver: a unit output that the top leaves unread or feeds only
# into inputs that their unit ignores, or a unit input that the unit never
# reads. The unit proofs then refuse the undriven port. A tie cell whose net
# reaches a module port and a buffer that drives only such a port are
# therefore marked dont_touch, which these repairs leave whole with their
# nets. Every other such branch gets a small buffer under dont_touch on the
# far side of its port as a load, so the branch is kept while the rest of its
# net is repaired as before.
proc floorplan_reaches_port {iterm} {
  set modnet [$iterm getModNet]
  if {$modnet eq "NULL"} {
    return 0
  }
  return [expr {[llength [$modnet getModBTerms]] + [llength [$modnet getModITerms]] > 0}]
}

proc floorplan_fanout {net} {
  return [expr {[llength [$net getITerms]] - 1 + [llength [$net getBTerms]]}]
}

# List the module nets beyond the ports of a module net, each with the port
# that leads there, leaving out the given port
proc floorplan_beyond {modnet skip} {
  set found {}
  foreach moditerm [$modnet getModITerms] {
    set port [$moditerm getChildModBTerm]
    if {$moditerm ne $skip && $port ne "NULL" && [$port getModNet] ne "NULL"} {
      lappend found [list [$port getModNet] $port]
    }
  }
  foreach modbterm [$modnet getModBTerms] {
    set pin [$modbterm getParentModITerm]
    if {$modbterm ne $skip && $pin ne "NULL" && [$pin getModNet] ne "NULL"} {
      lappend found [list [$pin getModNet] $pin]
    }
  }
  return $found
}

# Tell whether a module net reaches a cell input or an output of the block,
# without going back through the given port
proc floorplan_branch_read {modnet skip} {
  foreach iterm [$modnet getITerms] {
    if {[$iterm isInputSignal]} {
      return 1
    }
  }
  foreach bterm [$modnet getBTerms] {
    if {[$bterm getIoType] eq "OUTPUT"} {
      return 1
    }
  }
  foreach next [floorplan_beyond $modnet $skip] {
    if {[floorplan_branch_read {*}$next]} {
      return 1
    }
  }
  return 0
}

# Find the flat net of a module net
proc floorplan_flat_net {modnet skip} {
  foreach term [concat [$modnet getITerms] [$modnet getBTerms]] {
    return [$term getNet]
  }
  foreach next [floorplan_beyond $modnet $skip] {
    set net [floorplan_flat_net {*}$next]
    if {$net ne "NULL"} {
      return $net
    }
  }
  return "NULL"
}

proc floorplan_keep_port_drivers {} {
  set ties {}
  foreach variable {TIELO_CELL_AND_PORT TIEHI_CELL_AND_PORT} {
    dict set ties [lindex $::env($variable) 0] [lindex $::env($variable) 1]
  }
  set buffers {}
  foreach cell [get_lib_cells -filter "is_buffer==1" */*] {
    dict set buffers [get_name $cell] 1
  }
  set block [ord::get_db_block]

  # Mark the ties and buffers
  set kept_ties 0
  set repaired_ties 0
  set kept_buffers 0
  set widest_tie -1
  set widest_tie_net ""
  foreach inst [$block getInsts] {
    set master [[$inst getMaster] getName]
    if {[dict exists $ties $master]} {
      set iterm [$inst findITerm [dict get $ties $master]]
      if {![floorplan_reaches_port $iterm]} {
        incr repaired_ties
        continue
      }
      $inst setDoNotTouch 1
      incr kept_ties
      set fanout [floorplan_fanout [$iterm getNet]]
      if {$fanout > $widest_tie} {
        set widest_tie $fanout
        set widest_tie_net [[$iterm getNet] getName]
      }
    } elseif {[dict exists $buffers $master]} {
      foreach iterm [$inst getITerms] {
        if {[$iterm isOutputSignal] && [floorplan_reaches_port $iterm]
            && [floorplan_fanout [$iterm getNet]] == 0} {
          $inst setDoNotTouch 1
          incr kept_buffers
        }
      }
    }
  }

  # Give every other port branch that nothing reads a load of its own
  set load_master ""
  foreach name [lsort [dict keys $buffers]] {
    set master [[ord::get_db] findMaster $name]
    if {$master eq "NULL"} {
      continue
    }
    set usable 1
    foreach pattern $::env(DONT_USE_CELLS) {
      if {[string match $pattern $name]} {
        set usable 0
      }
    }
    set area [expr {[$master getWidth] * [$master getHeight]}]
    if {$usable && ($load_master eq "" || $area < $load_area)} {
      set load_master $master
      set load_area $area
    }
  }
  foreach mterm [$load_master getMTerms] {
    if {[$mterm getSigType] eq "SIGNAL" && [$mterm getIoType] eq "INPUT"} {
      set load_input [$mterm getName]
    }
  }
  set top [$block getTopModule]
  set loads 0
  set widest_net -1
  set widest_net_name ""
  foreach modinst [$block getModInsts] {
    foreach moditerm [$modinst getModITerms] {
      set port [$moditerm getChildModBTerm]
      if {$port eq "NULL"} {
        continue
      }
      set outer [$moditerm getModNet]
      set inner [$port getModNet]
      if {[$port getIoType] eq "OUTPUT"} {
        set far $outer
        set far_port $moditerm
        set module [$modinst getParent]
      } else {
        set far $inner
        set far_port $port
        set module [$modinst getMaster]
      }
      if {$far ne "NULL" && [floorplan_branch_read $far $far_port]} {
        continue
      }
      set net "NULL"
      if {$inner ne "NULL"} {
        set net [floorplan_flat_net $inner $port]
      }
      if {$net eq "NULL" && $outer ne "NULL"} {
        set net [floorplan_flat_net $outer $moditerm]
      }
      if {$net eq "NULL"} {
        continue
      }
      set driver "NULL"
      foreach iterm [$net getITerms] {
        if {[$iterm isOutputSignal]} {
          set driver [$iterm getInst]
        }
      }
      if {$driver eq "NULL" || [$driver isDoNotTouch]} {
        continue
      }

      # Place the load on the far side of the port, in that side's module
      incr loads
      set name "port_load_$loads"
      if {$module ne $top} {
        set name "[[$module getModInst] getHierarchicalName]/$name"
      }
      set inst [odb::dbInst_create $block $load_master $name]
      if {$module ne $top} {
        $module addInst $inst
      }
      set fanout [floorplan_fanout $net]
      if {$fanout > $widest_net} {
        set widest_net $fanout
        set widest_net_name [$net getName]
      }
      [$inst findITerm $load_input] connect $net
      $inst setDoNotTouch 1
    }
  }

  # Report what is kept
  puts "floorplan: $kept_ties tie cells reach a module port and are kept, $repaired_ties are left to the repair"
  if {$kept_ties > 0} {
    puts "floorplan: the largest kept tie has a fanout of $widest_tie (net $widest_tie_net)"
  }
  puts "floorplan: $kept_buffers buffers drive only a module port and are kept"
  puts "floorplan: $loads other port branches that nothing reads get a dont_touch [$load_master getName] as their load"
  if {$loads > 0} {
    puts "floorplan: the largest of their nets has a fanout of $widest_net before the load (net $widest_net_name)"
  }
}
floorplan_keep_port_drivers
