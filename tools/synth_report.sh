#!/usr/bin/env bash
# Timing summaries of gatesyn runs written by tools/synth.tcl
set -euo pipefail

usage() {
  cat >&2 <<'USAGE'
usage: synth_report.sh unit DIR NAME         one line for the run in DIR; exit 1 if timing is missed
       synth_report.sh split DIR             worst slack per instance below the top of the run in DIR
       synth_report.sh table ROOT NAME...    the lines of several runs below ROOT; exit 1 if any misses
       synth_report.sh paths DIR             slack, logic levels, start and end of the paths in worst_paths.txt
USAGE
  exit 2
}

fail() {
  echo "synth_report: $*" >&2
  exit 2
}

# Field of a "key value" line, or nothing
field() {
  local file=$1 key=$2
  awk -v key="$key" '$1 == key { print $2; exit }' "$file"
}

# Worst slack of the layout estimate, from the paths of report_estimate
estimate_slack() {
  awk '/^Path from / && / slack / {
         value = $NF
         if (!seen || value + 0 < worst + 0) { worst = value; seen = 1 }
       }
       END { if (seen) printf "%.1f\n", worst }' "$1"
}

# One line per run: name, slack, estimate, TNS, failing endpoints, cells, registers, area
unit_line() {
  local dir=$1 name=$2
  local summary=$dir/summary.txt results=$dir/results.txt endpoints=$dir/endpoints.txt
  local file
  for file in "$summary" "$results" "$endpoints" "$dir/estimate.txt" "$dir/register_paths.txt"; do
    [[ -s $file ]] || fail "$name: $file is missing or empty, so the run did not finish"
  done

  local slack tns cells registers area estimate failing internal
  slack=$(field "$summary" worst_slack)
  tns=$(field "$summary" total_negative_slack)
  cells=$(field "$results" cells)
  registers=$(field "$results" registers)
  area=$(awk '$1 == "area" { printf "%.1f\n", $2; exit }' "$results")
  estimate=$(estimate_slack "$dir/estimate.txt")
  internal=$(awk '/^Endpoint / && / slack / { print $NF; exit }' "$dir/register_paths.txt")
  [[ -n $slack && -n $cells && -n $area ]] || fail "$name: $summary or $results lacks slack, cells or area"
  # A slack of 1e30 means that no path was timed, which is a broken constraint, not a pass
  awk -v slack="$slack" 'BEGIN { exit !(slack + 0 < 1e29) }' ||
    fail "$name: no path is timed; check the clock and port constraints"

  failing=$(grep -c -E ', slack -[0-9]' "$endpoints" || true)
  # Failing endpoints, worst first, with their start points
  grep -E ', slack -[0-9]' "$endpoints" > "$dir/failing.txt" || true

  printf '%-22s %9s %9s %9s %11s %7s %8s %7s %10s\n' \
    "$name" "$slack" "${internal:-none}" "${estimate:-none}" "$tns" "$failing" "$cells" \
    "$registers" "$area"
}

header() {
  printf '%-22s %9s %9s %9s %11s %7s %8s %7s %10s\n' \
    unit wns_ps r2r_ps est_ps tns_ps failing cells regs area_um2
}

missed() {
  local line=$1
  awk -v line="$line" 'BEGIN { split(line, f, " "); exit !(f[2] + 0 < 0) }'
}

# Worst endpoint slack per first-level instance, from the flat names of the top's endpoints
split_top() {
  local dir=$1
  [[ -s $dir/endpoints.txt ]] || fail "$dir/endpoints.txt is missing or empty"
  awk '
    /^Endpoint / && / slack / {
      name = $2
      sub(/,$/, "", name)
      slack = $4
      sub(/,$/, "", slack)
      part = name
      if (index(part, ".") > 0) {
        part = substr(part, 1, index(part, ".") - 1)
      } else {
        part = "(top)"
      }
      count[part]++
      if (slack + 0 < 0) {
        failing[part]++
      }
      if (!(part in worst) || slack + 0 < worst[part] + 0) {
        worst[part] = slack
        end[part] = name
        start[part] = $NF
      }
    }
    END {
      printf "%-22s %9s %8s %8s  %s\n", "instance", "wns_ps", "ends", "failing", "worst endpoint <- start point"
      for (part in worst) {
        printf "%-22s %9s %8d %8d  %s <- %s\n", part, worst[part], count[part], failing[part], end[part], start[part]
      }
    }' "$dir/endpoints.txt" | { read -r head; echo "$head"; sort -k2,2g; }
}

# One line per reported path: slack, cells on the path, start point and end point
path_lines() {
  local dir=$1
  [[ -s $dir/worst_paths.txt ]] || fail "$dir/worst_paths.txt is missing or empty"
  awk '
    function flush() {
      if (end != "") {
        printf "%9s %6d  %s -> %s\n", slack, levels, start, end
      }
    }
    /^Endpoint / {
      flush()
      end = $2
      sub(/,$/, "", end)
      slack = $NF
      levels = 0
      start = ""
    }
    /^Startpoint / { start = $2; sub(/,$/, "", start) }
    / -> / && /\(/ { levels++ }
    END { flush() }
  ' "$dir/worst_paths.txt" | { printf '%9s %6s  %s\n' slack_ps levels 'start point -> end point'; cat; }
}

[[ $# -ge 1 ]] || usage
command=$1
shift
case $command in
  unit)
    [[ $# -eq 2 ]] || usage
    line=$(unit_line "$1" "$2")
    header
    echo "$line"
    if missed "$line"; then
      echo "$2 misses the clock; failing paths are in $1/failing.txt and $1/worst_paths.txt" >&2
      exit 1
    fi
    ;;
  split)
    [[ $# -eq 1 ]] || usage
    split_top "$1"
    ;;
  paths)
    [[ $# -eq 1 ]] || usage
    path_lines "$1"
    ;;
  table)
    [[ $# -ge 2 ]] || usage
    root=$1
    shift
    status=0
    header
    for name in "$@"; do
      if line=$(unit_line "$root/$name" "$name" 2> /dev/null); then
        echo "$line"
        missed "$line" && status=1
      else
        printf '%-22s %9s\n' "$name" "no-result"
        status=1
      fi
    done
    exit $status
    ;;
  *)
    usage
    ;;
esac
