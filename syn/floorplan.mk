# Floorplans of the units laid out alone. A unit whose ports need more edge than its cells give
# (about 0.1 um a pin) gets a fixed die, the others a core sized by utilization.
FLOORPLAN_DIE_ero_axi_rd_mux := 0 0 20 20
FLOORPLAN_CORE_ero_axi_rd_mux := 2 2 18 18
FLOORPLAN_DIE_ero_ntc_merge := 0 0 20 20
FLOORPLAN_CORE_ero_ntc_merge := 2 2 18 18
FLOORPLAN_DIE_ero_cap_arb := 0 0 40 40
FLOORPLAN_CORE_ero_cap_arb := 2 2 38 38
FLOORPLAN_DIE_ero_crc := 0 0 160 160
FLOORPLAN_CORE_ero_crc := 2 2 158 158
