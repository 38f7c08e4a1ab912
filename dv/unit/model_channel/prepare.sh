#!/usr/bin/env bash
# Write the channel cases and name their folder
set -euo pipefail
mkdir -p "$1"
python3 dv/py/mnr_cases.py "$1" >&2
echo "+cases=$1"
