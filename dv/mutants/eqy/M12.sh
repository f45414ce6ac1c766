#!/usr/bin/env bash
# Hop-power lane hold, proof of M12

set -u
. "$(dirname "$0")/common.sh"
tree=$(mutant_tree "${1:-}") || exit 2

# Prove the miter of both accumulators by induction, for the bin widths of both builds
prove_power() {
  local name=$1 bin_width=$2
  local work="$tree/build/eqy/$name"
  rm -rf "$work"
  mkdir -p "$work"
  sed 's/^module brk_clutter_power\b/module power_gold/' "$ROOT/rtl/brk_clutter_power.v" > "$work/power_gold.v"
  sed 's/^module brk_clutter_power\b/module power_gate/' "$tree/rtl/brk_clutter_power.v" > "$work/power_gate.v"
  cp "$ROOT/dv/mutants/eqy/power_miter.sv" "$ROOT/rtl/brk_widths.vh" "$work/"
  cat > "$work/$name.sby" <<END
[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_verilog power_gold.v power_gate.v
read_verilog -formal power_miter.sv
chparam -set BIN_W $bin_width power_miter
prep -top power_miter
flatten
opt_merge -share_all
opt_clean

[files]
$work/power_gold.v
$work/power_gate.v
$work/power_miter.sv
$work/brk_widths.vh
END
  echo "== sby $name: brk_clutter_power, BIN_W $bin_width"
  diff "$ROOT/rtl/brk_clutter_power.v" "$tree/rtl/brk_clutter_power.v" | grep '^[<>]' | sed 's/^/   /'
  if (cd "$work" && sby -f "$name.sby" > "$name.log" 2>&1) && grep -q "DONE (PASS" "$work/$name.log"; then
    echo "   proved equivalent"
    return 0
  fi
  tail -n 20 "$work/$name.log"
  echo "   not proved, see $work/$name.log"
  return 1
}

# Idle cycles may load the held lane only because no idle cycle falls between lanes a and b
prove_power M12_large 8 || exit 1
prove_power M12_small 7 || exit 1
