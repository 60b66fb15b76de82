# Floorplan of a block without memory macros (a companion block alone): a
# square core sized from the cell area, with the 20 um between core and die
# edge that the power ring needs.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 20
export ELVER_FETCH_PATH = 0
