# Predict the threshold and the false-alarm window from the chi-square law
set -e
python3 dv/scripts/detection_stats.py --pfa 1e-4 --blocks 2 --cells 2048 --bins 96 \
  --out "$BUILD/stats.json"
