#!/usr/bin/env bash
# Usage: tools/rtl_equiv.sh REVISION TOP OUT_DIR [NAME=VALUE ...]
set -eu -o pipefail

[ $# -ge 3 ] || { echo "usage: $0 REVISION TOP OUT_DIR [NAME=VALUE ...]"; exit 1; }
revision=$1
top=$2
out=$3
shift 3

# The revision's RTL is the gold copy and the working tree's the gate.
rm -rf "$out.then"
mkdir -p "$out.then"
git archive "$revision" rtl | tar -x -C "$out.then"
exec "$(dirname "$0")/rtl_pair_equiv.sh" "$out.then/rtl" rtl "$top" "$out" "$@"
