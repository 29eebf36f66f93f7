# The engines, the history unit, the combiners and the RAM wrapper are unchanged and held as
# black boxes. The new short_win output is proved equal to the window the old unit clamped.
[gold]
read_slang -I build/eqy/gold/rtl/include --top gdf_pwr -G NUM_CHAINS=1 --blackboxed-module gdf_pwr_engine --blackboxed-module gdf_pwr_hist --blackboxed-module gdf_pwr_comb --blackboxed-module gdf_ram_1r1w build/eqy/gold/rtl/gdf_ram_1r1w.v build/eqy/gold/rtl/gdf_pwr_ladd.v build/eqy/gold/rtl/gdf_pwr_log.v build/eqy/gold/rtl/gdf_pwr_comb.v build/eqy/gold/rtl/gdf_pwr_hist.v build/eqy/gold/rtl/gdf_pwr_engine.v build/eqy/gold/rtl/gdf_pwr.v
prep -top gdf_pwr
memory_map -rom-only
add -output short_win 6
connect -set short_win pwr_win

[gate]
read_slang -I rtl/include --top gdf_pwr -G NUM_CHAINS=1 --blackboxed-module gdf_pwr_engine --blackboxed-module gdf_pwr_hist --blackboxed-module gdf_pwr_comb --blackboxed-module gdf_ram_1r1w rtl/gdf_ram_1r1w.v rtl/gdf_pwr_ladd.v rtl/gdf_pwr_log.v rtl/gdf_pwr_comb.v rtl/gdf_pwr_hist.v rtl/gdf_pwr_engine.v rtl/gdf_pwr.v
prep -top gdf_pwr
memory_map -rom-only

[collect *]
join *

[strategy sat]
use sat
depth 5
