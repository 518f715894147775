rtl/fdl_pkg.sv
rtl/fdl_credit_pkg.sv
fdl_txq_pkg.sv
rtl/common/fdl_rr_arb.sv
rtl/common/fdl_fifo.sv
rtl/common/fdl_ram_1p.sv
rtl/common/fdl_busy_count.sv
rtl/fdl_tx_bank_alloc.sv
rtl/fdl_tx_store.sv
rtl/fdl_tx_input.sv
rtl/fdl_tx_lists.sv
rtl/fdl_tx_pick.sv
rtl/fdl_tx_sched.sv
rtl/fdl_tx_stream.sv
rtl/fdl_tx_queues.sv
