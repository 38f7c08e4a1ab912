#!/usr/bin/env bash
# Top-level test inputs
set -euo pipefail

folder=${1:?usage: prepare_top.sh FOLDER}
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$folder"

# Write one channel-model stimulus
stimulus() {
  local name=$1
  shift
  echo "[prepare] $name"
  python3 "$root/dv/py/mnr_channel.py" --out "$folder/$name" "$@"
}

# Clean channel, fractional launch and angle
stimulus rx_clean_l31.adc --code-len 31 --pre-symbols 64 --launch 600.37 \
  --angle-deg 20 --seed 31

# Long code on a clean channel
stimulus rx_clean_l127.adc --code-len 127 --pre-symbols 64 --launch 1200.75 \
  --angle-deg -35 --seed 34

# Noise and a carrier and clock offset
stimulus rx_offset_l31.adc --code-len 31 --pre-symbols 64 --launch 811.6 \
  --snr-db 0 --ppm 20 --carrier-hz 6.5e9 --carrier-phase 0.3 --gain 0.5 --seed 32

# Long code at the offset limit
stimulus rx_drift_l127.adc --code-len 127 --pre-symbols 64 --launch 1500.5 \
  --ppm 40 --carrier-phase 0.6 --seed 33

echo "[prepare] wrote $(find "$folder" -name '*.adc' | wc -l) stimulus files to $folder"
