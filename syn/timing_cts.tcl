set nks_stage cts
source [file join [file dirname [info script]] corner_timing.tcl]
