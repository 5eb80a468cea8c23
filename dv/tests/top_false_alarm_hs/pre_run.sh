# Predict the threshold and the false-alarm window of one 20 ms coherent block per cell
set -e
python3 dv/scripts/detection_stats.py --pfa 1e-4 --blocks 1 --cells 2048 --bins 96 \
  --out "$BUILD/stats.json"
