# Write the capture that the test will make, then search it in floating point
set -e
"$SIM" +gen_search +build="$BUILD" $(cat dv/tests/top_search_cold3/plusargs)
python3 dv/scripts/float_search.py --capture "$BUILD/capture.txt" --grid "$BUILD/grid.json" \
  --out "$BUILD/float_search.txt"
