# Write the independent expected data
set -e
python3 dv/scripts/model_selftest_ref.py --out "$BUILD"

# Write the search capture with the models, then search it in floating point
"$SIM" +gen_search +build="$BUILD"
python3 dv/scripts/float_search.py --capture "$BUILD/capture.txt" --grid "$BUILD/grid.json" \
  --out "$BUILD/float_search.txt"
