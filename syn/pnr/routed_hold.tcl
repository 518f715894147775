# Hold repair on the extracted wires after detailed routing

# Extracted parasitics
set spef_file $::env(RESULTS_DIR)/5_2_route_hold.spef
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $spef_file
read_spef $spef_file

# Repair and incremental route. The session of the global router records the
# nets that the new buffers and the legalizer touch, so only these are routed again.
set_dont_use $::env(DONT_USE_CELLS)
global_route -start_incremental
repair_timing -hold -hold_margin $::env(FDL_ROUTED_HOLD_MARGIN) -verbose
detailed_placement
check_placement -verbose
global_route -end_incremental
detailed_route -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt -verbose 1

file delete $spef_file
