foreach lib $::env(KFEC_POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(KFEC_NETLIST)
link_design $::env(KFEC_TOP)
read_sdc $::env(KFEC_ROOT)/syn/constraint.sdc

set activity $::env(KFEC_ACTIVITY)
if {[file extension $activity] eq ".saif"} {
  read_saif -scope $::env(KFEC_SCOPE) $activity
} else {
  read_vcd -scope $::env(KFEC_SCOPE) $activity
}

report_activity_annotation
report_power -digits 6
