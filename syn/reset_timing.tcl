# Read the constraints again with the reset timed, so recovery and removal are checked on the buffered reset
# tree from the clock tree on.
set ::skf_time_reset 1
read_sdc [file join [file dirname [info script]] skf_top.sdc]
