#!/usr/bin/env bash
# Test clips from ffmpeg sources
set -euo pipefail

out=${1:?usage: clips.sh OUTDIR WxH[:SOURCES[:FORMATS]] ...}
shift
command -v ffmpeg >/dev/null || { echo "clips: ffmpeg is not installed" >&2; exit 1; }
mkdir -p "$out"

for item in "$@"; do
  IFS=: read -r size sources formats <<<"$item"
  sources=${sources:-testsrc2,mandelbrot,noise}
  formats=${formats:-422p10,444p12}
  for fmt in ${formats//,/ }; do
    case $fmt in
      422p10) pix=yuv422p10le top=1023 ;;
      444p12) pix=yuv444p12le top=4095 ;;
    esac
    for source in ${sources//,/ }; do
      file=$out/${source}_${size}_${fmt}.yuv
      [[ -s $file ]] && continue
      # Seed the noise per plane so every run makes the same picture
      case $source in
        noise) graph="nullsrc=size=$size:rate=1,format=$pix,geq=lum='random(1)*$top':cb='random(2)*$top':cr='random(3)*$top'" ;;
        *) graph="$source=size=$size:rate=1" ;;
      esac
      echo "clips: making $file"
      ffmpeg -nostdin -hide_banner -loglevel error -f lavfi -i "$graph" -frames:v 1 \
        -pix_fmt "$pix" -f rawvideo -y "$file.part"
      mv "$file.part" "$file"
    done
  done
done
