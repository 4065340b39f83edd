# Keep every unit under the top as its own module, so the area report can
# charge each standard cell to one unit. Units are flattened inside.
setattr -mod -set keep_hierarchy 1 $::env(DESIGN_NAME)/c:* %M
