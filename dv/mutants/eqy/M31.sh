#!/usr/bin/env bash
# Column bin power sign extension, proof of M31

set -u
. "$(dirname "$0")/common.sh"
tree=$(mutant_tree "${1:-}") || exit 2

# The high half is signed and sign-extends again into its 13-bit wire, so a
# shorter replication leaves its value alone. The module has no parameters and
# is the same in both builds.
prove M31 "$tree" brk_stft_power "" brk_stft_power.v ""
