[gold]
read_slang -I build/eqy/gold/rtl/include --top gdf_evt_eqy dv/eqy/gdf_evt_gold.v build/eqy/gold/rtl/gdf_evt.v
prep -top gdf_evt_eqy
flatten

[gate]
read_slang -I rtl/include --top gdf_evt_eqy dv/eqy/gdf_evt_gate.v rtl/gdf_evt.v
prep -top gdf_evt_eqy
flatten

# The rise threshold now holds the one-chain margin too and may pass the 12-bit range, so it
# is not matched as a cut point; the comparison is proved through it.
[match gdf_evt_eqy]
gold-nomatch u_evt.rise_thresh
gate-nomatch u_evt.rise_thresh

[strategy sat]
use sat
depth 5
