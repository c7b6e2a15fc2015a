#!/usr/bin/env bash
# usage: tools/eqcheck.sh OUT_DIR JOB [JOB ..], where JOB is NAME:MODULE[:PARAM=VALUE,..]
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

run_job() {
  local job=$1
  IFS=: read -r name top parameters <<< "$job"
  work=$out_dir/$name
  rm -rf "$work"
  mkdir -p "$work/in"
  params=()
  refparams=()
  for parameter in ${parameters//,/ }; do
    params+=("$parameter")
    refparams+=("-G$parameter")
  done
  start=$(date +%s)

  # netlist with its stages, as make synth builds it, or the given netlist
  hints=""
  if [ -n "$netlist" ]; then
    cp "$netlist" "$work/in/$top.v" > "$work/synth.log" 2>&1
    synth_rc=$?
    missing="no netlist, see synth.log"
    if [ -n "$stages" ] && [ -d "$stages" ]; then
      cp -r "$stages" "$work/in/stages" && hints="hints: ['in/stages']"
    fi
  else
    (cd "$root" && SYNTH_STAGES=$work/in/stages NUM_CORES=$threads \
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
      -D LUB_RAM_MACROS "${refparams[@]}" --findings "$work/in/findings.txt" -o "$work/in/ref.v" \
      -F "$(basename "$sources")") > "$work/ref.log" 2>&1
    ref_rc=$?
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
  else
    (cd "$work" && eqcheck --config job.yaml) > "$work/run.log" 2>&1
    rc=$?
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
  cells=$(awk '/^cells /{print $2}' "$work/in/$top.results.txt" 2>/dev/null)
  if [ -z "$cells" ] && [ -f "$work/in/$top.v" ]; then
    cells=$(grep -c -E '^\s+[A-Za-z_][A-Za-z0-9_$]*\s+\S+\s+\(' "$work/in/$top.v")
  fi
  if [ "$rc" = 0 ]; then
    result=proved
  else
    result=failed
  fi
  printf 'result %s\nreason %s\nexit %s\nseconds %s\n' "$result" "$reason" "$rc" "$seconds" > "$work/result.txt"
  if [ "$rc" = 0 ]; then
    echo "eqcheck $name ($top, ${cells:-?} cells): passed, $reason, $seconds s"
  else
    echo "eqcheck $name ($top, ${cells:-?} cells): failed, exit $rc, $reason, $seconds s"
    return 1
  fi
}

# up to EQCHECK_PARALLEL jobs at once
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
exit $status
