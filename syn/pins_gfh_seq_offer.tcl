# Pins of gfh_seq_offer

# Keep the join input beside the mark valid
# The join input reaches the mark valid through three gates in the 200 ps that
# the port budgets leave between them, and the 5,966 pins of the unit spread
# over a die that the cells fill to under a tenth, so apart they cost a long wire.
set_io_pin_constraint -group -order -pin_names {init_i mark_valid_o}
