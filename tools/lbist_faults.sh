#!/bin/bash
# Synthesis for the logic BIST fault grading: lbist_faults.sh FILE_LIST OUTPUT_FOLDER
exec gatesyn tools/lbist_faults.tcl "$@"
