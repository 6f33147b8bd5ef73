# Buffer trees for high-fanout nets of a netlist that is not placed yet

# The resizer builds its buffer trees from pin locations, so before placement plain
# repair_design finds the fanout and slew violations but inserts no buffer, and its
# -pre_placement gain buffering sizes every net of the design, which took over an hour
# on the full-size netlist. We build the trees ourselves instead. Each signal net with
# more than limit loads gets a row of buffers of one cell, limit loads each, and the
# row is split again until the net itself has no more than limit loads. Clock nets
# stay ideal and nets from tie cells are left alone.
proc ev_buffer_fanout {limit cell} {
  set block [ord::get_db_block]
  set master [[ord::get_db] findMaster $cell]
  if {$master eq "NULL"} {
    error "ev_buffer_fanout: no cell $cell"
  }

  set clock_nets {}
  foreach net [sta::find_all_clk_nets] {
    dict set clock_nets $net 1
  }

  set nets {}
  foreach net [$block getNets] {
    if {[$net getITermCount] <= $limit || [$net isSpecial]
        || [$net getSigType] in {POWER GROUND CLOCK} || [dict exists $clock_nets $net]} {
      continue
    }
    set driver [$net getFirstOutput]
    if {$driver ne "NULL" && [string match TIE* [[[$driver getInst] getMaster] getName]]} {
      continue
    }
    lappend nets $net
  }

  set buffers 0
  foreach net $nets {
    while 1 {
      set loads {}
      foreach iterm [$net getITerms] {
        if {[$iterm getIoType] eq "INPUT"} {
          lappend loads $iterm
        }
      }
      if {[llength $loads] <= $limit} {
        break
      }
      for {set first 0} {$first < [llength $loads]} {incr first $limit} {
        incr buffers
        set buffer [odb::dbInst_create $block $master ev_fanout_buf_$buffers]
        set out [odb::dbNet_create $block ev_fanout_net_$buffers]
        [$buffer findITerm A] connect $net
        [$buffer findITerm Y] connect $out
        foreach load [lrange $loads $first [expr {$first + $limit - 1}]] {
          $load disconnect
          $load connect $out
        }
      }
    }
  }
  puts "Fanout buffering: [llength $nets] nets over $limit loads, $buffers $cell inserted"
  return $buffers
}
