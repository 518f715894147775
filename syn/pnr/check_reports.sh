#!/usr/bin/env bash
# Pass or fail of one routed unit, or a table of several, from the layout reports
set -uo pipefail

usage() {
  echo "usage: check_reports.sh DIR UNIT | --table ROOT UNIT..." >&2
  exit 2
}

# Worst slack of a path group in a report of report_checks -format end, or nothing
group_slack() {
  awk -v group="$2" '
    /^(max|min)_delay\/(setup|hold) group / { current = $NF; next }
    current == group && /\((MET|VIOLATED)\)$/ { print $(NF - 1); exit }
  ' "$1"
}

field() {
  awk -v key="$2" '$1 == key { print $2; exit }' "$1"
}

# Prints one line for the unit and the reasons for a miss on stderr; exit 1 on any miss
check_unit() {
  local dir=$1 unit=$2
  local report=$dir/report
  local results=$dir/flow/results/asap7/$unit/base
  local route_metrics=$dir/flow/logs/asap7/$unit/base/5_2_route.json
  local misses=()
  local file

  for file in summary.txt setup_WC.txt setup_BC.txt hold_WC.txt hold_BC.txt constraints.txt \
    design_rules.txt; do
    [[ -f $report/$file ]] || misses+=("report $file is missing")
  done
  [[ -s $results/6_final.v ]] || misses+=("no routed netlist")

  local unrouted="" instances="" macros="" async_pins=""
  if [[ -f $report/summary.txt ]]; then
    unrouted=$(field "$report/summary.txt" unrouted_nets)
    instances=$(field "$report/summary.txt" instances)
    macros=$(field "$report/summary.txt" macros)
    async_pins=$(field "$report/summary.txt" async_pins)
    [[ -n $unrouted && -n $instances && -n $async_pins ]] || misses+=("summary.txt lacks a count")
    [[ ${unrouted:-1} == 0 ]] || misses+=("${unrouted:-?} nets are not routed")
  fi

  local drc=""
  if [[ -f $route_metrics ]]; then
    drc=$(sed -n 's/^[[:space:]]*"detailedroute__route__drc_errors":[[:space:]]*\([0-9]*\),\{0,1\}$/\1/p' \
      "$route_metrics")
  fi
  [[ -n $drc ]] || misses+=("no DRC count in the router's metrics")
  [[ ${drc:-1} == 0 ]] || misses+=("${drc:-?} router DRC violations")

  # Every clock of the unit, and the reset checks wherever a register has a clear or preset
  local groups=(clk_i)
  if [[ -s $results/6_final.v ]] && grep -q -E '^[[:space:]]*input[[:space:]].*\bpclk_i\b' "$results/6_final.v"; then
    groups+=(pclk_i)
  fi
  [[ ${async_pins:-0} -gt 0 ]] && groups+=(asynchronous)

  local -A worst
  local check corner group slack
  for check in setup hold; do
    for corner in WC BC; do
      worst[$check$corner]=""
      [[ -f $report/${check}_$corner.txt ]] || continue
      for group in "${groups[@]}"; do
        slack=$(group_slack "$report/${check}_$corner.txt" "$group")
        if [[ -z $slack ]]; then
          misses+=("no $check slack of $group at $corner")
          continue
        fi
        if [[ -z ${worst[$check$corner]} ]] ||
          awk -v a="$slack" -v b="${worst[$check$corner]}" 'BEGIN { exit !(a + 0 < b + 0) }'; then
          worst[$check$corner]=$slack
        fi
        if awk -v slack="$slack" 'BEGIN { exit !(slack + 0 < 0) }'; then
          misses+=("$check slack of $group at $corner is $slack ps")
        fi
      done
      if grep -q '(VIOLATED)' "$report/${check}_$corner.txt"; then
        misses+=("$check violations at $corner")
      fi
    done
  done

  [[ -s $report/constraints.txt ]] && misses+=("constraint gaps, see $report/constraints.txt")
  [[ -s $report/design_rules.txt ]] && misses+=("slew or load violations, see $report/design_rules.txt")

  local equivalence=fail
  if [[ -f $dir/eq/exit_status ]]; then
    [[ $(cat "$dir/eq/exit_status") == 0 ]] && equivalence=pass ||
      misses+=("equivalence exit status $(cat "$dir/eq/exit_status")")
  else
    misses+=("no equivalence result")
  fi

  local result=pass
  [[ ${#misses[@]} -eq 0 ]] || result=fail
  printf '%-22s %9s %9s %9s %9s %5s %8s %6s %6s %10s %6s\n' "$unit" "${worst[setupWC]:-none}" \
    "${worst[setupBC]:-none}" "${worst[holdWC]:-none}" "${worst[holdBC]:-none}" "${drc:-none}" \
    "${unrouted:-none}" "$equivalence" "${macros:-none}" "${instances:-none}" "$result"
  local miss
  for miss in "${misses[@]}"; do
    echo "$unit: $miss" >&2
  done
  [[ $result == pass ]]
}

header() {
  printf '%-22s %9s %9s %9s %9s %5s %8s %6s %6s %10s %6s\n' unit setup_wc setup_bc hold_wc \
    hold_bc drc unrouted equiv macros instances result
}

[[ $# -ge 2 ]] || usage
if [[ $1 == --table ]]; then
  root=$2
  shift 2
  status=0
  header
  for unit in "$@"; do
    if [[ -d $root/$unit ]]; then
      check_unit "$root/$unit" "$unit" 2> /dev/null || status=1
    else
      printf '%-22s %s\n' "$unit" "not run"
      status=1
    fi
  done
  exit $status
fi

[[ $# -eq 2 ]] || usage
header
check_unit "$1" "$2"
