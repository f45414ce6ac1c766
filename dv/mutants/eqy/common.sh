# Shared eqy proof of one mutated module

ROOT=$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)

# Check the mutant tree argument
mutant_tree() {
  if [ -z "$1" ] || [ ! -d "$1/rtl" ]; then
    echo "usage: $0 MUTANT_TREE (a copy of the tree with rtl/ mutated)"
    exit 2
  fi
  (cd "$1" && pwd)
}

# Prove TOP of the mutant tree equivalent to TOP of this tree
# prove NAME TREE TOP "BLACK-BOX FILES" "DESIGN FILES" "PARAMETERS"
prove() {
  local name=$1 tree=$2 top=$3 library=$4 design=$5 params=$6
  local work="$tree/build/eqy/$name"
  local side source files
  rm -rf "$work"
  mkdir -p "$work"

  # Write the configuration, gold from this tree and gate from the mutant tree
  {
    for side in gold gate; do
      source="$ROOT/rtl"
      [ "$side" = gate ] && source="$tree/rtl"
      echo "[$side]"
      if [ -n "$library" ]; then
        files=""
        for file in $library; do files="$files $source/$file"; done
        echo "read_verilog -I $source -lib$files"
      fi
      files=""
      for file in $design; do files="$files $source/$file"; done
      echo "read_verilog -I $source$files"
      echo "hierarchy -top $top $params"
      echo "prep -top $top"
      echo
    done
    echo "[strategy sby]"
    echo "use sby"
    echo "depth 5"
    echo "engine smtbmc bitwuzla"
  } > "$work/$name.eqy"

  # Run eqy and accept only a full proof
  echo "== eqy $name: $top"
  for file in $design; do diff "$ROOT/rtl/$file" "$tree/rtl/$file" | grep '^[<>]' | sed 's/^/   /'; done
  if eqy -j "$(nproc)" -d "$work/run" "$work/$name.eqy" > "$work/$name.log" 2>&1 &&
    grep -q "DONE (PASS" "$work/$name.log"; then
    echo "   proved equivalent"
    return 0
  fi
  tail -n 20 "$work/$name.log"
  echo "   not proved, see $work/$name.log"
  return 1
}
