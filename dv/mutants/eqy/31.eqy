[gold]
read_slang -I rtl/include --top gdf_chz_tree rtl/gdf_chz_rot.v rtl/gdf_chz_hb.v rtl/gdf_chz_hb_const.v rtl/gdf_chz_tree.v rtl/gdf_chz_meas.v
prep -top gdf_chz_tree

[gate]
read_slang -I build/mutant-verif/eqy/31/rtl/include --top gdf_chz_tree build/mutant-verif/eqy/31/rtl/gdf_chz_rot.v build/mutant-verif/eqy/31/rtl/gdf_chz_hb.v build/mutant-verif/eqy/31/rtl/gdf_chz_hb_const.v build/mutant-verif/eqy/31/rtl/gdf_chz_tree.v build/mutant-verif/eqy/31/rtl/gdf_chz_meas.v
prep -top gdf_chz_tree

[strategy sat]
use sat
depth 10
