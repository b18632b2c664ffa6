#!/usr/bin/env bash
# Decodes every clip of dv/tests/cases with the model and with ffmpeg and compares the output byte for byte.
# Usage: dv/model/check_clips.sh MODEL_BINARY WORK_DIR [clip ...]
# A mismatch listed in dv/known_issues as "model/<clip> <reason>" is reported without failing the check, and a
# writer stream listed in dv/writer/model_only (refused by ffmpeg by design) is decoded by the model alone and
# reported as not compared. A writer stream listed in dv/writer/with_records breaks a rule on purpose that ffmpeg
# passes, so the model must record errors on it (exit 1) and still give ffmpeg's pictures.
set -u

model=${1:?model binary}
work=${2:?work directory}
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
known=$root/dv/known_issues
model_only=$root/dv/writer/model_only
with_records=$root/dv/writer/with_records
mkdir -p "$work"

if ! command -v ffmpeg > /dev/null || ! command -v ffprobe > /dev/null; then
  echo "FAIL: ffmpeg is not installed"
  exit 1
fi
if [ ! -x "$model" ]; then
  echo "FAIL: no model binary at $model"
  exit 1
fi

clips=("$@")
if [ ${#clips[@]} -eq 0 ]; then
  clips=("$root"/dv/tests/cases/*.hevc)
fi
if [ ! -e "${clips[0]}" ]; then
  echo "FAIL: no clips found"
  exit 1
fi

pass=0
fail=0
listed=0
skipped=0
for clip in "${clips[@]}"; do
  name=$(basename "$clip" .hevc)
  out=$work/$name.model.yuv
  if [ -f "$model_only" ] && grep -qx "${name#writer_}" "$model_only"; then
    if "$model" -o "$out" --errors "$work/$name.errors" "$clip" 2> "$work/$name.log"; then
      echo "NOT COMPARED $name (ffmpeg refuses it by design; the model decodes it without error)"
    else
      echo "FAIL $name (model reports errors on a stream that has none, see $work/$name.log)"
      fail=$((fail + 1))
      continue
    fi
    skipped=$((skipped + 1))
    continue
  fi

  pixfmt=$(ffprobe -v error -select_streams v:0 -show_entries stream=pix_fmt -of csv=p=0 "$clip")
  ref=$work/$name.ffmpeg.yuv
  if ! ffmpeg -nostdin -v error -i "$clip" -f rawvideo -pix_fmt "$pixfmt" -y "$ref" 2> "$work/$name.ffmpeg.log"; then
    result="ffmpeg could not decode it"
  else
    "$model" -o "$out" --errors "$work/$name.errors" "$clip" 2> "$work/$name.log"
    rc=$?
    expected_rc=0
    [ -f "$with_records" ] && grep -qx "${name#writer_}" "$with_records" && expected_rc=1
    if [ $rc -ne $expected_rc ]; then
      result="model exit $rc, expected $expected_rc, see $work/$name.log"
    elif cmp -s "$ref" "$out"; then
      echo "PASS $name"
      pass=$((pass + 1))
      continue
    else
      result=$(cmp "$ref" "$out" 2>&1 | head -1 | sed 's/.*differ: //')
      result="differs at $result"
    fi
  fi
  reason=$(grep "^model/$name " "$known" 2>/dev/null | head -1 | cut -d' ' -f2-)
  if [ -n "$reason" ]; then
    echo "FAIL $name ($result; known issue: $reason)"
    listed=$((listed + 1))
  else
    echo "FAIL $name ($result)"
    fail=$((fail + 1))
  fi
done
echo "$pass passed, $fail failed, $listed failed as known issues, $skipped not compared"
[ $fail -eq 0 ]
