[gold]
read_slang -I rtl/include --top gdf_chz_tree rtl/gdf_chz_rot.v rtl/gdf_chz_hb.v rtl/gdf_chz_hb_const.v rtl/gdf_chz_hb_const_line.v rtl/gdf_chz_hb_const_out.v rtl/gdf_chz_hb_const_sum.v rtl/gdf_chz_hb_rail.v rtl/gdf_chz_hb_round.v rtl/gdf_chz_hb_seq.v rtl/gdf_chz_tree.v rtl/gdf_chz_tree_rot.v rtl/gdf_chz_meas.v
prep -top gdf_chz_tree

[gate]
read_slang -I build/mutant-verif/eqy/31/rtl/include --top gdf_chz_tree build/mutant-verif/eqy/31/rtl/gdf_chz_rot.v build/mutant-verif/eqy/31/rtl/gdf_chz_hb.v build/mutant-verif/eqy/31/rtl/gdf_chz_hb_const.v build/mutant-verif/eqy/31/rtl/gdf_chz_hb_const_line.v build/mutant-verif/eqy/31/rtl/gdf_chz_hb_const_out.v build/mutant-verif/eqy/31/rtl/gdf_chz_hb_const_sum.v build/mutant-verif/eqy/31/rtl/gdf_chz_hb_rail.v build/mutant-verif/eqy/31/rtl/gdf_chz_hb_round.v build/mutant-verif/eqy/31/rtl/gdf_chz_hb_seq.v build/mutant-verif/eqy/31/rtl/gdf_chz_tree.v build/mutant-verif/eqy/31/rtl/gdf_chz_tree_rot.v build/mutant-verif/eqy/31/rtl/gdf_chz_meas.v
prep -top gdf_chz_tree

[strategy sat]
use sat
depth 10
