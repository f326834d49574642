`verilator_config
// The package holds constants for every unit; each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/inu_pkg.sv"
// Assertions use the asynchronous reset in disable iff, which Verilator counts as a synchronous use.
lint_off -rule SYNCASYNCNET
// The stand-in models of the PDK's RAM macros sit in one file, one module per macro.
lint_off -rule DECLFILENAME -file "*/fakeram_models.sv"
