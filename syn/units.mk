# Sources of each unit that is synthesized on its own

SYN_BASE_SOURCES := +incdir+rtl/common rtl/fdl_pkg.sv $(sort $(wildcard rtl/common/*.sv))

SYN_UNIT_SOURCES_fdl_crc64 := rtl/fdl_crc64.sv
SYN_UNIT_SOURCES_fdl_flit_packer := rtl/fdl_flit_packer.sv
SYN_UNIT_SOURCES_fdl_flit_framer := rtl/fdl_crc64.sv rtl/fdl_flit_framer.sv
SYN_UNIT_SOURCES_fdl_replay_buffer := rtl/fdl_replay_buffer.sv
SYN_UNIT_SOURCES_fdl_tx_bank_alloc := rtl/fdl_tx_bank_alloc.sv
SYN_UNIT_SOURCES_fdl_tx_store := rtl/fdl_tx_bank_alloc.sv rtl/fdl_tx_store.sv
SYN_UNIT_SOURCES_fdl_tx_stream := rtl/fdl_txq_pkg.sv rtl/fdl_tx_stream.sv
SYN_UNIT_SOURCES_fdl_tx_input := rtl/fdl_txq_pkg.sv rtl/fdl_tx_input.sv
SYN_UNIT_SOURCES_fdl_tx_lists := rtl/fdl_txq_pkg.sv rtl/fdl_tx_lists.sv
SYN_UNIT_SOURCES_fdl_tx_pick := rtl/fdl_credit_pkg.sv rtl/fdl_txq_pkg.sv rtl/fdl_tx_pick.sv
SYN_UNIT_SOURCES_fdl_tx_sched := rtl/fdl_credit_pkg.sv rtl/fdl_txq_pkg.sv rtl/fdl_tx_lists.sv \
  rtl/fdl_tx_pick.sv rtl/fdl_tx_sched.sv
SYN_UNIT_SOURCES_fdl_tx_queues := rtl/fdl_credit_pkg.sv rtl/fdl_txq_pkg.sv \
  rtl/fdl_tx_bank_alloc.sv rtl/fdl_tx_store.sv rtl/fdl_tx_stream.sv rtl/fdl_tx_lists.sv \
  rtl/fdl_tx_pick.sv rtl/fdl_tx_sched.sv rtl/fdl_tx_input.sv rtl/fdl_tx_queues.sv
SYN_UNIT_SOURCES_fdl_credit_manager := rtl/fdl_credit_pkg.sv rtl/fdl_credit_rx.sv \
  rtl/fdl_credit_tx.sv rtl/fdl_credit_manager.sv
SYN_UNIT_SOURCES_fdl_rx_flit_checker := rtl/fdl_crc64.sv rtl/fdl_rx_hold_buffer.sv \
  rtl/fdl_rx_flit_checker.sv
SYN_UNIT_SOURCES_fdl_tlp_unpacker := rtl/fdl_unpacker_pkg.sv rtl/fdl_tlp_hdr_decode.sv \
  rtl/fdl_tlp_flit_decode.sv rtl/fdl_tlp_start_find.sv rtl/fdl_tlp_plan.sv \
  rtl/fdl_tlp_extract.sv rtl/fdl_tlp_unpacker.sv
SYN_UNIT_SOURCES_fdl_rx_buffer := rtl/fdl_rx_pkg.sv rtl/fdl_rx_free_list.sv \
  rtl/fdl_rx_input.sv rtl/fdl_rx_alloc.sv rtl/fdl_rx_queues.sv rtl/fdl_rx_hdr_store.sv \
  rtl/fdl_rx_line_store.sv rtl/fdl_rx_stale.sv rtl/fdl_rx_shares.sv rtl/fdl_rx_held.sv \
  rtl/fdl_rx_retire.sv rtl/fdl_rx_engine.sv \
  rtl/fdl_rx_dispatch.sv rtl/fdl_rx_buffer.sv
SYN_UNIT_SOURCES_fdl_axi_mgr := rtl/fdl_rx_pkg.sv rtl/fdl_rx_free_list.sv \
  rtl/fdl_axi_mgr_rd.sv rtl/fdl_axi_mgr_wr.sv rtl/fdl_axi_mgr.sv
SYN_UNIT_SOURCES_fdl_cpl_tracker := rtl/fdl_dma_pkg.sv rtl/fdl_cpl_buffer.sv \
  rtl/fdl_cpl_reader.sv rtl/fdl_cpl_sweep.sv rtl/fdl_cpl_ticket_queue.sv rtl/fdl_cpl_intake.sv \
  rtl/fdl_cpl_pick.sv rtl/fdl_cpl_tracker.sv
SYN_UNIT_SOURCES_fdl_dma_bridge := rtl/fdl_dma_pkg.sv rtl/fdl_dma_lookup_queue.sv \
  rtl/fdl_dma_read_split.sv rtl/fdl_dma_read_table.sv rtl/fdl_dma_read_send.sv \
  rtl/fdl_dma_read.sv rtl/fdl_dma_write_lookups.sv rtl/fdl_dma_write_retire.sv \
  rtl/fdl_dma_write_pick.sv rtl/fdl_dma_write_table.sv \
  rtl/fdl_dma_park_lines.sv rtl/fdl_dma_park.sv rtl/fdl_dma_write.sv rtl/fdl_dma_bridge.sv
SYN_UNIT_SOURCES_fdl_dma_read := rtl/fdl_dma_pkg.sv rtl/fdl_dma_read_split.sv \
  rtl/fdl_dma_read_table.sv rtl/fdl_dma_read_send.sv rtl/fdl_dma_read.sv
SYN_UNIT_SOURCES_fdl_func_manager := rtl/fdl_func_manager.sv
SYN_UNIT_SOURCES_fdl_err_unit := rtl/fdl_apb_bridge.sv rtl/fdl_err_log.sv rtl/fdl_reg_file.sv \
  rtl/fdl_err_unit.sv
SYN_UNIT_SOURCES_fdl_msg_port := rtl/fdl_msg_port.sv
SYN_UNIT_SOURCES_fdl_link_ctrl := rtl/fdl_link_ctrl.sv
SYN_UNIT_SOURCES_fdl_atc := rtl/fdl_atc_pkg.sv rtl/fdl_atc_tags.sv rtl/fdl_atc_slots.sv \
  rtl/fdl_atc_waiters.sv rtl/fdl_atc_inval.sv rtl/fdl_atc_errors.sv \
  rtl/fdl_atc_result.sv rtl/fdl_atc.sv

SYN_UNITS := fdl_crc64 fdl_flit_packer fdl_flit_framer fdl_replay_buffer fdl_tx_bank_alloc \
  fdl_tx_store fdl_tx_stream fdl_tx_lists fdl_tx_pick fdl_tx_sched fdl_tx_input \
  fdl_tx_queues fdl_credit_manager fdl_rx_flit_checker fdl_tlp_unpacker fdl_rx_buffer \
  fdl_axi_mgr fdl_cpl_tracker fdl_dma_read fdl_dma_bridge fdl_func_manager fdl_err_unit fdl_msg_port \
  fdl_link_ctrl fdl_atc

# The whole block comes from its own file list
SYN_TOP := fdl_top
SYN_TOP_FILE_LIST := rtl/fdl_top.f
