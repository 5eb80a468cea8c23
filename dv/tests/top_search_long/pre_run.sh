# Write the capture that the test will make, then search it in floating point without and
# with the host data bits
set -e
"$SIM" +gen_search +build="$BUILD" $(cat "$(dirname "$0")/plusargs")
python3 dv/scripts/float_search.py --capture "$BUILD/capture.txt" --grid "$BUILD/grid.json" \
  --out "$BUILD/float_plain.txt" --slip
python3 dv/scripts/float_search.py --capture "$BUILD/capture.txt" --grid "$BUILD/grid_bits.json" \
  --out "$BUILD/float_bits.txt" --slip
