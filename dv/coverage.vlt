`verilator_config
// Line and branch coverage on the RTL only, and the top-level cover points
coverage_off -file "dv/*"
coverage_on -file "dv/top/fdl_tb_cover.sv"

// Each range below runs from a `function automatic` or `ifndef SYNTHESIS line to its
// endfunction or `endif, which make coverage checks, so a range that moved fails there.

// Macro shape choice from the parameters, evaluated at elaboration only
coverage_off -file "rtl/common/fdl_ram_1p.sv" -lines 31-84
// CRC matrix and constant from the polynomial, evaluated at elaboration only
coverage_off -file "rtl/fdl_crc64.sv" -lines 26-53

// Assertion bookkeeping, left out of synthesis
// Arms the RAM model's checks two cycles after start
coverage_off -file "rtl/common/fdl_ram_1p.sv" -lines 203-211
// Open lookup ids for the result assertions
coverage_off -file "rtl/fdl_atc.sv" -lines 718-738
// Arrival numbers for the completion order assertion
coverage_off -file "rtl/fdl_atc_inval.sv" -lines 354-385
// Pick fairness counters for an assertion
coverage_off -file "rtl/fdl_cpl_pick.sv" -lines 221-238
// Delayed eligibility bits for the pick assertions
coverage_off -file "rtl/fdl_credit_tx.sv" -lines 504-512
// Reset age counters for the reset bound assertions
coverage_off -file "rtl/fdl_func_manager.sv" -lines 562-582
// Containment mask for an assertion
coverage_off -file "rtl/fdl_err_log.sv" -lines 185-193
// Free bank count for an assertion
coverage_off -file "rtl/fdl_tx_bank_alloc.sv" -lines 317-331
