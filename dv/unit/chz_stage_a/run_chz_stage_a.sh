#!/bin/sh
# Usage: run_chz_stage_a.sh <test name> <seed>
# The simulator notes $finish after the verdict, so that line is left out.
name=$1
seed=$2
log=build/unit-chz_stage_a/$name.log
timeout 600 build/unit-chz_stage_a/Vtb_chz_stage_a +seed="$seed" +test="$name" +verilator+quiet >"$log" 2>&1
status=$?
grep -v 'Verilog \$finish' "$log"
exit $status
