# usage: laypnr -exit -no_init -no_splash tools/synth_model.tcl, with the environment
#   GD_MODEL_LIBS (Liberty files, cell libraries first), GD_MODEL_NETLIST, GD_MODEL_TOP,
#   GD_MODEL_SDC and GD_MODEL_OUT
# Writes a Liberty timing model of one synthesized module: setup and hold of every input
# and clock to output of every output, taken from the netlist under the constraints.

foreach name {GD_MODEL_LIBS GD_MODEL_NETLIST GD_MODEL_TOP GD_MODEL_SDC GD_MODEL_OUT} {
  if {![info exists env($name)] || $env($name) eq ""} {
    puts stderr "synth_model.tcl: $name is not set"
    exit 1
  }
}

foreach lib $env(GD_MODEL_LIBS) { read_liberty $lib }
read_verilog $env(GD_MODEL_NETLIST)
link_design $env(GD_MODEL_TOP)
read_sdc $env(GD_MODEL_SDC)

write_timing_model -library_name $env(GD_MODEL_TOP)_model -cell_name $env(GD_MODEL_TOP) \
  $env(GD_MODEL_OUT)

# the ends nearest to the clock as this timer sees them, for the log
report_checks -path_delay max -format end -group_path_count 4
