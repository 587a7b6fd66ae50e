# Virtual clock alignment

# Have the virtual clocks of the port delays follow the clock tree from the floorplan on.
# laypnr keeps the setting in the database, so every later step of the flow takes it over with
# the design. The flow variable PNR_ALIGN_VIRTUAL_CLOCKS, given in the environment of make or as
# a make argument, left the virtual clock at a latency of 0 after the tree, hence this hook.
align_virtual_clocks -follow
