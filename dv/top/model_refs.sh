#!/usr/bin/env bash
# model_refs.sh MODEL CLIP_DIR... -- OUT_DIR REF_DIR: decodes every clip of the clip folders with the reference
# model into OUT_DIR/NAME (pictures.txt, errors.txt and the other dumps, out.yuv in output order), and writes
# OUT_DIR/NAME.yuv and NAME.info for clips whose pictures are compared with the model rather than ffmpeg; a clip
# with NAME.jobs beside it is decoded with those job boundaries
set -u

model=$1
shift
dirs=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  dirs+=("$1")
  shift
done
shift
out=$1
refs=$2
mkdir -p "$out"
failed=0

for dir in "${dirs[@]}"; do
  for clip in "$dir"/*.hevc; do
    name=$(basename "$clip" .hevc)
    mkdir -p "$out/$name"
    jobs=()
    [ -f "$dir/$name.jobs" ] && jobs=(--jobs "$dir/$name.jobs")
    # the testbench's job buffers hold the coded size of the clip, or of the clean clip it was made from, in
    # whole 64x64 blocks
    info=$refs/$name.info
    [ -f "$info" ] || info=$refs/${name%_*}.info
    if [ -f "$info" ] && read -r _ _ buffer_depth _ buffer_width buffer_height < "$info"; then
      largest_width=$(( (buffer_width + 63) / 64 * 64 ))
      jobs+=(--largest $largest_width $(( (buffer_height + 63) / 64 * 64 )))
      jobs+=(--pitch $(( (largest_width * (buffer_depth > 8 ? 2 : 1) + 63) / 64 * 64 )))
    fi
    "$model" "${jobs[@]}" --dump "$out/$name" -o "$out/$name/out.yuv" "$clip" > "$out/$name/model.log" 2>&1
    if [ $? -gt 1 ]; then
      echo "model_refs: the model fails on $name, see $out/$name/model.log" >&2
      failed=1
      continue
    fi
    # a damaged clip takes the geometry of the clean clip it was made from (NAME_MODEUNIT); a stream of a later
    # folder without a clean clip (made to break a limit) takes the first picture of the model's own list
    base=${name%_*}
    geometry=
    if [ ! -f "$refs/$name.info" ] && [ -f "$refs/$base.info" ]; then
      read -r width height depth _ coded_width coded_height < "$refs/$base.info"
      geometry=yes
    elif [ ! -f "$refs/$name.info" ] && [ "$dir" != "${dirs[0]}" ] &&
         read -r _ _ _ _ _ _ hex_width hex_height hex_depth _ < "$out/$name/pictures.txt"; then
      width=$((16#$hex_width))
      height=$((16#$hex_height))
      depth=$((16#$hex_depth))
      coded_width=$width
      coded_height=$height
      geometry=yes
    fi
    if [ -n "$geometry" ]; then
      bytes=$(( (width * height + 2 * ((width + 1) / 2) * ((height + 1) / 2)) * (depth > 8 ? 2 : 1) ))
      size=$(stat -c %s "$out/$name/out.yuv")
      cp "$out/$name/out.yuv" "$out/$name.yuv"
      echo "$width $height $depth $((size / bytes)) $coded_width $coded_height" > "$out/$name.info"
    fi
  done
done
exit $failed
