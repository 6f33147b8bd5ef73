# Synthesized netlist to a flat simulation netlist of generic gates and flops
yosys -import

foreach lib $::env(EV_GATE_LIBS) {
  read_liberty -ignore_miss_func $lib
}

# The clock gate has no function in the library (it is a statetable), and the macros
# have none, so all three come in as black boxes and the project's models stand in
read_verilog -lib -sv {*}$::env(EV_GATE_MODELS)

read_verilog $::env(EV_GATE_NETLIST)
hierarchy -check -top $::env(EV_GATE_TOP)
flatten -noscopeinfo
opt_clean -purge

# The simulations start from X, so no net or flop may carry an initial value
setattr -unset init
yosys rename $::env(EV_GATE_TOP) ev_top_gate
check -assert
tee -o $::env(EV_GATE_OUT).stat stat
write_verilog -noattr $::env(EV_GATE_OUT)
