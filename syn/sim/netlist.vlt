`verilator_config

// Every unit of the netlist is verilated and compiled as a block of its own. Flattened into one
// module of 300,000 cells, the design did not get through verilation in 25 minutes.
hier_block -module "*$inu_top.*"
