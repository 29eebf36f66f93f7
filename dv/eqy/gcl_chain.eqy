[gold]
read_slang -I build/eqy/gold/rtl/include --top gdf_gcl_chain build/eqy/gold/rtl/gdf_gcl_chain.v
prep -top gdf_gcl_chain
memory_map -rom-only

[gate]
read_slang -I rtl/include --top gdf_gcl_chain rtl/gdf_gcl_chain.v
prep -top gdf_gcl_chain
memory_map -rom-only

[collect *]
join *

[strategy sat]
use sat
depth 5
