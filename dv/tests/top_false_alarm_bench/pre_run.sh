# Predict the threshold and the false-alarm window of 24 blocks of 4 ms per cell
set -e
python3 dv/scripts/detection_stats.py --pfa 1e-4 --blocks 24 --cells 2048 --bins 96 \
  --out "$BUILD/stats.json"
