SYNTH_CMD = gatesyn tools/synth.tcl
