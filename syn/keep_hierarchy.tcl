# Every design module keeps its hierarchy through synthesis. The yosys
# frontend names a module with parameters $paramod..., and the flow's size
# rule kept none of those, so a four-chain design was flattened into one abc
# run. Each module mapped on its own is mapped once however often it repeats.
#
# The leaves of the data-tree stages exist so that layout can take a stage in
# parts that fit the machine. Mapped alone they come out about a third larger
# than the stage mapped as one module (the synthesis and timing notes, section
# "Channelizer units"), so the full design maps each stage as one module.
if { $::env(DESIGN_NAME) == "gdf_top" } {
  # flatten skips a module that still holds processes
  yosys proc
  flatten *gdf_chz_hb_const *gdf_chz_hb
}
setattr -mod -set keep_hierarchy 1 *gdf_*
