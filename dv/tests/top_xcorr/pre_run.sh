# Write the capture that the test will make, then search the weak PRN in floating point
set -e
"$SIM" +gen_search +build="$BUILD"
python3 dv/scripts/float_search.py --capture "$BUILD/capture.txt" --grid "$BUILD/grid_weak.json" \
  --out "$BUILD/float_weak.txt"
