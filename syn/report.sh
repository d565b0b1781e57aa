#!/usr/bin/env bash
set -euo pipefail

work=$1
variant=$2
top=${3:-tic_top}
results=$work/results/asap7/$top/$variant
reports=$work/reports/asap7/$top/$variant
out=$work/summary.txt

for f in "$results/1_2_yosys.v" "$results/1_synth.sdc" "$reports/synth_stat.txt"; do
  [[ -f $f ]] || { echo "report: $f is missing"; exit 1; }
done

case $top in
  tic_eq_*) config=syn/eq.mk ;;
  *) config=syn/config.mk ;;
esac
lib_files=$(make -s --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$(pwd)/$config" \
  WORK_HOME="$work" FLOW_VARIANT="$variant" EQ_TOP="$top" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
[[ -n $lib_files ]] || { echo "report: the flow gave no Liberty files"; exit 1; }

# cells per module, from the hierarchical statistics
{
  echo "cells per module"
  awk '/^=== .* ===$/ { module = $2 }
       / cells$/ && module != "" {
         printf "%-45s %8d\n", module == "design" ? "total" : module, $1; module = ""
       }' "$reports/synth_stat.txt"
  echo
  echo "RAM macros"
  # a run without kept modules has no hierarchy section, and its one module lists the macros
  if grep -q '=== design hierarchy ===' "$reports/synth_stat.txt"; then
    sed -n '/=== design hierarchy ===/,$p' "$reports/synth_stat.txt"
  else
    cat "$reports/synth_stat.txt"
  fi | awk '$NF ~ /^fakeram/ { printf "%-45s %8d\n", $NF, $1 }'
  echo
} >"$out"

# a top without a list here is reported as one unit
case $top in
  tic_top)
    units="tic_coef:u_coef tic_ingest:u_ingest tic_diff:u_diff tic_stats:u_stats"
    units+=" tic_qual:u_qual tic_loop:u_loop tic_regs:u_regs"
    units+=" tic_est_ctrl:u_stats/u_est_ctrl tic_est_fft:u_stats/u_est_fft"
    units+=" tic_est_xspec:u_stats/u_est_xspec tic_est_weight:u_stats/u_est_weight"
    ;;
  tic_eq_top)
    units="tic_eq_regs:u_regs tic_eq_coef:u_coef tic_eq_in:u_in tic_eq_basis:u_basis"
    units+=" tic_eq_apply:u_apply"
    ;;
  *) units="$top:" ;;
esac
TIC_LIB_FILES=$lib_files TIC_NETLIST=$results/1_2_yosys.v TIC_TOP=$top \
  TIC_SDC=$results/1_synth.sdc TIC_UNITS=$units \
  sta -no_init -no_splash -exit syn/sta.tcl 2>&1 | grep -v -E '^Warning 1212|STA-1111' >>"$out"
cat "$out"
