set nks_stage final
source [file join [file dirname [info script]] corner_timing.tcl]
