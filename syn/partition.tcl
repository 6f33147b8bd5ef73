# Cut one layout partition out of the layout build as a standalone module (yosys -c).
# Every partition is renamed ev_part_<name> and kept as a module, the chosen one is
# flattened, and the partitions nested in it are turned into ports of it. The result is
# elaborated RTL, which the flow then synthesizes like any other design.
yosys -import

set part $::env(EV_PART_NAME)
set out $::env(EV_PART_OUT)

# Partitions as name:path pairs, the path below ev_top_layout ("." for the top itself)
array set part_path {}
foreach pair $::env(EV_PARTS) {
  lassign [split $pair :] name path
  set part_path($name) $path
}
if {![info exists part_path($part)]} {
  error "partition $part is not in EV_PARTS"
}

foreach lib $::env(EV_PART_LIBS) {
  read_liberty -lib $lib
}
read_slang {*}$::env(EV_PART_SLANG_ARGS) --keep-hierarchy --ignore-assertions --top ev_top_layout
hierarchy -top ev_top_layout
yosys proc

# Elaborated modules are named after their instance path, module$ev_top_layout.path
set modules [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"]
foreach name [array names part_path] {
  set path $part_path($name)
  set found ""
  foreach module $modules {
    if {($path eq "." && $module eq "ev_top_layout") ||
        [string match "*\$ev_top_layout.$path" $module]} {
      set found $module
    }
  }
  if {$found eq ""} {
    error "partition $name: no instance $path in the layout build"
  }
  yosys rename $found ev_part_$name
  chtype -map $found ev_part_$name
  setattr -mod -set keep_hierarchy 1 ev_part_$name
}

# Ports of each partition wired straight to a partition nested in it, with no logic in
# between. The SDC gives these pass-through wires a share of their own; the reset is one
# of them where it passes on, since it is timed like data. A port that is
# assembled from several wires (a struct, say) is joined to them by plain connections,
# which select does not follow, so these become buffers for the search only.
opt_clean -purge
design -save elaborated
insbuf
array set pass {}
foreach name [array names part_path] {
  set module ev_part_$name
  set pass($name) {}
  set wires [tee -q -s result.string select -list $module/t:ev_part_* %x1 \
    %x*:+\$_BUF_\[A,Y\] $module/x:* %i]
  foreach wire [split [string trim $wires] "\n"] {
    if {$wire ne ""} {
      lappend pass($name) [string range $wire [string length $module/] end]
    }
  }
}

design -load elaborated

# Partitions nested directly in the chosen one, by instance path below it
set nested {}
foreach name [array names part_path] {
  set path $part_path($name)
  set prefix [expr {$part_path($part) eq "." ? "" : "$part_path($part)."}]
  if {$name eq $part || ![string match $prefix* $path]} {
    continue
  }
  set direct 1
  foreach other [array names part_path] {
    set between $part_path($other)
    if {$other ne $name && $other ne $part && [string match $prefix* $between] &&
        [string match $between.* $path]} {
      set direct 0
    }
  }
  if {$direct} {
    lappend nested $name [string range $path [string length $prefix] end]
  }
}

# Pass-through ports of the chosen partition: its own, and those of its nested
# partitions under the names they get as its ports
set pass_out [open $::env(EV_PART_PASS_OUT) w]
puts $pass_out "# Pass-through ports of ev_part_$part, written by syn/partition.tcl"
if {$part ne "top"} {
  foreach port [lsort $pass($part)] {
    if {$port ne "clk_i"} {
      puts $pass_out "own $port"
    }
  }
}
foreach {name instance} $nested {
  foreach port [lsort $pass($name)] {
    if {$port ne "clk_i"} {
      puts $pass_out "nested $instance.$port"
    }
  }
}
close $pass_out

# The chosen partition, with its nested partitions turned into ports
hierarchy -top ev_part_$part
flatten
expose -evert ev_part_$part/t:ev_part_*
# A nested part takes its clock from the clock tree, not through this part. Left as an
# output, the clock gets a port buffer at placement, and clock tree synthesis then
# takes the net as built and skips it.
if {$part ne "top"} {
  foreach {name instance} $nested {
    delete -port ev_part_$part/w:$instance.clk_i
  }
}
hierarchy -top ev_part_$part
opt_clean -purge
# Small memories (FIFOs, tables below the macro threshold) go out as flops. Written as
# memories, a wide one comes back with a write port per bit, and the flow's memory
# passes then ran for over ten minutes on the wdma part without finishing.
memory_collect
memory_map
opt_clean -purge
# The Verilog writer has no form for a bitwise multiplexer
bwmuxmap

# Nothing may be left of another partition or of an unknown module
foreach module [split [string trim [tee -q -s result.string select -list-mod =*]] "\n"] {
  if {$module ne "ev_part_$part" && ![string match "*_ASAP7_*" $module] &&
      ![string match "fakeram_*" $module]} {
    error "partition $part still instantiates $module"
  }
}
write_verilog -noattr $out
