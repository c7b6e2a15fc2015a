#!/usr/bin/env bash
# usage: tools/eqcheck.sh OUT_DIR JOB [JOB ..], where JOB is NAME:MODULE[:PARAM=VALUE,..[:BOX,..]]
# and each BOX a submodule that stays a black box in both designs, proved by a job of its own
# EQCHECK_NETLIST takes a netlist, such as a routed one, in place of a new synthesis, with the
# stages of its synthesis from EQCHECK_STAGES where that folder exists, and EQCHECK_SOURCES a file
# list in place of rtl/lub.f
set -u -o pipefail

out_dir=$(mkdir -p "$1" && cd "$1" && pwd -P)
shift
root=$(cd "$(dirname "$0")/.." && pwd -P)
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
threads=${EQCHECK_THREADS:-2}
parallel=${EQCHECK_PARALLEL:-1}
budget=${EQCHECK_BUDGET_S:-1800}
netlist=${EQCHECK_NETLIST:-}
stages=${EQCHECK_STAGES:-}
sources=$(cd "$(dirname "${EQCHECK_SOURCES:-$root/rtl/lub.f}")" && pwd -P)/$(basename "${EQCHECK_SOURCES:-lub.f}")

# the libraries of synth.tcl, macros last
libs=()
lib_args=()
for name in SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$name")
  lib_args+=(--lib "$lib_dir/asap7sc7p5t_$name")
done
for macro in $(ls "$lib_dir"/fake*.lib | sort); do
  libs+=("$macro")
  lib_args+=(--lib "$macro" --blackbox "$(basename "$macro" .lib)")
done

# a parameter value as elaboration writes it (32'h00000040, 1'h1) in decimal
decimal() {
  local value=${1##*\'}
  case $value in
    [hH]*) echo $((16#${value:1})) ;;
    [dD]*) echo $((10#${value:1})) ;;
    [bB]*) echo $((2#${value:1})) ;;
    [oO]*) echo $((8#${value:1})) ;;
    *) echo $((value)) ;;
  esac
}

# boxes of the reference, one line each with the module, the name of the box and its sorted
# parameters, from the comment lines of the boxes file (// m__0123456789abcdef: m #(.N(32'h40)))
box_list() {
  local boxes_file=$1
  shift
  local module line boxed parameter list
  for module in "$@"; do
    if ! grep -q -E "^// ${module}__[0-9a-f]+: " "$boxes_file"; then
      echo "$module $module "
      continue
    fi
    grep -E "^// ${module}__[0-9a-f]+: " "$boxes_file" | while read -r line; do
      boxed=${line#// }
      boxed=${boxed%%:*}
      list=""
      for parameter in $(grep -o -E '\.[A-Za-z_][A-Za-z0-9_]*\([^()]*\)' <<< "${line#*:}" | sort); do
        list+="$(sed -E 's/^\.([^(]*)\(.*$/\1/' <<< "$parameter")="
        list+="$(decimal "$(sed -E 's/^[^(]*\((.*)\)$/\1/' <<< "$parameter")"),"
      done
      echo "$module $boxed ${list%,}"
    done
  done
}

# a job's module with its parameters, NAME=VALUE sorted, for the boxes of the other jobs
job_key() {
  local name top parameters rest list
  IFS=: read -r name top parameters rest <<< "$1"
  list=""
  for parameter in $(tr ',' '\n' <<< "$parameters" | sort); do
    list+="${parameter%%=*}=$(decimal "${parameter#*=}"),"
  done
  echo "$top ${list%,}"
}

run_job() {
  local job=$1
  IFS=: read -r name top parameters box_list <<< "$job"
  work=$out_dir/$name
  rm -rf "$work"
  mkdir -p "$work/in"
  params=()
  refparams=()
  for parameter in ${parameters//,/ }; do
    params+=("$parameter")
    refparams+=("-G$parameter")
  done
  boxes=(${box_list//,/ })
  box_args=()
  for box in "${boxes[@]}"; do
    box_args+=(--blackbox "$box")
  done
  if [ ${#boxes[@]} -gt 0 ]; then
    box_args+=(--boxes-by-parameters)
  fi
  start=$(date +%s)

  # netlist with its stages, as make synth builds it, or the given netlist
  hints=""
  if [ -n "$netlist" ] && [ ${#boxes[@]} -gt 0 ]; then
    echo "a given netlist is flat and cannot keep the boxes ${boxes[*]}" > "$work/synth.log"
    synth_rc=1
    missing="boxes beside a given netlist, see synth.log"
  elif [ -n "$netlist" ]; then
    cp "$netlist" "$work/in/$top.v" > "$work/synth.log" 2>&1
    synth_rc=$?
    missing="no netlist, see synth.log"
    if [ -n "$stages" ] && [ -d "$stages" ]; then
      cp -r "$stages" "$work/in/stages" && hints="hints: ['in/stages']"
    fi
  else
    (cd "$root" && SYNTH_STAGES=$work/in/stages SYNTH_BOXES="${boxes[*]}" NUM_CORES=$threads \
      gatesyn tools/synth.tcl "$top" "$sources" syn/lub_top.sdc "$work/in" "${params[@]}") \
      > "$work/synth.log" 2>&1
    synth_rc=$?
    hints="hints: ['in/stages']"
    missing="synthesis failed, see synth.log"
  fi

  # reference, flat and unoptimised
  ref_rc=1
  if [ $synth_rc -eq 0 ]; then
    (cd "$(dirname "$sources")" && gatesyn ref --top "$top" "${lib_args[@]}" \
      "${box_args[@]}" -D LUB_RAM_MACROS "${refparams[@]}" --findings "$work/in/findings.txt" \
      -o "$work/in/ref.v" -F "$(basename "$sources")") > "$work/ref.log" 2>&1
    ref_rc=$?
  fi

  # each box must stand in the netlist as often as in the reference, or some of its pins would go
  # uncompared
  box_rc=0
  if [ $ref_rc -eq 0 ] && [ ${#boxes[@]} -gt 0 ]; then
    box_list "$work/in/ref.v.boxes" "${boxes[@]}" > "$work/boxes.txt" 2> "$work/boxes.log" || box_rc=1
    while read -r module boxed list; do
      in_netlist=$(grep -c -E "^\s*$boxed\s" "$work/in/$top.v")
      in_reference=$(grep -c -E "^\s*$boxed\s" "$work/in/ref.v")
      echo "box $boxed ($module ${list:-defaults}): $in_reference in the reference, $in_netlist in the netlist" \
        >> "$work/boxes.log"
      if [ "$in_reference" -eq 0 ] || [ "$in_netlist" -ne "$in_reference" ]; then
        box_rc=1
      fi
    done < "$work/boxes.txt"
    for box in "${boxes[@]}"; do
      grep -q "^$box " "$work/boxes.txt" || box_rc=1
    done
  fi

  # every clock of the unit; with two, glitches and crossings are left to the synchronizer rules
  clocks="'clk_i'"
  extra=""
  if grep -q -E '^\s*input\s+(wire\s+)?pclk_i' "$work/in/$top.v" 2>/dev/null; then
    clocks="'clk_i', 'pclk_i'"
    extra="control_rule: off"
  fi
  lib_list=$(printf "'%s', " "${libs[@]}")
  cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/$top.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: [$clocks]
$hints
threads: $threads
budget_wall_s: $budget
report_json: report.json
log_file: eqcheck.log
$extra
EOF

  # only exit 0 is a proof
  if [ $synth_rc -ne 0 ]; then
    rc=synthesis
    reason=$missing
  elif [ $ref_rc -ne 0 ]; then
    rc=reference
    reason="reference refused, see ref.log"
  elif [ $box_rc -ne 0 ]; then
    rc=boxes
    reason="boxes not kept alike, see boxes.log"
  else
    check_start=$(date +%s)
    (cd "$work" && eqcheck --config job.yaml) > "$work/run.log" 2>&1
    rc=$?
    check_seconds=$(($(date +%s) - check_start))
    case $rc in
      0) reason="equivalent" ;;
      1) reason="not equivalent" ;;
      2) reason="no answer" ;;
      3) reason="netlist refused" ;;
      4) reason="job, library or reference refused" ;;
      *) reason="checker could not run" ;;
    esac
  fi
  seconds=$(($(date +%s) - start))
  check_seconds=${check_seconds:-0}

  # peak memory and box pins compared, as the checker reports them
  read -r peak_mb box_pins < <(python3 -c '
import json, sys
try:
    report = json.load(open(sys.argv[1]))
    print(report["resources"]["peak_rss_mb"], report["counted"]["box_pins_compared"])
except Exception:
    print("? ?")
' "$work/report.json")
  cells=$(awk '/^cells /{print $2}' "$work/in/$top.results.txt" 2>/dev/null)
  if [ -z "$cells" ] && [ -f "$work/in/$top.v" ]; then
    cells=$(grep -c -E '^\s+[A-Za-z_][A-Za-z0-9_$]*\s+\S+\s+\(' "$work/in/$top.v")
  fi
  if [ "$rc" = 0 ]; then
    result=proved
  else
    result=failed
  fi
  printf 'result %s\nreason %s\nexit %s\nseconds %s\ncheck_seconds %s\npeak_mb %s\nbox_pins %s\n' \
    "$result" "$reason" "$rc" "$seconds" "$check_seconds" "$peak_mb" "$box_pins" > "$work/result.txt"
  figures="$seconds s, check $check_seconds s, $peak_mb MB, $box_pins box pins"
  if [ "$rc" = 0 ]; then
    echo "eqcheck $name ($top, ${cells:-?} cells): passed, $reason, $figures"
  else
    echo "eqcheck $name ($top, ${cells:-?} cells): failed, exit $rc, $reason, $figures"
    return 1
  fi
}

# every box of a job needs a job of this run on its module with the same parameters
covered() {
  local job=$1 name top parameters box_list module boxed list other found
  IFS=: read -r name top parameters box_list <<< "$job"
  [ -n "$box_list" ] || return 0
  if [ ! -s "$out_dir/$name/boxes.txt" ]; then
    echo "eqcheck $name boxes: failed, no list of box instances"
    return 1
  fi
  local status=0
  while read -r module boxed list; do
    found=""
    for other in "${jobs[@]}"; do
      if [ "$(job_key "$other")" = "$module $list" ]; then
        found=${other%%:*}
      fi
    done
    if [ -n "$found" ] && grep -q -x 'result proved' "$out_dir/$found/result.txt" 2>/dev/null; then
      echo "eqcheck $name boxes: $module ${list:-defaults} proved by $found"
    elif [ -n "$found" ]; then
      echo "eqcheck $name boxes: failed, $module ${list:-defaults} not proved by $found"
      status=1
    else
      echo "eqcheck $name boxes: failed, $module ${list:-defaults} has no job in this run"
      status=1
    fi
  done < "$out_dir/$name/boxes.txt"
  return $status
}

# up to EQCHECK_PARALLEL jobs at once
jobs=("$@")
status=0
running=0
for job in "$@"; do
  if [ $running -ge $parallel ]; then
    wait -n || status=1
    running=$((running - 1))
  fi
  run_job "$job" &
  running=$((running + 1))
done
while [ $running -gt 0 ]; do
  wait -n || status=1
  running=$((running - 1))
done
for job in "$@"; do
  covered "$job" || status=1
done
exit $status
