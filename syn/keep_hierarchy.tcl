# Every design module keeps its hierarchy through synthesis. The yosys
# frontend names a module with parameters $paramod..., and the flow's size
# rule kept none of those, so a four-chain design was flattened into one abc
# run. Each module mapped on its own is mapped once however often it repeats.
setattr -mod -set keep_hierarchy 1 *gdf_*
