#!/bin/sh
# Equivalence of a routed unit with its RTL
#
# Usage: pnr_equiv.sh FILE_LIST UNIT ROUTED_NETLIST STAGES_DIR WORK_DIR
# Exits 0 only when eqcheck proves the two equal; no answer fails.

set -e
file_list=$1
unit=$2
netlist=$(realpath "$3")
stages=$(realpath "$4")
work=$5
libs=$FLOW_HOME/platforms/asap7/lib/NLDM
cells="$libs/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz $libs/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $libs/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz $libs/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $libs/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"

# Write the reference, macros left as boxes that the macro Liberty files define
rm -rf "$work"
mkdir -p "$work/in"
echo "== equivalence $unit: reference from $file_list"
boxes=$(grep -ohE '^\s*fake(ram7?|regfile)_[0-9]+x[0-9]+' "$netlist" | sort -u)
gatesyn ref --top "$unit" $(for box in $boxes; do printf -- '--blackbox %s ' "$box"; done) $(for lib in $cells; do printf -- '--lib %s ' "$lib"; done) \
  -o "$work/in/ref.v" --findings "$work/in/findings.txt" -f "$file_list" -f syn/models/macros.f -D BRK_MACROS > "$work/ref.log" 2>&1 \
  || { cat "$work/ref.log"; exit 1; }
cp "$netlist" "$work/in/net.v"
macro_libs=$(for box in $boxes; do printf '%s ' "$libs/$box.lib"; done)

# Compare with registers matched freely, the RTL taking whatever power-up state serves
{
  echo "input_paths:"
  echo "  - 'in/ref.v'"
  echo "  - 'in/net.v'"
  echo "verilog_design1_top: '$unit'"
  echo "verilog_design2_top: '$unit'"
  printf "liberty_files: ["
  printf "'%s', " $macro_libs $cells | sed 's/, $//'
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['$stages']"
  echo "budget_wall_s: 1800"
  echo "report_json: report.json"
  echo "log_file: eqcheck.log"
} > "$work/job.yaml"
cd "$work"
echo "== equivalence $unit: eqcheck in $work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep "Verdict" run.log | tail -n 1 | sed 's/^.*Verdict: /verdict: /'
echo "exit $status" > status
exit $status
