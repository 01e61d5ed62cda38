#!/bin/sh
# =============================================================================
# equiv_netlists.sh: routed netlist against the synthesized netlist
# =============================================================================

# Words: work folder, routed netlist, synthesized netlist, top, threads,
# then the liberty files. EQUIV_WALL_S and EQUIV_RSS_GB bound the run.
# Layout keeps every register of synthesis, so the two netlists are
# compared register by register. eqcheck refuses links and inputs in its
# own folder, so the inputs are copied one folder below the work folder.
set -e
work=$1
netlist=$2
golden=$3
top=$4
threads=$5
shift 5

rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/netlist.v"
cp "$golden" "$work/in/golden.v"

libraries=""
for library in "$@"; do
  libraries="$libraries${libraries:+, }'$library'"
done
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/golden.v']
  - ['in/netlist.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
registers: paired
clock: ['clk_i']
threads: $threads
budget_wall_s: ${EQUIV_WALL_S:-5400}
budget_rss_gb: ${EQUIV_RSS_GB:-8}
max_size: 268435456
report_json: 'report.json'
log_file: 'equiv.log'
JOB

# Only exit 0 is a proof
cd "$work"
eqcheck --config job.yaml
