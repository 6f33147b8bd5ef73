# Buffer trees for high-fanout and macro nets of a netlist that is not placed yet

# Before placement the resizer inserts no buffer (its trees follow pin locations), and
# its -pre_placement gain buffering of every net took over an hour on the full-size
# netlist, so we build the trees here. A net over limit loads or net_load_max gets a
# row of buffers with at most limit loads and buffer_load_max each, and the row is
# split again until the net is within both. A fakeram pin weighs 5 fF and any other
# input 1 fF. Clock nets stay ideal and nets from tie cells are left alone.
proc ev_buffer_fanout {limit cell} {
  set net_load_max 20.0
  set buffer_load_max 40.0
  set block [ord::get_db_block]
  set master [[ord::get_db] findMaster $cell]
  if {$master eq "NULL"} {
    error "ev_buffer_fanout: no cell $cell"
  }

  set clock_nets {}
  foreach net [sta::find_all_clk_nets] {
    dict set clock_nets $net 1
  }

  # Candidates: nets over the fanout limit, and every net into a macro
  set candidates {}
  foreach net [$block getNets] {
    if {[$net getITermCount] > $limit} {
      dict set candidates $net 1
    }
  }
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock]} {
      foreach iterm [$inst getITerms] {
        set net [$iterm getNet]
        if {$net ne "NULL" && [$iterm getIoType] eq "INPUT"} {
          dict set candidates $net 1
        }
      }
    }
  }

  set nets {}
  foreach net [dict keys $candidates] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND CLOCK}
        || [dict exists $clock_nets $net]} {
      continue
    }
    set driver [$net getFirstOutput]
    if {$driver ne "NULL" && [string match TIE* [[[$driver getInst] getMaster] getName]]} {
      continue
    }
    lappend nets $net
  }

  set buffers 0
  set split 0
  foreach net $nets {
    set first_pass 1
    while 1 {
      set loads {}
      set weights {}
      set total 0.0
      foreach iterm [$net getITerms] {
        if {[$iterm getIoType] eq "INPUT"} {
          set weight [expr {[[[$iterm getInst] getMaster] isBlock] ? 5.0 : 1.0}]
          lappend loads $iterm
          lappend weights $weight
          set total [expr {$total + $weight}]
        }
      }
      if {[llength $loads] <= $limit && $total <= $net_load_max} {
        break
      }
      if {$first_pass} {
        incr split
        set first_pass 0
      }

      # Groups in netlist order, each closed at limit loads or buffer_load_max
      set groups {}
      set group {}
      set group_load 0.0
      foreach load $loads weight $weights {
        if {[llength $group] > 0
            && ([llength $group] == $limit || $group_load + $weight > $buffer_load_max)} {
          lappend groups $group
          set group {}
          set group_load 0.0
        }
        lappend group $load
        set group_load [expr {$group_load + $weight}]
      }
      lappend groups $group

      foreach group $groups {
        incr buffers
        set buffer [odb::dbInst_create $block $master ev_fanout_buf_$buffers]
        set out [odb::dbNet_create $block ev_fanout_net_$buffers]
        [$buffer findITerm A] connect $net
        [$buffer findITerm Y] connect $out
        foreach load $group {
          $load disconnect
          $load connect $out
        }
      }
    }
  }
  puts "Fanout buffering: $split nets split, $buffers $cell inserted"
  return $buffers
}
