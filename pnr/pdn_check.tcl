# Lomma-HJP macro supply check

# Count the grid's vias over each macro for each supply net
# The macro grid joins the macros' M4 supply pins to the M5 straps above, so
# a macro that no M4 to M5 via lands on is not supplied.
set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set failures 0
foreach net_name {VDD VSS} {
  set net [$block findNet $net_name]
  if {$net eq "NULL"} {
    utl::error FLW 711 "supply net $net_name is missing"
  }
  set centres {}
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {![$box isVia]} {
        continue
      }
      set via [$box getBlockVia]
      if {$via eq "NULL"} {
        set via [$box getTechVia]
      }
      if {[[$via getBottomLayer] getName] eq "M4"} {
        lappend centres [list [expr {([$box xMin] + [$box xMax]) / 2}] [expr {([$box yMin] + [$box yMax]) / 2}]]
      }
    }
  }
  set fewest ""
  foreach inst $macros {
    set bbox [$inst getBBox]
    set count 0
    foreach centre $centres {
      lassign $centre x y
      if {$x > [$bbox xMin] && $x < [$bbox xMax] && $y > [$bbox yMin] && $y < [$bbox yMax]} {
        incr count
      }
    }
    if {$count == 0} {
      puts "supply check: no $net_name via over [$inst getName]"
      incr failures
    }
    if {$fewest eq "" || $count < $fewest} {
      set fewest $count
    }
  }
  puts "supply check: $net_name reaches [llength $macros] macros, at least $fewest vias each"
}
if {$failures > 0} {
  utl::error FLW 712 "$failures macro supply connections missing"
}

# Check that each supply net's shapes are joined
foreach net_name {VDD VSS} {
  check_power_grid -net $net_name -floorplanning
}
