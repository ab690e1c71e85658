#!/bin/sh
# =============================================================================
# decode_summary.sh : sum decode-rate shards and check the targets
# =============================================================================
# Targets: at least 99 % decoded for t up to the cap of 25, and fewer than one
# miscorrection in 20,000 frames above it.
cat "$@" | awk '
  /^DECODE / {
    t = $3
    frames[t] += $7; decoded[t] += $9; failed[t] += $11; wrong[t] += $13
    seen[t] = 1
  }
  /^TEST .*: FAIL/ { broken = broken " " $2 }
  END {
    bad = 0
    printf "%4s %8s %8s %8s %8s %9s  %s\n", "t", "frames", "decoded", "failed", "miscorr", "rate", "target"
    for (t = 0; t <= 40; t++) {
      if (!(t in seen)) continue
      rate = frames[t] ? decoded[t] / frames[t] : 0
      if (t <= 25) {
        ok = frames[t] > 0 && rate >= 0.99
        target = ">= 99 % decoded"
        need = 1000
      } else {
        ok = frames[t] > 0 && wrong[t] * 20000 < frames[t]
        target = "< 1 in 20000 miscorrected"
        need = 20000
      }
      if (!ok) bad = 1
      verdict = ok ? (frames[t] >= need ? "met" : "no miss at this count, the target needs " need " frames") : "MISSED"
      printf "%4d %8d %8d %8d %8d %8.4f%%  %s: %s\n", t, frames[t], decoded[t], failed[t], wrong[t], 100 * rate, target, verdict
    }
    if (broken != "") { print "shards failed:" broken; bad = 1 }
    exit bad
  }'
