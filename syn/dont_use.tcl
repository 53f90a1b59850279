# Platform dont-use cells for the repairs of a flow step

# The bar lives only in the session, never in the .odb, and the stock floorplan step repairs
# setup before any stock script sets it, so each step that repairs must set it again.
set_dont_use $::env(DONT_USE_CELLS)

# Patterns that the layout summary checks the routed netlist against
set record [open $::env(REPORTS_DIR)/dont_use_cells.txt w]
puts $record [join $::env(DONT_USE_CELLS) \n]
close $record
