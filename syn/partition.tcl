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

# The chosen partition, with its nested partitions turned into ports
hierarchy -top ev_part_$part
flatten
expose -evert ev_part_$part/t:ev_part_*
hierarchy -top ev_part_$part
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
