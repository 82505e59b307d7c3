#!/usr/bin/env bash
# Figures of make pnr (syn/syn.mk) as `name: value` lines: per layout unit the sign-off
# report's figures (syn/syn.mk, SYN_SIGNOFF_TCL), its hold check through the ports
# (syn/port_hold.tcl: worst hold slack from the inputs and to the outputs at WC and BC, the
# largest minimum input and output delay, the ports without a minimum) and the unit's cells
# after synthesis, then the totals, the count of units whose flow finished and of those that
# pass. Exits 1 when a unit has no report, a figure or the port section is missing or not a
# number, a unit fails its sign-off, or a unit is past the cell limit.
# Usage: pnr_report.sh <pnr folder> <cell limit> <unit>...
set -u
dir=$1
limit=$2
shift 2
figures="wc_setup_wns_ps wc_hold_wns_ps bc_setup_wns_ps bc_hold_wns_ps drc_violations \
unrouted_nets cells macros area_um2 die_um2"
fail=0
done=0
passed=0
total_cells=0
total_area=0
for unit in "$@"; do
  rpt=$dir/$unit/reports/asap7/$unit/base/signoff.rpt
  stat=$dir/netlist/$unit.v.stat
  synth=$(awk '/ cells$/ { n = $1 } END { print n }' "$stat" 2> /dev/null)
  if [[ ! $synth =~ ^[0-9]+$ ]]; then
    echo "pnr_${unit}_synth_cells: missing"
    fail=1
  else
    echo "pnr_${unit}_synth_cells: $synth"
    if (( synth > limit )); then
      echo "pnr: $unit has $synth cells after synthesis, past the limit of $limit"
      fail=1
    fi
  fi
  if [[ ! -f $rpt ]]; then
    echo "pnr_${unit}_signoff: missing"
    fail=1
    continue
  fi
  for f in $figures; do
    v=$(sed -n "s/^$f: //p" "$rpt" | head -n 1)
    if [[ ! $v =~ ^-?[0-9]+$ ]]; then
      echo "pnr_${unit}_$f: ${v:-missing}"
      fail=1
      continue
    fi
    echo "pnr_${unit}_$f: $v"
    case $f in
      cells) total_cells=$((total_cells + v)) ;;
      area_um2) total_area=$((total_area + v)) ;;
    esac
  done
  # The port hold section: "<scene> hold from inputs: <n> ports, worst slack <s> ps, ..." and
  # "port minimum input delay: largest <d> ps (limit <l> ps), <u> ports without a minimum".
  for scene in WC BC; do
    for side in "from inputs:in" "to outputs:out"; do
      f=$(echo "$scene" | tr 'A-Z' 'a-z')_hold_${side##*:}_wns_ps
      v=$(sed -n "s/^$scene hold ${side%%:*}: .*worst slack \([^ ]*\) ps.*/\1/p" "$rpt" |
        head -n 1)
      [[ $v =~ ^-?[0-9]+$ ]] || fail=1
      echo "pnr_${unit}_$f: ${v:-missing}"
    done
  done
  for side in input output; do
    line=$(sed -n "s/^port minimum $side delay: //p" "$rpt" | head -n 1)
    v=$(echo "$line" | sed -n 's/^largest \([^ ]*\) ps.*/\1/p')
    u=$(echo "$line" | sed -n 's/.*, \([0-9]*\) ports without a minimum$/\1/p')
    l=$(echo "$line" | sed -n 's/.*(limit \([^ ]*\) ps).*/\1/p')
    if [[ $v =~ ^-?[0-9]+$ && $u =~ ^[0-9]+$ && $l =~ ^-?[0-9]+$ ]]; then
      if (( v > l )); then
        echo "pnr: $unit: a minimum $side delay of $v ps, above the limit of $l ps"
        fail=1
      fi
    else
      fail=1
    fi
    echo "pnr_${unit}_port_min_${side}_delay_ps: ${v:-missing}"
    echo "pnr_${unit}_ports_without_min_${side}_delay: ${u:-missing}"
    [[ ! $u =~ ^[0-9]+$ ]] || (( u == 0 )) || fail=1
  done
  done=$((done + 1))
  verdict=$(sed -n 's/^verdict: //p' "$rpt" | head -n 1)
  echo "pnr_${unit}_verdict: ${verdict:-missing}"
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
  else
    fail=1
  fi
done
echo "pnr_total_cells: $total_cells"
echo "pnr_total_area_um2: $total_area"
echo "pnr_units_done: $done of $#"
echo "pnr_units_passed: $passed of $#"
exit $fail
