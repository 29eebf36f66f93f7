# The chain engines and the RAM wrapper are unchanged and held as black boxes.
[gold]
read_slang -I build/eqy/gold/rtl/include --top gdf_ofd -G NUM_CHAINS=1 --blackboxed-module gdf_ofd_chain --blackboxed-module gdf_ram_1r1w build/eqy/gold/rtl/gdf_ram_1r1w.v build/eqy/gold/rtl/gdf_ofd_chain.v build/eqy/gold/rtl/gdf_ofd.v
prep -top gdf_ofd
memory_map -rom-only

[gate]
read_slang -I rtl/include --top gdf_ofd -G NUM_CHAINS=1 --blackboxed-module gdf_ofd_chain --blackboxed-module gdf_ram_1r1w rtl/gdf_ram_1r1w.v rtl/gdf_ofd_chain.v rtl/gdf_ofd.v
prep -top gdf_ofd
# The one-chain plateau threshold came after the base. Driven with THRESH, it selects
# the same threshold for every chain mask, which is the base's behaviour.
delete -port gdf_ofd/cfg_ofd_thresh_one
cd gdf_ofd
connect -set cfg_ofd_thresh_one cfg_ofd_thresh
cd ..
memory_map -rom-only

[collect *]
join *

[strategy sat]
use sat
depth 5
