# ENGINE MODE REGISTERS
# The forward, backward and output units of an engine load the decoding mode at the
# same start, so their mode registers are equal, and synthesis would merge them across
# units and engines. In max-log mode that register masks every correction lookup, which
# leaves many lookup nodes functions of the mode alone. ABC then maps all of them onto
# one, in whichever unit it sits, and so joins the recursion loops and output trees of
# both engines by paths that carry no data. A keep on each unit's register stops the
# merge, so that no unit takes logic from another through the mode, as when each unit
# is synthesized alone.
# The flow sources this script in its canonicalize step.
set all_modules [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]
foreach module $all_modules {
  if {![regexp {^kfec_siso_(fwd|bwd|llr)(\$|$)} $module]} {
    continue
  }
  set registers [list "$module/w:logmap_q" %ci1 "$module/c:*" %i]
  select -assert-min 1 {*}$registers
  setattr -set keep 1 {*}$registers
}
