# Flow hook before floorplan: the virtual clock of the port delays follows the clock tree
# The setting is kept in the layout database, so the later steps keep it.
align_virtual_clocks -follow
