#!/usr/bin/env bash
# Makes the committed writer streams dv/tests/cases/writer_*.hevc and checks each one with two decoders.
# A stream is copied into dv/tests/cases only when it passes.
# Usage: dv/writer/make_streams.sh [work directory]
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
cases=$root/dv/tests/cases
work=${1:-$root/build/writer}
max_bytes=40000
mkdir -p "$work"

# profile and seed of every committed stream
streams=(
  "intra_basic 1"
  "intra_main10 1"
  "ctb16 1"
  "ctb32 1"
  "minmax_tu 1"
  "tiles_uniform 1"
  "tiles_explicit 1"
  "wpp 2"
  "wpp_narrow 1"
  "slices_dependent 1"
  "pcm_bypass 1"
  "qp_delta 1"
  "deblock_sao 1"
  "output_flags 1"
  "conf_window 1"
  "inter_basic 1"
  "inter_ltr 1"
  "inter_b 1"
  "weighted 1"
  "scaling_lists 1"
  "sub_layers 1"
  "pps_replace 1"
  "ctb64_edges 1"
  "bitdepth_mixed 1"
  "bipred_same 1"
  "wide_4096 1"
  "tile_motion 1"
  "tile_motion_apart 1"
  "ctb16_across 1"
  "output_flags_across 1"
  "slices_dependent_across 1"
  "pcm_bypass_luma_sao 1"
  "wpp_luma_sao 1"
  "pps_replace_luma_sao 1"
  "sps_resent 1"
  "pps_resent 1"
  "poc_wrap 1"
  "poc_prev_tid0 1"
  "cra_curr 1"
  "cra_curr_sps 1"
  "cra_curr_lt 1"
  "bla_curr 1"
)
model_only=" $(tr '\n' ' ' < "$here/model_only") "
# libde265 ignores no_output_of_prior_pics_flag, so it outputs more pictures than ffmpeg here
output_subset=" output_flags output_flags_across "
# ffmpeg refuses a PPS between two slice segments of a picture even when it is unchanged; without those PPS NAL
# units it must reconstruct what libde265 reconstructs from the whole stream
inner_params=" pps_resent "
# libde265 loses its reference pictures when the active SPS arrives again unchanged, so ffmpeg alone checks these
no_libde265=" sps_resent "
# these must carry an emulation-prevention byte inside a substream that an entry point delimits
needs_epb=" wpp tiles_uniform tiles_explicit "
# PCM CUs without loop filtering must come out as coded: every plane in libde265, luma in ffmpeg, whose
# chroma SAO changes such samples
pcm_exact=" wpp pcm_bypass pps_replace wpp_luma_sao pcm_bypass_luma_sao pps_replace_luma_sao "

for tool in ffmpeg ffprobe libde265-dec265 python3; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool is not installed"
    exit 1
  fi
done

pass=0
fail=0
for entry in "${streams[@]}"; do
  read -r profile seed <<< "$entry"
  out=$work/writer_$profile.hevc
  trace=()
  [[ $pcm_exact == *" $profile "* ]] && trace=(--pcm-trace "$work/$profile.pcm")
  if ! python3 "$here/hevc_writer.py" --seed "$seed" --profile "$profile" --out "$out" "${trace[@]}" \
      > "$work/$profile.log"; then
    echo "FAIL $profile (writer error, see $work/$profile.log)"
    fail=$((fail + 1))
    continue
  fi
  if [[ $needs_epb == *" $profile "* ]] && grep -q "substream_epb 0," "$work/$profile.log"; then
    echo "FAIL $profile (no emulation-prevention byte inside a substream)"
    fail=$((fail + 1))
    continue
  fi
  size=$(stat -c %s "$out")
  if [ "$size" -gt $max_bytes ]; then
    echo "FAIL $profile ($size bytes, above $max_bytes)"
    fail=$((fail + 1))
    continue
  fi

  # a stream that ffmpeg refuses by design must still be refused, so the list stays true
  errors=$(ffmpeg -nostdin -v error -i "$out" -f null - 2>&1)
  rc=$?
  if [[ $model_only == *" $profile "* ]]; then
    if [ $rc -eq 0 ] && [ -z "$errors" ]; then
      echo "FAIL $profile (listed as model only, but ffmpeg decodes it)"
      fail=$((fail + 1))
      continue
    fi
    checked="checked against the reference model alone"
    if [[ $inner_params == *" $profile "* ]]; then
      base=$work/$profile
      python3 "$here/drop_inner_params.py" "$out" "$base.outer.hevc" > /dev/null
      for filters in on off; do
        skip_ffmpeg=()
        skip_de265=()
        [ $filters = off ] && skip_ffmpeg=(-skip_loop_filter all) && skip_de265=(--disable-deblocking --disable-sao)
        ffmpeg -nostdin -v error "${skip_ffmpeg[@]}" -i "$base.outer.hevc" -f rawvideo -pix_fmt yuv420p \
          -y "$base.outer.$filters.ffmpeg.yuv" > "$base.outer.ffmpeg.log" 2>&1
        libde265-dec265 -q -t 0 "${skip_de265[@]}" -o "$base.$filters.de265.yuv" "$out" > "$base.de265.log" 2>&1
        if [ -s "$base.outer.ffmpeg.log" ] || grep -qi "warning\|error" "$base.de265.log"; then
          checked="decoder messages, see $base.outer.ffmpeg.log and $base.de265.log"
          break
        fi
        if ! cmp -s "$base.outer.$filters.ffmpeg.yuv" "$base.$filters.de265.yuv"; then
          checked="ffmpeg without the inner PPS differs from libde265 with the filters $filters"
          break
        fi
        checked="ffmpeg without the inner PPS equal to libde265, filters on and off"
      done
      if [[ $checked != *equal* ]]; then
        echo "FAIL $profile ($checked)"
        fail=$((fail + 1))
        continue
      fi
    fi
    cp "$out" "$cases/"
    echo "PASS $profile ($size bytes, refused by ffmpeg, $checked)"
    pass=$((pass + 1))
    continue
  fi
  if [ $rc -ne 0 ] || [ -n "$errors" ]; then
    echo "FAIL $profile (ffmpeg: $(echo "$errors" | head -1))"
    fail=$((fail + 1))
    continue
  fi

  if [[ $no_libde265 == *" $profile "* ]]; then
    cp "$out" "$cases/"
    echo "PASS $profile ($size bytes, not decoded by libde265)"
    pass=$((pass + 1))
    continue
  fi

  # libde265 parses the same syntax without a warning and, with the in-loop filters off in both
  # decoders, reconstructs the same pictures
  base=$work/$profile
  probe=$(ffprobe -v error -select_streams v:0 -show_entries stream=pix_fmt,width,height -of csv=p=0 "$out")
  IFS=, read -r width height pixfmt <<< "$probe"
  sample_bytes=1
  [[ $pixfmt == *10le ]] && sample_bytes=2
  ffmpeg -nostdin -v error -skip_loop_filter all -i "$out" -f rawvideo -pix_fmt "$pixfmt" \
    -y "$base.nofilter.ffmpeg.yuv"
  libde265-dec265 -q -t 0 --disable-deblocking --disable-sao -o "$base.nofilter.de265.yuv" "$out" \
    > "$base.de265.log" 2>&1
  if grep -qi "warning\|error" "$base.de265.log"; then
    echo "FAIL $profile (libde265: $(grep -i -m1 'warning\|error' "$base.de265.log"))"
    fail=$((fail + 1))
    continue
  fi
  subset=
  [[ $output_subset == *" $profile "* ]] && subset=--subset
  if ! python3 "$here/compare_yuv.py" $subset --width "$width" --height "$height" \
      --sample-bytes $sample_bytes "$base.nofilter.ffmpeg.yuv" "$base.nofilter.de265.yuv" \
      > "$base.compare.log" 2>&1; then
    echo "FAIL $profile (ffmpeg and libde265 differ with the filters off: $(tail -1 "$base.compare.log"))"
    fail=$((fail + 1))
    continue
  fi

  # with the filters on, a difference is reported but decides nothing: ffmpeg is the reference
  ffmpeg -nostdin -v error -i "$out" -f rawvideo -pix_fmt "$pixfmt" -y "$base.ffmpeg.yuv"
  libde265-dec265 -q -t 0 -o "$base.de265.yuv" "$out" > /dev/null 2>&1
  if cmp -s "$base.ffmpeg.yuv" "$base.de265.yuv"; then
    filtered="filtered output equal"
  else
    filtered="filtered output differs from libde265"
  fi
  if [ ${#trace[@]} -gt 0 ]; then
    pcm_args=(--width "$width" --height "$height" --sample-bytes $sample_bytes "$work/$profile.pcm")
    if ! python3 "$here/check_pcm.py" "${pcm_args[@]}" "$base.de265.yuv" > "$base.pcm.de265.log" 2>&1; then
      echo "FAIL $profile (PCM samples of libde265: $(tail -1 "$base.pcm.de265.log"))"
      fail=$((fail + 1))
      continue
    fi
    if ! python3 "$here/check_pcm.py" --planes y "${pcm_args[@]}" "$base.ffmpeg.yuv" \
        > "$base.pcm.ffmpeg.log" 2>&1; then
      echo "FAIL $profile (PCM luma samples of ffmpeg: $(tail -1 "$base.pcm.ffmpeg.log"))"
      fail=$((fail + 1))
      continue
    fi
    filtered="$filtered, ffmpeg PCM check: $(tail -1 "$base.pcm.ffmpeg.log")"
  fi
  cp "$out" "$cases/"
  echo "PASS $profile ($size bytes, $filtered)"
  pass=$((pass + 1))
done
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
