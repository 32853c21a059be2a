`verilator_config

// rtl only, not the testbench or the macro models
coverage_off -file "*dv/*"
coverage_off -file "*rtl/sim/*"

// testbench and assertions
// The testbench mixes int with narrower vectors on purpose, and Verilator renames a name that is
// a C++ keyword. Neither concerns the RTL, which make lint checks with -Wall.
lint_off -rule WIDTH -file "*dv/*"
lint_off -rule SYMRSVDWORD -file "*dv/*"

// rtl under the unit testbenches
// A depth of exactly 2**ADDR_WIDTH (the flop variant of the unit test) makes the range check
// always true. The shipped builds never use that depth, and make lint checks them.
lint_off -rule WIDTHEXPAND -file "*rtl/lib/gd_ram_1rw.v" -match "*'s_addr'*"
