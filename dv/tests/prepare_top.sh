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

# Two paths, the first 4 dB weaker and 2.5 samples ahead of the strongest
stimulus fp_two_path_l31.adc --code-len 31 --pre-symbols 64 --launch 700.3 \
  --paths 0:-4:0,2.5:0:0.3 --seed 35

# Noise and a carrier and clock offset
stimulus rx_offset_l31.adc --code-len 31 --pre-symbols 64 --launch 811.6 \
  --snr-db 0 --ppm 20 --carrier-hz 6.5e9 --carrier-phase 0.3 --gain 0.5 --seed 32

# Long code at the offset limit
stimulus rx_drift_l127.adc --code-len 127 --pre-symbols 64 --launch 1500.5 \
  --ppm 40 --carrier-phase 0.6 --seed 33

# Write the keystream bits of one key, nonce and starting counter
keystream() {
  local name=$1
  shift
  echo "[prepare] $name"
  python3 "$root/dv/py/mnr_keystream.py" --out "$folder/$name" "$@"
}

# Sequence polarities: a 32-bit counter wrap, a carry out of the low half, a short frame
keystream sts_bits_0.txt --key 2b7e151628aed2a6abf7158809cf4f3c \
  --nonce f0f1f2f3f4f5f6f7f8f9fafb --counter 4294967280 --pulses 4096
keystream sts_bits_1.txt --key 8e73b0f7da0e6452c810f32b809079e5 \
  --nonce 000000000000000000000001 --counter 65528 --pulses 4096
keystream sts_bits_2.txt --key 603deb1015ca71be2b73aef0857d7781 \
  --nonce cafebabe0123456789abcdef --counter 305419896 --pulses 128

# Write one sequence frame with or without an early copy
sequence() {
  local name=$1
  shift
  echo "[prepare] $name"
  python3 "$root/dv/py/mnr_tamper.py" --out "$folder/$name" --code-len 127 --pre-symbols 64 \
    --key 3c4fcf098815f7aba6d2ae2816157e2b --nonce a5a5a5a500000001deadbeef --counter 32752 \
    --angle-deg 10 "$@"
}

# Clean sequences, one with noise
sequence sts_clean.adc --sts-pulses 128 --launch 1200 --seed 41
sequence sts_noisy.adc --sts-pulses 128 --launch 1300.4 --snr-db 5 --seed 42

# Early copies of the sequence alone, at the edges of the EARLY rule
sequence sts_copy2.adc --sts-pulses 128 --launch 1200 --advance 2 --copy-db 0 --seed 62
sequence sts_copy3.adc --sts-pulses 128 --launch 1200 --advance 3 --copy-db 0 --seed 53
sequence sts_copy4.adc --sts-pulses 128 --launch 1200 --advance 4 --copy-db 0 --seed 43
sequence sts_copy5.adc --sts-pulses 128 --launch 1200 --advance 5 --copy-db 0 --seed 44
sequence sts_copy20.adc --sts-pulses 128 --launch 1200 --advance 20 --copy-db 0 --seed 45
sequence sts_copy20_strong.adc --sts-pulses 128 --launch 1200 --advance 20 --copy-db 6 --seed 46
sequence sts_copy20_weak.adc --sts-pulses 128 --launch 1200 --advance 20 --copy-db -2 --seed 47
sequence sts_copy20_faint.adc --sts-pulses 128 --launch 1200 --advance 20 --copy-db -4 --seed 48
sequence sts_copy20_trace.adc --sts-pulses 128 --launch 1200 --advance 20 --copy-db -15 --seed 54
sequence sts_copy63.adc --sts-pulses 128 --launch 1200 --advance 63 --copy-db -2 --seed 49
sequence sts_copy64.adc --sts-pulses 128 --launch 1200 --advance 64 --copy-db -2 --seed 50
sequence sts_copy65.adc --sts-pulses 128 --launch 1200 --advance 65 --copy-db -2 --seed 55

# True path on tap 300 with P_REF 300, copy on tap 280
sequence sts_review.adc --sts-pulses 1024 --launch 1200 --advance 20 --copy-db 0 --seed 51

# A preamble alone from symbol 2, as from a transmitter that stopped, then a whole frame from
# symbol 400 plus 4 samples, off the first preamble's pulse grid, in noise of 12 per component
stray() {
  stimulus "$@" --code-len 31 --pre-symbols 64 --payload 4 --launch 99204 --stray-preamble 496:32 \
    --noise-sigma 12
}
for seed in 190 191 192 193 194 195 304 311 320 321 326; do
  stray "stray_preamble_$seed.adc" --seed "$seed"
done

# The same whole frame after noise alone of 32 per component, inside the reset AGC band
stimulus reset_noise_340.adc --code-len 31 --pre-symbols 64 --payload 4 --launch 99204 \
  --noise-sigma 32 --seed 340

# Noise of 32 per component for 40 symbols, on which acquisition takes a false lock, then 4 per
# component to the latest end of the receive, and a whole frame from symbol 300 plus k samples
# through one path 2 samples late, at 0.9 on antenna B. The file starts one clock ahead of the
# first received sample, so the noise steps down at sample 9,923 and the frame starts at
# 74,403 + k.
burst() {
  local seed=$1 k=$2
  stimulus "noise_burst_$seed.adc" --code-len 31 --pre-symbols 64 --payload 4 --launch $((74403 + k)) \
    --paths 2:0:0 --amplitude-b 0.9 --noise-sigma 32 --noise-step 9923:4 --samples 192451 --seed "$seed"
}
burst 477472 0
burst 957867 1
burst 249979 2
burst 869156 3
burst 581992 4
burst 522728 5
burst 877149 6
burst 117821 7

# A frame with a wrong header CRC and 24 payload bytes from symbol 20 to symbol 449, then a whole
# frame from the same transmitter 30 symbols later, on the first one's 8-sample grid plus 0.25
# sample or 4.25 samples off it, and 20 symbols later on the grid less 0.375 sample, in noise of
# 4 per component
after_bad_header() {
  local name=$1 launch=$2 seed=$3
  stimulus "$name" --code-len 31 --pre-symbols 64 --payload 4 --launch "$launch" --paths 2:0:0 \
    --amplitude-b 0.9 --noise-sigma 4 --bad-crc-frame 4963:24 --samples 192451 --seed "$seed"
}
after_bad_header bad_header_grid_610.adc 118803.25 610
after_bad_header bad_header_off4_611.adc 118807.25 611
after_bad_header bad_header_grid_612.adc 116322.625 612

# Offsets for the tracking loops, noiseless, with and without a sequence
accuracy() {
  stimulus "$@" --code-len 127 --pre-symbols 64 --carrier-phase 0.2
}
accuracy acc_p0_ppm35.adc --launch 1300.25 --ppm 35 --seed 50
accuracy acc_p4096_ppm35.adc --launch 1300.25 --ppm 35 --sts-pulses 4096 \
  --key 0f1e2d3c4b5a69788796a5b4c3d2e1f0 --nonce 00112233445566778899aabb --counter 96 --seed 51
accuracy acc_p4096_ppm40.adc --launch 1400.75 --ppm 40 --sts-pulses 4096 \
  --key 0f1e2d3c4b5a69788796a5b4c3d2e1f0 --nonce 00112233445566778899aabb --counter 96 --seed 60
accuracy acc_p4096_ppm_m40.adc --launch 1250.5 --ppm -40 --sts-pulses 4096 \
  --key 0f1e2d3c4b5a69788796a5b4c3d2e1f0 --nonce 00112233445566778899aabb --counter 96 --seed 61
accuracy acc_ppm_m40.adc --launch 900.5 --ppm -40 --seed 52
accuracy acc_ppm_m20.adc --launch 1111.1 --ppm -20 --seed 53
accuracy acc_ppm_p20.adc --launch 700.9 --ppm 20 --seed 54
accuracy acc_ppm_p40.adc --launch 1500.5 --ppm 40 --seed 55

# The longest sequence after a short preamble, which gives about 30 preamble updates
sequence_key="--key 0f1e2d3c4b5a69788796a5b4c3d2e1f0 --nonce 00112233445566778899aabb --counter 96"
stimulus seq_reach_n36.adc --code-len 127 --pre-symbols 36 --carrier-phase 0.2 --launch 1400.75 \
  --ppm 40 --sts-pulses 4096 $sequence_key --seed 62

# Sudden carrier steps that slip the loops, at pulse 2,048 of the sequence and at header bit 16
slip() {
  accuracy "$@" --launch 1400.75 --ppm 40 --sts-pulses 4096 $sequence_key --seed 63
}
slip slip_seq_phase.adc --phase-step sequence+262144:0.5
slip slip_seq_carrier.adc --carrier-step sequence+262144:2
slip slip_hdr_phase.adc --phase-step header+16384:0.5
slip slip_hdr_carrier.adc --carrier-step header+16384:10

# Clean sequences at -15 dB, where no loss of lock may be seen after the delimiter
noisy() {
  stimulus "$@" --pre-symbols 64 --snr-db -15 $sequence_key
}
noisy n15_p4096_p40.adc --code-len 127 --carrier-phase 0.2 --sts-pulses 4096 --ppm 40 --seed 171 \
  --launch 1400.75
noisy n15_p4096_m40.adc --code-len 127 --carrier-phase 0.2 --sts-pulses 4096 --ppm -40 --seed 172 \
  --launch 1250.5
noisy n15_p1024_p20.adc --code-len 127 --carrier-phase 0.2 --sts-pulses 1024 --ppm 20 --seed 173 \
  --launch 1111.1 --payload 64
noisy n15_l31_p1024_m20.adc --code-len 31 --carrier-phase 0.7 --sts-pulses 1024 --ppm -20 \
  --seed 174 --launch 900.3 --payload 32

# Short preambles whose loops still pull in at the header, noiseless and at -15 dB
pull_in() {
  stimulus "$@" --code-len 127 --pre-symbols 24 --carrier-phase 0.2
}
pull_in pull_n24_p20.adc --launch 1300.25 --ppm 20 --seed 180
pull_in pull_n24_m20.adc --launch 1111.1 --ppm -20 --seed 181
pull_in pull_n24_p20_n15.adc --launch 1300.25 --ppm 20 --snr-db -15 --seed 182

# A step of the transmitter clock from +20 to +30 ppm in preamble symbol 24
accuracy acc_ppm_step.adc --launch 1000 --ppm 20 --step-ppm 30 --step-sample 25384 --seed 56

# Two paths 6 dB apart on the 1/8-sample grid, the earlier one weaker
accuracy acc_two_path_1.adc --launch 1200.125 --paths 0:-6:0.1,1:0:0.6 --seed 57
accuracy acc_two_path_1p5.adc --launch 1200.5 --paths 0:-6:0.3,1.5:0:0.9 --seed 58
accuracy acc_two_path_2.adc --launch 1200.875 --paths 0:-6:0.7,2:0:0.2 --seed 59

# Worst timestamp of the acquisition figure (seed 1195, before its angle draw), as its ADC gave it
# from the receive start, with the gains the AGC took in that run
stimulus acc_figure_1195.adc --code-len 127 --pre-symbols 64 --launch 969.4847077365353 \
  --snr-db -15 --ppm 36.158376779190945 --carrier-phase 0.6947479329562781 \
  --gain 0.49982653068402155 --samples 116662 --gain-steps 557:29,1832:26 --skip-clocks 26 --seed 1195

# Clean multipath frames of the tamper figure (seeds 71131, 71151 and 71383) that were flagged, as
# their ADC gave them from the receive start, with the gain step their AGC took
stimulus tamper_figure_71131.adc --code-len 127 --pre-symbols 64 --sts-pulses 1024 \
  --key 41f95d215dac1f958133871b2548333d --nonce c1850c3f914a616353a6dae8 --counter 34835 \
  --launch 807.2069378406311 --snr-db -15 --ppm 17.735863507208016 \
  --carrier-phase 0.5160038947003109 \
  --paths 0.0:-0.5331255141912576:0.4768223916222456,2.712563450492378:0.0:0.17091367627185017,24.650682079326575:-7.476083296859165:0.9809830032739788,9.258474387145487:-9.087434176324502:0.4219886898884061 \
  --gain 0.7417300855362094 --samples 247584 --gain-steps 553:20 --skip-clocks 26 --seed 71131
stimulus tamper_figure_71151.adc --code-len 127 --pre-symbols 64 --sts-pulses 1024 \
  --key 83d6496a6c736516f3d2adb67f405c44 --nonce 27e9c2bf60188346b6d7f69d --counter 476858 \
  --launch 1574.2336115846015 --snr-db -15 --ppm -37.80593285345599 \
  --carrier-phase 0.34239455838726285 \
  --paths 0.0:-0.1860215625440811:0.9856679040279983,3.2391469708235032:0.0:0.8318515464572751,15.063450979464248:-4.432449085569889:0.7906567026117376,10.030826801643776:-6.991846688377104:0.5781679563417995 \
  --gain 0.312181016177863 --samples 248351 --gain-steps 553:29 --skip-clocks 26 --seed 71151
stimulus tamper_figure_71383.adc --code-len 127 --pre-symbols 64 --sts-pulses 1024 \
  --key 7d06a841601d75e6c8211ce2dca94fbb --nonce bb902a3827641c1d3785a0fb --counter 930496 \
  --launch 905.8067584802573 --snr-db -15 --ppm 32.68201256263082 \
  --carrier-phase 0.36180708022781194 \
  --paths 0.0:-0.32429181677837926:0.44465724362440495,1.7881801953854926:0.0:0.13059397477393953,30.23586021181979:-13.809183613158758:0.09644027178509107,7.271967985177832:-8.667013810866086:0.4861355039978493,5.159138034646295:-12.29240014201491:0.8884617326109578,25.446837345154403:-10.26075386741341:0.5498239483125067 \
  --gain 0.12096996531171487 --samples 247683 --gain-steps 553:33 --skip-clocks 26 --seed 71383

# Longest sequence and payload, cut 20,000 samples into the payload
sequence sts_long.adc --sts-pulses 4096 --payload 1023 --launch 900 --samples 682000 --seed 52

# Interferers 25 dB above the frame for the notches
interference() {
  local name=$1
  shift
  echo "[prepare] $name"
  python3 "$root/dv/py/mnr_interference.py" --out "$folder/$name" --code-len 31 --pre-symbols 64 \
    --payload 8 --launch 600 "$@"
}
interference notch_cw_dc.adc --tone 1.5e6:25 --seed 70
interference notch_cw_mid.adc --tone 150e6:25 --seed 71
interference notch_cw_edge.adc --tone=-240e6:25 --seed 72

# Switched on halfway through the preamble, two at once, and drifting by 3 MHz
interference notch_switch.adc --tone 150e6:25:8536 --seed 73
interference notch_two.adc --tone 80e6:25 --tone=-170e6:13 --seed 74
interference notch_drift.adc --tone 100e6:25:0:3e6 --seed 75

# Switched on halfway through an L = 127 preamble at -15 dB, found under freeze
interference notch_switch_noisy.adc --code-len 127 --snr-db -15 --tone 150e6:25:33112 --seed 77

# Switched on at symbol 58 of the L = 31 preamble, so the settling under freeze ends after the delimiter
interference notch_late_settle.adc --tone 150e6:25:14984 --seed 78

# Noise alone for 20,000 clocks
interference notch_noise.adc --no-frame --snr-db 0 --samples 60000 --seed 76

# A clean L = 31 frame through two paths, the first 3.1 dB down and 2.047 samples ahead of the
# strongest with 0.137 turn more phase, and antenna B a quarter turn ahead of antenna A. The file
# starts one clock ahead of the first received sample, so the frame lies 3,000 samples after it.
stimulus notch_clean_two_path.adc --code-len 31 --pre-symbols 20 --launch 3003 \
  --paths 5.953:-3.098:0.137,8:0:0 --phase-b 0.25 --seed 95

# Clean two-path frames as above with the paths drawn from the seed, the first 0 to 6 dB down
# and 1 to 4 samples ahead of the strongest, and every phase drawn
drawn_two_path() {
  local name=$1 seed=$2 channel
  read -ra channel <<<"$(python3 -c '
import sys
import numpy as np
rng = np.random.default_rng(int(sys.argv[1]))
ahead, down = rng.uniform(1.0, 4.0), rng.uniform(0.0, 6.0)
first, strongest, antenna_b = rng.uniform(size=3)
print(f"--paths {8 - ahead:.4f}:{-down:.3f}:{first:.4f},8:0:{strongest:.4f} --phase-b {antenna_b:.4f}")
' "$seed")"
  echo "[prepare] $name drawn with ${channel[*]}"
  stimulus "$name" --code-len 31 --pre-symbols 20 --launch 3003 "${channel[@]}" --seed "$seed"
}
drawn_two_path notch_clean_drawn_98.adc 98
drawn_two_path notch_clean_drawn_99.adc 99

# Two tones of amplitude 89 at +0.11 and -0.14 of the sample rate from the receive enable, with
# noise of 2 per component and an L = 63 frame through one path of 0.3 four symbols in. The two
# tones together drive the ADC into clipping.
two_tones() {
  interference "$@" --code-len 63 --pre-symbols 48 --payload 0 --launch 2019 --paths 0:-10.4576:0 \
    --gain 1 --noise-sigma 2 --tone-amplitude 89
}
two_tones notch_two_equal.adc --tone 109.824e6:20 --tone=-139.776e6:20 --seed 96
two_tones notch_two_17db.adc --tone 109.824e6:20 --tone=-139.776e6:3 --seed 97

# Two equal tones at -0.3223 and -0.0527 of the sample rate, both found, where the first path is
# reported about a sample early
two_tones notch_two_equal_1207.adc --tone=-321758178:20 --tone=-52660435:20 --seed 1207

echo "[prepare] wrote $(find "$folder" -name '*.adc' | wc -l) stimulus files to $folder"
