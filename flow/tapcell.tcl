# Rows of elver-seq: the platform has no tap or end cells; rows are cut 10 um
# clear of every SRAM macro (the halo), so the narrow channel between the two
# capture macros carries no standard-cell rails that the grid could not reach.
cut_rows -halo_width_x 10 -halo_width_y 10
