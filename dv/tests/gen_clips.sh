#!/usr/bin/env bash
# Builds the clean clips of dv/tests/cases with ffmpeg's libx265 encoder from lavfi sources.
# Usage: dv/tests/gen_clips.sh [output directory [clip ...]]
# Named clips alone are built when any are given.
set -euo pipefail

out=${1:-$(cd "$(dirname "$0")" && pwd)/cases}
shift $(( $# > 0 ? 1 : 0 ))
only=" $* "
mkdir -p "$out"

common="log-level=error:frame-threads=1:info=0:hash=0"

# name  size  frames  pixel-format  source  x265-parameters
clips=(
  "intra8_64x64       64x64    3 yuv420p     testsrc2  keyint=1:qp=32"
  "intra10_64x64      64x64    3 yuv420p10le testsrc2  keyint=1:qp=32"
  "intra8_200x120     200x120  2 yuv420p     testsrc2  keyint=1:qp=30"
  "intra10_72x40      72x40    2 yuv420p10le mandel    keyint=1:qp=28"
  "intra8_qp22        200x120  2 yuv420p     testsrc2  keyint=1:qp=22:sao=0"
  "intra10_qp22       200x120  2 yuv420p10le testsrc2  keyint=1:qp=22:sao=0"
  "intra8_ctu16       72x40    2 yuv420p     testsrc2  keyint=1:qp=30:ctu=16:min-cu-size=8"
  "intra8_ctu32_tskip 200x120  2 yuv420p     testsrc2  keyint=1:qp=27:ctu=32:tskip=1"
  "intra8_nosao_nodbk 72x40    2 yuv420p     testsrc2  keyint=1:qp=30:sao=0:deblock=0"
  "intra8_nosignhide  72x40    2 yuv420p     testsrc2  keyint=1:qp=26:signhide=0"
  "intra8_scaling     200x120  2 yuv420p     testsrc2  keyint=1:qp=28:scaling-list=default"
  "intra8_lossless    72x40    2 yuv420p     testsrc2  keyint=1:lossless=1"
  "intra8_cip         72x40    2 yuv420p     testsrc2  keyint=1:qp=30:constrained-intra=1"
  "p8_200x120         200x120  6 yuv420p     testsrc2  keyint=30:bframes=0:qp=30"
  "p10_72x40          72x40    6 yuv420p10le testsrc2  keyint=30:bframes=0:qp=30"
  "b8_hier_200x120    200x120  9 yuv420p     testsrc2  keyint=30:bframes=4:b-pyramid=1:b-adapt=0:qp=30"
  "b10_hier_72x40     72x40    9 yuv420p10le testsrc2  keyint=30:bframes=3:b-pyramid=1:b-adapt=0:qp=30"
  "b8_amp             200x120  6 yuv420p     testsrc2  keyint=30:bframes=2:b-adapt=0:rect=1:amp=1:qp=28"
  "b8_nowpp_ctu32     200x120  6 yuv420p     testsrc2  keyint=30:bframes=2:b-adapt=0:wpp=0:ctu=32:qp=30"
  "b8_wpp_ctu16       72x40    6 yuv420p     testsrc2  keyint=30:bframes=2:b-adapt=0:wpp=1:ctu=16:qp=30"
  "b8_slices          200x120  5 yuv420p     testsrc2  keyint=30:bframes=2:b-adapt=0:slices=3:qp=30"
  "p8_weighted        200x120  8 yuv420p     fade      keyint=30:bframes=0:weightp=1:qp=28"
  "b8_weighted        200x120  8 yuv420p     fade      keyint=30:bframes=2:b-adapt=0:weightp=1:weightb=1:qp=28"
  "p10_weighted       72x40    8 yuv420p10le fade      keyint=30:bframes=0:weightp=1:qp=28"
  "b8_scaling_tskip   200x120  6 yuv420p     testsrc2  keyint=30:bframes=2:b-adapt=0:scaling-list=default:tskip=1:qp=28"
  "b10_sao_tmvp       200x120  6 yuv420p10le mandel    keyint=30:bframes=2:b-adapt=0:sao=1:tmvp=1:max-merge=5:qp=32"
  "b8_open_gop        72x40   18 yuv420p     testsrc2  keyint=8:min-keyint=8:open-gop=1:bframes=3:b-adapt=0:scenecut=0:qp=30"
  "p8_crop_100x60     100x60   4 yuv420p     testsrc2  keyint=30:bframes=0:qp=30"
  "intra8_custom_lists 200x120 2 yuv420p     testsrc2  keyint=1:qp=28:scaling-list=@LISTS@"
  "b8_custom_lists    200x120  5 yuv420p     testsrc2  keyint=30:bframes=2:b-adapt=0:qp=30:scaling-list=@LISTS@"
  "b8_aq_qp_delta     200x120  6 yuv420p     testsrc2  keyint=30:bframes=2:b-adapt=0:crf=28:aq-mode=2:qg-size=16"
  "b10_aq_qp_delta    72x40    6 yuv420p10le mandel    keyint=30:bframes=2:b-adapt=0:crf=26:aq-mode=1:qg-size=8:ctu=32"
  "b8_cip             200x120  6 yuv420p     testsrc2  keyint=30:bframes=2:b-adapt=0:qp=30:constrained-intra=1"
  "b8_cu_lossless     72x40    5 yuv420p     testsrc2  keyint=30:bframes=2:b-adapt=0:qp=12:cu-lossless=1"
  "b8_tu_depth        200x120  5 yuv420p     testsrc2  keyint=30:bframes=2:b-adapt=0:qp=28:tu-intra-depth=3:tu-inter-depth=3:max-tu-size=16"
  "b8_offsets_deblock 200x120  5 yuv420p     testsrc2  keyint=30:bframes=2:b-adapt=0:qp=34:cbqpoffs=-3:crqpoffs=4:deblock=3,-2"
  "b8_refs4_ctu16     72x40    8 yuv420p     testsrc2  keyint=30:bframes=3:b-adapt=0:ref=4:ctu=16:qp=30"
  "p8_pan_256x64      256x64   8 yuv420p     pan       keyint=30:bframes=0:qp=30:ref=1:min-cu-size=8"
  "b8_hier_256x128    256x128  9 yuv420p     testsrc2  keyint=30:bframes=3:b-pyramid=1:b-adapt=0:qp=30"
  "b8_zoom_320x192    320x192  9 yuv420p     zoom      keyint=30:bframes=3:b-pyramid=1:b-adapt=0:qp=30"
)

# a non-default scaling list file in the encoder's text format (read in this order), values made up to
# exercise the syntax
lists=$(mktemp)
trap 'rm -f "$lists"' EXIT
for size in 4 8 16 32; do
  for kind in INTRA INTER; do
    n=$(( size == 4 ? 16 : 64 ))
    for comp in LUMA CHROMAU CHROMAV; do
      echo "${kind}${size}X${size}_${comp} ="
      for ((i = 0; i < n; i++)); do
        printf '%d,' $(( 16 + ((i * 5 + size + ${#comp}) % 13) * 2 + (${#kind} == 5 ? 0 : 8) ))
        (( i % 8 == 7 )) && echo
      done
      if (( size >= 16 )); then
        echo "${kind}${size}X${size}_${comp}_DC ="
        echo $(( 18 + ${#comp} + size / 16 ))
      fi
    done
  done
done > "$lists"

source_of() {
  local kind=$1 size=$2
  case $kind in
    testsrc2) echo "testsrc2=size=$size:rate=25" ;;
    mandel)   echo "mandelbrot=size=$size:rate=25" ;;
    fade)     echo "testsrc2=size=$size:rate=25,fade=type=in:start_frame=1:nb_frames=6" ;;
    pan)      echo "mandelbrot=size=640x360:rate=25,crop=${size/x/:}:x=100+3*n:y=120+2*n" ;;
    zoom)     echo "testsrc2=size=$size:rate=25,zoompan=z=1+0.02*on:d=1:x=iw/2-iw/zoom/2:y=ih/2-ih/zoom/2:s=$size" ;;
    *) echo "unknown source $kind" >&2; exit 1 ;;
  esac
}

for entry in "${clips[@]}"; do
  read -r name size frames pixfmt kind params <<< "$entry"
  [[ $only == "  " || $only == *" $name "* ]] || continue
  params=${params//@LISTS@/$lists}
  ffmpeg -nostdin -hide_banner -loglevel error -f lavfi -i "$(source_of "$kind" "$size")" \
    -frames:v "$frames" -pix_fmt "$pixfmt" -c:v libx265 -x265-params "$common:$params" \
    -f hevc -y "$out/$name.hevc"
  echo "$name $(stat -c %s "$out/$name.hevc") bytes"
done

# the open-GOP clip cut at its first CRA picture, so its RASL pictures must be dropped
[[ $only == "  " || $only == *" b8_cra_start "* ]] || exit 0
cut=$(grep -obUaP '\x00\x00\x01\x40\x01' "$out/b8_open_gop.hevc" | sed -n 2p | cut -d: -f1)
tail -c +$((cut + 1)) "$out/b8_open_gop.hevc" > "$out/b8_cra_start.hevc"
echo "b8_cra_start $(stat -c %s "$out/b8_cra_start.hevc") bytes"

# clips of the recovery tests, kept in their own folder so that the decode suites, the figures and the damage
# campaign, which take every clip of the cases folder, leave them out
recovery=(
  "inter8_tmvp_32x16  32x16    3 yuv420p     testsrc2  keyint=30:bframes=0:ref=1:ctu=16:min-cu-size=8:tmvp=1:qp=28"
)
mkdir -p "$out/recovery"
for entry in "${recovery[@]}"; do
  read -r name size frames pixfmt kind params <<< "$entry"
  ffmpeg -nostdin -hide_banner -loglevel error -f lavfi -i "$(source_of "$kind" "$size")" \
    -frames:v "$frames" -pix_fmt "$pixfmt" -c:v libx265 -x265-params "$common:$params" \
    -f hevc -y "$out/recovery/$name.hevc"
  echo "recovery/$name $(stat -c %s "$out/recovery/$name.hevc") bytes"
done
