#!/bin/sh
# =============================================================================
# equiv.sh: routed netlist against the RTL reference
# =============================================================================

# Words: work folder, netlist, stages folder ("-" for none), top, S, T,
# file list, threads, then the liberty files. EQUIV_WALL_S and EQUIV_RSS_GB
# bound the run.
# EQUIV_RESET names an active-low reset that both designs are held in before
# the comparison starts, for a unit whose registers find no relation from
# an arbitrary power-up. EQUIV_BOXES names modules kept in the netlist that
# both designs take as black boxes, for a proof of a unit module by module.
# The whole slice is over the default limit of 2^27 on the flat design,
# so the job allows 2^28. eqcheck refuses links and inputs in its own
# folder, so the inputs are copied one folder below the work folder.
set -e
work=$1
netlist=$2
stages=$3
top=$4
symbols=$5
taps=$6
file_list=$7
threads=$8
shift 8

rm -rf "$work"
mkdir -p "$work/in"
hints=""
if [ "$stages" != "-" ]; then
  cp -r "$stages" "$work/in/stages"
  hints="hints: ['in/stages']"
fi
boxes=""
if [ -n "${EQUIV_BOXES:-}" ]; then
  python3 "$(dirname "$0")/box_modules.py" "$netlist" "$work/in/netlist.v" $EQUIV_BOXES \
    > "$work/boxes.log"
  for box in $EQUIV_BOXES; do
    boxes="$boxes --blackbox $box"
  done
else
  cp "$netlist" "$work/in/netlist.v"
fi

# Reference; a unit without symbols or taps takes "-" for S or T
parameters=""
if [ "$symbols" != "-" ]; then
  parameters="-G S=$symbols"
fi
if [ "$taps" != "-" ]; then
  parameters="$parameters -G T=$taps"
fi
gatesyn ref --top "$top" $parameters $boxes -f "$file_list" \
  --findings "$work/in/ref.found" -o "$work/in/ref.v" > "$work/ref.log" 2>&1

# Job
libraries=""
for library in "$@"; do
  libraries="$libraries${libraries:+, }'$library'"
done
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['clk_i']
$hints
threads: $threads
budget_wall_s: ${EQUIV_WALL_S:-5400}
budget_rss_gb: ${EQUIV_RSS_GB:-8}
max_size: 268435456
report_json: 'report.json'
log_file: 'equiv.log'
JOB

if [ -n "${EQUIV_RESET:-}" ]; then
  printf "reset: {%s: 0}\nreset_cycles: 2\n" "$EQUIV_RESET" >> "$work/job.yaml"
fi

# Only exit 0 is a proof
cd "$work"
eqcheck --config job.yaml
