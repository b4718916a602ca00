#!/usr/bin/env bash
# =============================================================================
# run.sh : run one proof and check its result
# =============================================================================
#
#   run.sh PROOF OUT    PROOF is NAME or NAME-TASK of dv/formal/NAME.sby
#
# Passes only when the proof ends in PASS and its model holds at least one
# assertion, so a property that the reader dropped cannot pass unseen.

set -u
proof=$1 out=$(realpath -m "$2")
name=${proof%%-*}
task=
[ "$name" != "$proof" ] && task=${proof#*-}
here=$(cd "$(dirname "$0")" && pwd)

if [ ! -f "$here/$name.sby" ]; then
  echo "no proof $name.sby in $here"
  exit 1
fi
rm -rf "$out"
mkdir -p "$(dirname "$out")"
(cd "$here" && TMPDIR=/tmp sby -f "$name.sby" -d "$out" $task)
rc=$?

asserts=$(grep -c 'cell \$assert ' "$out/model/design_prep.il" 2>/dev/null)
if [ "${asserts:-0}" -eq 0 ]; then
  echo "$proof: no assertion in the model"
  exit 1
fi
if [ $rc -ne 0 ] || ! grep -q '^PASS' "$out/status" 2>/dev/null; then
  echo "$proof: not proved (sby exit $rc)"
  exit 1
fi
echo "$proof: PASS with $asserts assertions"
