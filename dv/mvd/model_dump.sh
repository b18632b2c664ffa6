#!/usr/bin/env bash
# model_dump.sh CLIP OUT [damaged]: per-unit transactions of CLIP from the reference model, into folder OUT;
# with "damaged" the model's exit status 1 (errors found in the stream) is expected and accepted
set -euo pipefail
clip=$1
out=$2
damaged=${3:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(cd "$(dirname "$out")" && pwd)/..
# tests of a suite can run at once, so one of them builds the model while the others wait
flock "$build/.model.lock" make -s -C "$root" model BUILD="$build" >/dev/null
mkdir -p "$out"
status=0
"$build/model/nv_model" --dump "$out" "$clip" > "$out/model.log" || status=$?
if [ "$status" -eq 0 ] || { [ "$damaged" = damaged ] && [ "$status" -eq 1 ]; }; then
  exit 0
fi
echo "model_dump.sh: the model exited with status $status on $clip" >&2
exit 1
