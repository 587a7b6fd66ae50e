# Synthesis with stages

# Wrap synthesize so that the synthesis script also writes its stages
# The equivalence checker takes the stages as hints, and the synthesis script stays the one
# that make synth runs.
rename synthesize synthesize_plain
proc synthesize {args} {
  synthesize_plain -stages $::env(SYNTH_STAGES) {*}$args
}

# Run the synthesis script
source [file join [file dirname [info script]] synth.tcl]
