#!/usr/bin/env bash
# Stray-run upper bound, proof of M29

set -u
. "$(dirname "$0")/common.sh"
tree=$(mutant_tree "${1:-}") || exit 2

# Prove the timelines equivalent by register correspondence and induction, behind a legal spacing
prove_timeline() {
  local name=$1 params=$2
  local work="$tree/build/eqy/$name"
  local side source
  rm -rf "$work"
  mkdir -p "$work"
  printf '%s\n' u_timeline.stray_high_reg u_timeline.stray_high_next > "$work/unmatched.txt"
  {
    for side in gold gate; do
      source="$ROOT/rtl"
      [ "$side" = gate ] && source="$tree/rtl"
      echo "read_verilog -I $source $source/brk_ingest_hop_incr.v $source/brk_ingest_timeline.v $ROOT/dv/mutants/eqy/timeline_legal.v"
      echo "hierarchy -top timeline_legal $params"
      echo "prep -top timeline_legal"
      echo "memory_map"
      echo "flatten"
      echo "opt_clean"
      echo "rename timeline_legal $side"
      echo "design -stash $side"
    done
    echo "design -copy-from gold -as gold gold"
    echo "design -copy-from gate -as gate gate"
    echo "equiv_make -blacklist $work/unmatched.txt gold gate equiv"
    echo "hierarchy -top equiv"
    echo "equiv_simple -seq 5"
    echo "equiv_induct -seq 5"
    echo "equiv_status -assert"
  } > "$work/$name.ys"
  echo "== yosys $name: brk_ingest_timeline"
  diff "$ROOT/rtl/brk_ingest_timeline.v" "$tree/rtl/brk_ingest_timeline.v" | grep '^[<>]' | sed 's/^/   /'
  if yosys -q -l "$work/$name.log" "$work/$name.ys" > /dev/null 2>&1 &&
    grep -q "0 are unproven" "$work/$name.log"; then
    echo "   proved equivalent"
    return 0
  fi
  grep -E "ERROR|unproven" "$work/$name.log" | tail -n 5
  echo "   not proved, see $work/$name.log"
  return 1
}

# The bound is wrong only one cycle after a stray strobe, where the lower bound already fails
prove_timeline M29_large "-chparam NUM_TX 2 -chparam SAMPLES_PER_RAMP 512 -chparam NUM_SLOTS 8" || exit 1
prove_timeline M29_small "-chparam NUM_TX 1 -chparam SAMPLES_PER_RAMP 256 -chparam NUM_SLOTS 2" || exit 1
