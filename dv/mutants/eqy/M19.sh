#!/usr/bin/env bash
# Moments sign extension, proof of M19

set -u
. "$(dirname "$0")/common.sh"
tree=$(mutant_tree "${1:-}") || exit 2

# The product is cut to 24 bits, so a wider sign extension leaves its value alone
prove M19 "$tree" brk_feat_moments "" brk_feat_moments.v ""
