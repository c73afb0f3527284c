#!/usr/bin/env bash
set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 TOP FILE_LIST SYNTH_DIR OUTPUT_DIR" >&2
  exit 2
fi
top="$1"
file_list="$2"
synth_dir="$3"
output_dir="$4"
root="$(pwd)"
cells="$PDK_ROOT/ihp-sg13g2/libs.ref"
corner=slow_1p08V_125C
libraries=(
  "$cells/sg13g2_stdcell/lib/sg13g2_stdcell_$corner.lib"
  "$cells/sg13g2_sram/lib/RM_IHPSG13_1P_512x64_c2_bm_bist_$corner.lib"
  "$cells/sg13g2_sram/lib/RM_IHPSG13_1P_1024x16_c2_bm_bist_$corner.lib"
  "$cells/sg13g2_sram/lib/RM_IHPSG13_1P_1024x64_c2_bm_bist_$corner.lib"
  "$cells/sg13g2_sram/lib/RM_IHPSG13_1P_256x64_c2_bm_bist_$corner.lib"
)

# eqcheck takes its inputs one folder below the folder it runs in, and no symbolic links.
rm -rf "$output_dir"
mkdir -p "$output_dir/in"
cp "$synth_dir/$top.v" "$output_dir/in/net.v"
cp -r "$synth_dir/stages" "$output_dir/in/stages"

# REFERENCE
# The reference takes the same top parameters as the synthesis.
parameters=()
for setting in ${SYNTH_PARAMETERS:-}; do
  parameters+=(-G "$setting")
done
"${GATESYN:-gatesyn}" ref --top "$top" $(printf -- '--lib %s ' "${libraries[@]}") "${parameters[@]}" \
  --findings "$output_dir/in/findings.txt" -o "$output_dir/in/ref.v" -f "$root/$file_list"

# An x, an undriven net or a full_case in the RTL may take any value in the netlist.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$output_dir/in/findings.txt"; then
  golden_x=dont_care
fi

# JOB
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(printf "'%s', " "${libraries[@]}" | sed 's/, $//')]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['i_clk']"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
} > "$output_dir/job.yaml"

cd "$output_dir"
"${EQCHECK:-eqcheck}" --config job.yaml
