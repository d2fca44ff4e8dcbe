#!/usr/bin/env bash
# Test clips from ffmpeg sources
set -euo pipefail

out=${1:?usage: clips.sh OUTDIR WxH[:SOURCES[:FORMATS[:i]]] ...}
shift
command -v ffmpeg >/dev/null || { echo "clips: ffmpeg is not installed" >&2; exit 1; }
mkdir -p "$out"

for item in "$@"; do
  IFS=: read -r size sources formats scan <<<"$item"
  sources=${sources:-testsrc2,mandelbrot,noise}
  formats=${formats:-422p10,444p12}
  case ${scan:-} in
    '') suffix='' ;;
    i) suffix=_tff ;;
    *) echo "clips: $item: the fourth field must be i or empty" >&2; exit 1 ;;
  esac
  for fmt in ${formats//,/ }; do
    case $fmt in
      422p10) pix=yuv422p10le top=1023 ;;
      444p12) pix=yuv444p12le top=4095 ;;
    esac
    for source in ${sources//,/ }; do
      file=$out/${source}_${size}_${fmt}${suffix}.yuv
      [[ -s $file ]] && continue
      # Seed the noise per plane so every run makes the same picture
      case $source in
        noise) graph="nullsrc=size=$size:rate=1,format=$pix,geq=lum='random(1)*$top':cb='random(2)*$top':cr='random(3)*$top'" ;;
        *) graph="$source=size=$size:rate=1" ;;
      esac

      # Weave two consecutive frames, the first in the top field, with no vertical filter.
      # Convert before weaving, because a conversion after it does not give the samples of
      # the two frames. testsrc2 changes too little from frame to frame at 25 frames a
      # second to alter a small picture.
      if [[ -n $suffix ]]; then
        case $source in
          noise) graph=${graph/rate=1/rate=25} ;;
          *) graph="$source=size=$size:rate=5,format=$pix" ;;
        esac
        graph="$graph,interlace=scan=tff:lowpass=off"
      fi
      echo "clips: making $file"
      ffmpeg -nostdin -hide_banner -loglevel error -f lavfi -i "$graph" -frames:v 1 \
        -pix_fmt "$pix" -f rawvideo -y "$file.part"
      mv "$file.part" "$file"
    done
  done
done
