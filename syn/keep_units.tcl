# Every instance of sx_nvme stays a module of its own through synthesis, so
# the cell report counts each unit apart. Logic inside a unit is flattened.
setattr -mod -set keep_hierarchy 1 $::env(DESIGN_NAME)/c:* %M A:blackbox %d
