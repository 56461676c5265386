# Liberty files of the ASAP7 slow corner, sourced by synth.sh and pnr.sh
# with lib set to the platform's NLDM folder. AO comes first, because the
# first library sets the time unit (ps) for the synthesis tool.
std_libs=(
  "$lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macro_libs=(
  "$lib/fakeram7_256x256.lib"
  "$lib/fakeram_256x128.lib"
  "$lib/fakeram_256x64.lib"
  "$lib/fakeram7_256x32.lib"
  "$lib/fakeram7_2048x39.lib"
  "$lib/fakeregfile_128x64.lib"
  "$lib/fakeregfile_64x64.lib"
  "$lib/fakeregfile_32x46.lib"
)
