#!/usr/bin/env bash
# Range FFT lane rounding, proof of M21

set -u
. "$(dirname "$0")/common.sh"
tree=$(mutant_tree "${1:-}") || exit 2

# Black-box the FFT core and the RAM, which the mutant leaves alone
library="brk_fft_sdf.v brk_ram_1r1w.v"

# Prove both builds
prove M21_large "$tree" brk_rfft "$library" brk_rfft.v \
  "-chparam NUM_TX 2 -chparam SAMPLES_PER_RAMP 512 -chparam NUM_SLOTS 8" || exit 1
prove M21_small "$tree" brk_rfft "$library" brk_rfft.v \
  "-chparam NUM_TX 1 -chparam SAMPLES_PER_RAMP 256 -chparam NUM_SLOTS 2" || exit 1
