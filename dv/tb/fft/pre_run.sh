#!/usr/bin/env bash
# Generate the FFT test frames and their float transforms
set -euo pipefail
python3 dv/scripts/fft_reference.py --out "$BUILD"
