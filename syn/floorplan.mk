# Floorplans of the units laid out alone. A unit whose ports need more edge than its cells give
# (about 0.1 um a pin) gets a fixed die, the others a core sized by utilization.
FLOORPLAN_DIE_ero_axi_rd_mux := 0 0 20 20
FLOORPLAN_CORE_ero_axi_rd_mux := 2 2 18 18
FLOORPLAN_DIE_ero_ntc_merge := 0 0 30 30
FLOORPLAN_CORE_ero_ntc_merge := 2 2 28 28
FLOORPLAN_DIE_ero_cap_arb := 0 0 40 40
FLOORPLAN_CORE_ero_cap_arb := 2 2 38 38
# The CRC's 5,000 pins are spread four tracks apart, as at two the router could not reach them all
# on M4.
FLOORPLAN_DIE_ero_crc := 0 0 240 240
FLOORPLAN_CORE_ero_crc := 2 2 238 238
FLOORPLAN_PINS_ero_crc := -min_distance 4 -min_distance_in_tracks

# Control's detailed route left one net open where more nets met than tracks at a density of 0.55.
FLOORPLAN_DENSITY_ero_ctl := 0.45
