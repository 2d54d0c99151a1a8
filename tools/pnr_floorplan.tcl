# Layout tool hook after the floorplan

# Align the port clock with the tree
#
# Gives each virtual clock of the port delays the latency of the clock tree
# at the registers, at every step and in write_sdc. The setting is kept in
# the database, so the later steps follow it too.
align_virtual_clocks -follow
puts "pnr_floorplan: virtual clocks follow the clock tree"
