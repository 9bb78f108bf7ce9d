#!/usr/bin/env bash
set -u

decoder=$1
model=$2
cases=$3
work=$4
mkdir -p "$work"

python3 -c "
import random
random.seed(20)
open('$work/mip.bin', 'wb').write(bytes(random.randint(0, 16) for _ in range(5120)))
" || { echo "cross-check: cannot write the MIP table"; exit 1; }

images="flat_64x32_8 gradient_256x64_10 edges_192x64_12 noise_128x32_12 text_200x40_8
        texture_256x64_10"
configs=(
  "-t 0 -b 32 -q 32"
  "-t 1 -I -b 24 -q 36"
  "-t 7 -M -T -I -W $work/mip.bin -b 32 -q 40"
  "-t 15 -M -T -D -I -W $work/mip.bin -b 48 -q 24"
  "-t 15 -m -T -D -b 16 -q 45"
  "-t 15 -M -T -D -W $work/mip.bin -b 20 -q 50"
)

runs=0
failed=0
for image in $images; do
  if [ ! -f "$cases/$image.pgm" ]; then
    echo "cross-check: missing $cases/$image.pgm"
    failed=$((failed + 1))
    continue
  fi
  for index in "${!configs[@]}"; do
    name="$work/${image}_$index"
    runs=$((runs + 1))

    # ENCODE AND DECODE
    # shellcheck disable=SC2086
    if ! "$model" -v ${configs[$index]} -r "$name.model.yuv" "$cases/$image.pgm" "$name.slices" \
      > "$name.model.log" 2>&1; then
      echo "cross-check: $image [${configs[$index]}]: model failed"
      failed=$((failed + 1))
      continue
    fi
    if ! "$decoder" -vv -p -t "$work/mip.bin" -o "$name.decoded.yuv" "$name.slices" \
      > "$name.decoder.log" 2>&1; then
      echo "cross-check: $image [${configs[$index]}]: decoder rejected a slice"
      grep "bly_decode" "$name.decoder.log" | head -n 3
      failed=$((failed + 1))
      continue
    fi

    # RECONSTRUCTION
    if ! cmp -s "$name.model.yuv" "$name.decoded.yuv"; then
      echo "cross-check: $image [${configs[$index]}]: reconstruction differs"
      failed=$((failed + 1))
      continue
    fi

    # CTU ACCOUNTING
    # A fallback CTU is compared on its bits and bound only, because the model reports the
    # bins and cycles of the normal coding it replaced.
    awk '/^row /{ for (i = 1; i < NF; i++) v[$i] = $(i + 1)
                   if (v["fallback"]) print "fallback", v["bits"], v["bound"]
                   else print "normal", v["qp"], v["bits"], v["bound"], v["bins"], v["cycles"] }' \
      "$name.model.log" > "$name.model.ctus"
    awk '/^  ctu /{ if ($3 == "fallback") print "fallback", $7, $9
                    else print "normal", $5, $7, $9, $11, $13 }' \
      "$name.decoder.log" > "$name.decoder.ctus"
    if [ ! -s "$name.model.ctus" ] || ! cmp -s "$name.model.ctus" "$name.decoder.ctus"; then
      echo "cross-check: $image [${configs[$index]}]: CTU accounting differs"
      diff "$name.model.ctus" "$name.decoder.ctus" | head -n 4
      failed=$((failed + 1))
    fi
  done
done

echo "decoder cross-check against the encoder model: $runs runs, $failed failed"
[ "$failed" -eq 0 ]
