# ASAP7 SLOW CORNER, REGULAR VT, THEN THE RAM MACROS
# The first library sets the time unit, so the macros, which are in ns, go last.
lib_dir=${ASAP7_LIB_DIR:-${FLOW_HOME:?FLOW_HOME must point at OpenROAD-flow-scripts}/platforms/asap7/lib/NLDM}
libs=(
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/fakeram7_256x32.lib"
  "$lib_dir/fakeregfile_128x64.lib"
)
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "synth: $lib is missing" >&2; exit 1; }
done
