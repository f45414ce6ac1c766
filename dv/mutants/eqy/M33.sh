#!/usr/bin/env bash
# Twiddle output carry extension, proof of M33

set -u
. "$(dirname "$0")/common.sh"
tree=$(mutant_tree "${1:-}") || exit 2

# Prove one twiddle stage with eqy, all bits of a wire in one partition
# Bit-level partitions of the byte products run to several thousand sby jobs
# per stage, so every wire is joined into one partition to keep the run short.
prove_stage() {
  local name=$1 params=$2
  local work="$tree/build/eqy/$name"
  local side source
  rm -rf "$work"
  mkdir -p "$work"

  # Write the configuration, gold from this tree and gate from the mutant tree
  {
    for side in gold gate; do
      source="$ROOT/rtl"
      [ "$side" = gate ] && source="$tree/rtl"
      echo "[$side]"
      echo "read_verilog -I $source -lib $source/brk_rom_twiddle.v"
      echo "read_verilog -I $source $source/brk_fft_twiddle.v"
      echo "hierarchy -top brk_fft_twiddle $params"
      echo "prep -top brk_fft_twiddle"
      echo
    done
    echo "[collect *]"
    echo "join *"
    echo
    echo "[strategy sby]"
    echo "use sby"
    echo "depth 5"
    echo "engine smtbmc bitwuzla"
  } > "$work/$name.eqy"

  # Run eqy and accept only a full proof
  echo "== eqy $name: brk_fft_twiddle $params"
  if eqy -j "$(nproc)" -d "$work/run" "$work/$name.eqy" > "$work/$name.log" 2>&1 &&
    grep -q "DONE (PASS" "$work/$name.log"; then
    echo "   proved equivalent"
    return 0
  fi
  tail -n 20 "$work/$name.log"
  echo "   not proved, see $work/$name.log"
  return 1
}

diff "$ROOT/rtl/brk_fft_twiddle.v" "$tree/rtl/brk_fft_twiddle.v" | grep '^[<>]' | sed 's/^/   /'

# Prove every twiddle stage of both builds, as LOG2_SIZE LOG2_STEP WIDTH
# The sum is cut to WIDTH bits, so a wider zero extension leaves it alone. The
# ROM is black-boxed because the mutant leaves it alone.
for stage in "9 9 18" "9 7 20" "9 5 22" "9 3 24" "8 8 18" "8 6 20" "8 4 22"; do
  set -- $stage
  prove_stage "M33_$1_$2_$3" "-chparam LOG2_SIZE $1 -chparam LOG2_STEP $2 -chparam WIDTH $3" || exit 1
done
