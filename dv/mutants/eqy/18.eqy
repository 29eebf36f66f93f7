[gold]
read_slang -I rtl/include --top gdf_ofd -G NUM_CHAINS=4 rtl/gdf_ram_1r1w.v rtl/gdf_ofd_chain.v rtl/gdf_ofd.v
prep -top gdf_ofd

[gate]
read_slang -I build/mutant-verif/eqy/18/rtl/include --top gdf_ofd -G NUM_CHAINS=4 build/mutant-verif/eqy/18/rtl/gdf_ram_1r1w.v build/mutant-verif/eqy/18/rtl/gdf_ofd_chain.v build/mutant-verif/eqy/18/rtl/gdf_ofd.v
prep -top gdf_ofd

[strategy sat]
use sat
depth 10
