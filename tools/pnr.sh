#!/usr/bin/env bash
set -uo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 UNIT FILE_LIST LAYOUT_DIR OUTPUT_DIR" >&2
  exit 2
fi
unit="$1"
file_list="$2"
layout_dir="$(realpath "$3")"
output_dir="$(realpath -m "$4")"
cores="${PNR_CORES:-3}"

for tool in "${GATESYN:-gatesyn}" "${LAYPNR:-laypnr}" "${EQCHECK:-eqcheck}"; do
  command -v "$tool" > /dev/null || { echo "missing tool: $tool"; exit 1; }
done
test -d "${FLOW_HOME:-}/platforms/ihp-sg13g2" || { echo "FLOW_HOME does not hold the flow"; exit 1; }

# UNIT PARAMETERS
# unit_parameters.txt in the layout folder gives a unit's top parameters, as UNIT NAME=VALUE.
parameters=""
if [ -f "$layout_dir/unit_parameters.txt" ]; then
  parameters="$(awk -v unit="$unit" '$1 == unit { $1 = ""; print }' "$layout_dir/unit_parameters.txt" | xargs)"
fi
export SYNTH_PARAMETERS="$parameters"

rm -rf "$output_dir"
mkdir -p "$output_dir"
echo "$parameters" > "$output_dir/parameters.txt"
start=$(date +%s)

# SYNTHESIS
# The unit is synthesized as top from the whole file list, against the layout constraints. Its
# setup slack is only recorded here, because the layout check times the routed unit at both
# corners and a failed synthesis would leave no layout to judge.
if ! SYNTH_THREADS="$cores" SYNTH_SLACK_CHECK=report "${GATESYN:-gatesyn}" tools/synth.tcl \
    "$unit" "$file_list" "$layout_dir/constraints.sdc" "$output_dir/synth" \
    > "$output_dir/synth.log" 2>&1; then
  echo "$unit: synthesis failed, see $output_dir/synth.log"
  exit 1
fi

# LAYOUT
# laypnr runs the stock flow in place of openroad. Each stage is one make goal, so a failed
# stage stops the run with its log in the flow folder.
status=0
make -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$layout_dir/config.mk" \
  UNIT="$unit" \
  WORK_HOME="$output_dir/flow" \
  SYNTH_NETLIST_FILES="$output_dir/synth/$unit.v" \
  OPENROAD_EXE="$(command -v "${LAYPNR:-laypnr}")" \
  NUM_CORES="$cores" \
  finish > "$output_dir/flow.log" 2>&1 || status=$?
echo "wall_s $(( $(date +%s) - start ))" > "$output_dir/wall.txt"
if [ $status -ne 0 ]; then
  echo "$unit: layout flow stopped (exit $status), see $output_dir/flow.log"
  exit 1
fi
echo "$unit: layout flow done in $(( $(date +%s) - start )) s"

# EQUIVALENCE
# The routed netlist takes the place of the synthesized one, with the synthesis stages as hints.
mkdir -p "$output_dir/routed"
cp "$output_dir/flow/results/ihp-sg13g2/$unit/base/6_final.v" "$output_dir/routed/$unit.v"
cp -r "$output_dir/synth/stages" "$output_dir/routed/stages"
status=0
GATESYN="${GATESYN:-gatesyn}" EQCHECK="${EQCHECK:-eqcheck}" tools/equiv.sh "$unit" "$file_list" \
  "$output_dir/routed" "$output_dir/equiv" > "$output_dir/equiv.log" 2>&1 || status=$?
if [ $status -eq 0 ]; then
  echo "equivalent" > "$output_dir/equivalence.txt"
else
  echo "not proved (exit $status)" > "$output_dir/equivalence.txt"
  echo "$unit: routed netlist not proved equal to the RTL, see $output_dir/equiv.log"
  exit 1
fi
