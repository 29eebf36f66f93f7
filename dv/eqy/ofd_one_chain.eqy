# The chain engines and the RAM wrapper are unchanged and held as black boxes.
[gold]
read_slang -I build/eqy/gold/rtl/include --top gdf_ofd -G NUM_CHAINS=1 --blackboxed-module gdf_ofd_chain --blackboxed-module gdf_ram_1r1w build/eqy/gold/rtl/gdf_ram_1r1w.v build/eqy/gold/rtl/gdf_ofd_chain.v build/eqy/gold/rtl/gdf_ofd.v
prep -top gdf_ofd
memory_map -rom-only

[gate]
read_slang -I rtl/include --top gdf_ofd -G NUM_CHAINS=1 --blackboxed-module gdf_ofd_chain --blackboxed-module gdf_ram_1r1w rtl/gdf_ram_1r1w.v rtl/gdf_ofd_chain.v rtl/gdf_ofd.v
prep -top gdf_ofd
memory_map -rom-only

[collect *]
join *

[strategy sat]
use sat
depth 5
