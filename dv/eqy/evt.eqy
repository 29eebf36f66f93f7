[gold]
read_slang -I build/eqy/gold/rtl/include --top gdf_evt_eqy dv/eqy/gdf_evt_gold.v build/eqy/gold/rtl/gdf_evt.v
prep -top gdf_evt_eqy
flatten

[gate]
read_slang -I rtl/include --top gdf_evt_eqy dv/eqy/gdf_evt_gate.v rtl/gdf_evt.v
prep -top gdf_evt_eqy
flatten

[strategy sat]
use sat
depth 5
