# Flat gate-level netlist for simulation: the flow's netlist with the cells replaced by
# their functions from the libraries
yosys -import

foreach lib $::env(EV_GATE_LIBS) {
  read_liberty -ignore_miss_func $lib
}

# The clock gate has no function in the library (it is a statetable), so the project's
# model stands in for it, as for the macros. They stay instances of their own.
foreach model $::env(EV_GATE_MODELS) {
  read_verilog -sv -lib $model
}

read_verilog $::env(EV_GATE_NETLIST)
yosys rename $::env(EV_GATE_TOP) ev_top_gate
hierarchy -check -top ev_top_gate

# Verilator takes a flat netlist in a fraction of the time and memory that it needs for
# some 400,000 cell instances. Only unused wires and the aliases of the cell pins are
# removed afterwards, because the other optimizations could change how X propagates in
# Icarus.
flatten
opt_clean -purge
setattr -unset init
check -assert
write_verilog -noattr $::env(EV_GATE_OUT)
