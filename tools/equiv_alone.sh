#!/bin/sh
# =============================================================================
# equiv_alone.sh: each variant of a kept module against its RTL
# =============================================================================

# Words: work folder, netlist, module, file list, threads, then the
# liberty files. EQUIV_WALL_S and EQUIV_RSS_GB bound each run. Every
# variant that synthesis wrote of the module is proved alone, as the top,
# by equiv.sh in a folder of its own, with EQUIV_RESET as given where the
# module has that reset as an input. A module without it is proved from
# every power-up state instead, which asks more. The module takes no
# parameters. Its proof puts no bound on the inputs, so it holds
# for every instance, whose pins the proof of the unit compares. The stages
# of the unit are not given as hints, because their ports are those of the
# unit, and eqcheck spent its share of memory on them before it started
# without.
set -e
work=$1
netlist=$2
module=$3
file_list=$4
threads=$5
shift 5

rm -rf "$work"
mkdir -p "$work"
python3 "$(dirname "$0")/module_variants.py" "$netlist" "$work/netlists" "$module" \
  > "$work/variants.txt"

# Reset held only where the module has it as an input
reset=""
if [ -n "${EQUIV_RESET:-}" ]; then
  first=$(head -n 1 "$work/variants.txt")
  if awk '/^module /{on=1} on{print; if (/\);/) exit}' "$work/netlists/$first.v" | tr '\n' ' ' |
    grep -Eq "[(, ]${EQUIV_RESET}[,) ]"; then
    reset=$EQUIV_RESET
  else
    echo "equiv alone: $module has no input $EQUIV_RESET, proved from every power-up state"
  fi
fi

# Every variant is run, and any that is not proved fails the module
status=0
while read -r variant; do
  EQUIV_BOXES= EQUIV_RESET=$reset sh "$(dirname "$0")/equiv.sh" "$work/$variant" \
    "$work/netlists/$variant.v" - "$module" - - "$file_list" "$threads" "$@" ||
    status=1
done < "$work/variants.txt"
exit $status
