# Port clocks follow the tree

# Give the virtual clock of the port delays the tree's arrival at every step
# from here on, because the flow's scripts do not set the router's own flow
# variable for it.
align_virtual_clocks -follow
