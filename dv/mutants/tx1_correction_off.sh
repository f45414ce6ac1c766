#!/usr/bin/env bash
# Deliberate test bug: the TX1 phase correction removed from a copy
#
# The correction table is read at velocity 0 in a copy of the tree under
# build/, and test-top-large-trk-tx1 must then fail.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
copy=$root/build/mutants/tx1_correction_off

echo "tx1 correction off: copying the tree to $copy"
python3 "$root/dv/mutants/mutants.py" copy "$copy"

# Tie the correction table's velocity to zero
sed -i 's/^\(\s*\)\.velocity(velocity),/\1.velocity(7'"'"'d0),/' "$copy/rtl/brk_bf_coef.v"
if ! grep -q "\.velocity(7'd0)" "$copy/rtl/brk_bf_coef.v"; then
  echo "tx1 correction off: the correction table's input was not found, not run"
  exit 1
fi

echo "tx1 correction off: running test-top-large-trk-tx1 on the copy"
if make -C "$copy" --no-print-directory test-top-large-trk-tx1 > "$copy/test.log" 2>&1; then
  echo "tx1 correction off: survived (the test passed without the correction)"
  exit 1
fi
if grep -q "PASS top-large-trk-tx1" "$copy/test.log"; then
  echo "tx1 correction off: the test failed after its own pass line, see $copy/test.log"
  exit 1
fi
# Count only a failed comparison as a kill, never a build error
if ! grep -q "differs" "$copy/test.log"; then
  echo "tx1 correction off: the test failed without a failed comparison, see $copy/test.log"
  exit 1
fi
echo "tx1 correction off: killed ($(grep -c "differs" "$copy/test.log") items differ)"
