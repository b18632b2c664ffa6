#!/usr/bin/env bash
# model_pictures.sh LIST MODEL_DIR REF_DIR OUT_DIR: for every clip named in LIST, writes the reference model's
# output pictures as OUT_DIR/NAME.yuv with OUT_DIR/NAME.info, in the format of make_refs.sh, for the clips whose
# top-level tests compare with the model instead of ffmpeg. The geometry comes from ffmpeg's .info in REF_DIR
# when ffmpeg decodes the clip, otherwise from the model's pictures.txt, which has no conformance window, so the
# output size must then divide into whole coded pictures.
set -u

list=$1
model=$2
refs=$3
out=$4
mkdir -p "$out"
failed=0

while read -r name; do
  [ -z "$name" ] && continue
  yuv=$model/$name/out.yuv
  pictures=$model/$name/pictures.txt
  if [ ! -f "$yuv" ] || [ ! -f "$pictures" ]; then
    echo "model_pictures: no model output for $name in $model" >&2
    failed=1
    continue
  fi
  if [ -f "$refs/$name.info" ]; then
    read -r width height _ _ coded_width coded_height < "$refs/$name.info"
  else
    read -r _ _ _ _ _ _ hex_width hex_height _ < <(grep -m1 '^pic ' "$pictures")
    width=$((16#$hex_width))
    height=$((16#$hex_height))
    coded_width=$width
    coded_height=$height
  fi
  depth=0
  while read -r _ _ _ _ _ _ _ _ hex_depth _; do
    [ $((16#$hex_depth)) -gt "$depth" ] && depth=$((16#$hex_depth))
  done < <(grep '^pic ' "$pictures")
  bytes=$(( (width * height + 2 * ((width + 1) / 2) * ((height + 1) / 2)) * (depth > 8 ? 2 : 1) ))
  size=$(stat -c %s "$yuv")
  if [ "$bytes" -eq 0 ] || [ $((size % bytes)) -ne 0 ] || [ "$size" -eq 0 ]; then
    echo "model_pictures: $name: $size bytes of output, not a whole number of $bytes-byte pictures" >&2
    failed=1
    continue
  fi
  # with one 8-bit and one 10-bit component the memory format holds both in P010, the 8-bit samples shifted left
  # by 8, which the testbench reads back as 10-bit values; the model writes the 8-bit samples unshifted, so they
  # are scaled by 4 here
  read -r _ _ _ _ _ _ _ _ _ _ _ _ _ _ hex_luma hex_chroma _ < <(grep -m1 '^pic ' "$model/$name/slices.txt")
  if ! python3 - "$yuv" "$out/$name.yuv" "$width" "$height" $((16#$hex_luma)) $((16#$hex_chroma)) <<'PY'
import array
import sys

source, target, width, height, luma_depth, chroma_depth = sys.argv[1:3] + [int(v) for v in sys.argv[3:]]
data = open(source, "rb").read()
if luma_depth != chroma_depth:
    samples = array.array("H", data)
    luma = width * height
    frame = luma + 2 * ((width + 1) // 2) * ((height + 1) // 2)
    for start in range(0, len(samples), frame):
        span = range(start, start + luma) if luma_depth == 8 else range(start + luma, start + frame)
        for i in span:
            samples[i] <<= 2
    data = samples.tobytes()
open(target, "wb").write(data)
PY
  then
    echo "model_pictures: $name: cannot convert the model's output" >&2
    failed=1
    continue
  fi
  echo "$width $height $depth $((size / bytes)) $coded_width $coded_height" > "$out/$name.info"
done < "$list"
exit $failed
