#!/usr/bin/env bash
# expect.sh CLIP OUT: expected slice-stream values of CLIP from ffmpeg's header trace
set -euo pipefail
clip=$1
out=$2
here=$(cd "$(dirname "$0")" && pwd)
# tests of a suite can run at once, so the result takes its name only when whole
ffmpeg -nostdin -hide_banner -i "$clip" -c copy -bsf:v trace_headers -f null - > "$out.trace.$$" 2>&1
python3 "$here/trace_expect.py" "$out.trace.$$" "$out.$$"
mv "$out.trace.$$" "$out.trace"
mv "$out.$$" "$out"
