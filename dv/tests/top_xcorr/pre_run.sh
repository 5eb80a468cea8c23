# Write the capture that the test will make, then search the weak PRN in floating point
set -e
here="dv/tests/top_xcorr"
sim="${SIM:-build/test/_obj/$(python3 dv/scripts/build_key.py tb_top_xcorr "$here/tb.f")/sim}"
"$sim" +gen_search +build="$BUILD"
python3 dv/scripts/float_search.py --capture "$BUILD/capture.txt" --grid "$BUILD/grid_weak.json" \
  --out "$BUILD/float_weak.txt"
