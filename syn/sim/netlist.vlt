`verilator_config

// Every unit of the netlist is verilated and compiled as a block of its own. Built in one
// piece, the netlist did not get through verilation in 25 minutes.
hier_block -module "*$inu_top.*"
