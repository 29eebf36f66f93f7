[gold]
read_slang -I rtl/include --top gdf_chz_meas_dft rtl/gdf_chz_meas_twiddle.v rtl/gdf_chz_meas_dft.v
prep -top gdf_chz_meas_dft

[gate]
read_slang -I build/mutant-verif/eqy/37/rtl/include --top gdf_chz_meas_dft build/mutant-verif/eqy/37/rtl/gdf_chz_meas_twiddle.v build/mutant-verif/eqy/37/rtl/gdf_chz_meas_dft.v
prep -top gdf_chz_meas_dft

[strategy sat]
use sat
depth 5
