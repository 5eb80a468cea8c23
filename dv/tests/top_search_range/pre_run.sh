# Write the capture that the test will make, then search it in floating point once per case
set -e
"$SIM" +gen_search +build="$BUILD" $(cat "$(dirname "$0")/plusargs")
for grid in "$BUILD"/grid_*.json; do
  index="${grid##*_}"
  index="${index%.json}"
  python3 dv/scripts/float_search.py --capture "$BUILD/capture.txt" --grid "$grid" \
    --out "$BUILD/float_$index.txt" --slip
done
