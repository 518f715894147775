+incdir+rtl/common
rtl/fdl_pkg.sv
rtl/fdl_atc_pkg.sv
rtl/fdl_credit_pkg.sv
rtl/fdl_dma_pkg.sv
rtl/fdl_rx_pkg.sv
rtl/fdl_txq_pkg.sv
rtl/fdl_unpacker_pkg.sv
rtl/common/fdl_busy_count.sv
rtl/common/fdl_fifo.sv
rtl/common/fdl_ram_1p.sv
rtl/common/fdl_ram_1r1w.sv
rtl/common/fdl_rr_arb.sv
rtl/common/fdl_sync.sv
rtl/fdl_apb_bridge.sv
rtl/fdl_atc_tags.sv
rtl/fdl_atc_slots.sv
rtl/fdl_atc_waiters.sv
rtl/fdl_atc_inval.sv
rtl/fdl_atc_errors.sv
rtl/fdl_atc_result.sv
rtl/fdl_atc.sv
rtl/fdl_axi_mgr.sv
rtl/fdl_axi_mgr_rd.sv
rtl/fdl_axi_mgr_wr.sv
rtl/fdl_cpl_buffer.sv
rtl/fdl_cpl_reader.sv
rtl/fdl_cpl_sweep.sv
rtl/fdl_cpl_ticket_queue.sv
rtl/fdl_cpl_intake.sv
rtl/fdl_cpl_pick.sv
rtl/fdl_cpl_tracker.sv
rtl/fdl_crc64.sv
rtl/fdl_credit_manager.sv
rtl/fdl_credit_rx.sv
rtl/fdl_credit_tx.sv
rtl/fdl_dma_bridge.sv
rtl/fdl_dma_read.sv
rtl/fdl_dma_lookup_queue.sv
rtl/fdl_dma_read_split.sv
rtl/fdl_dma_read_table.sv
rtl/fdl_dma_read_send.sv
rtl/fdl_dma_write_lookups.sv
rtl/fdl_dma_write_retire.sv
rtl/fdl_dma_write_pick.sv
rtl/fdl_dma_write_table.sv
rtl/fdl_dma_park_lines.sv
rtl/fdl_dma_park.sv
rtl/fdl_dma_write.sv
rtl/fdl_err_log.sv
rtl/fdl_err_unit.sv
rtl/fdl_flit_framer.sv
rtl/fdl_flit_packer.sv
rtl/fdl_func_manager.sv
rtl/fdl_link_ctrl.sv
rtl/fdl_msg_port.sv
rtl/fdl_reg_file.sv
rtl/fdl_replay_buffer.sv
rtl/fdl_rx_input.sv
rtl/fdl_rx_alloc.sv
rtl/fdl_rx_queues.sv
rtl/fdl_rx_hdr_store.sv
rtl/fdl_rx_line_store.sv
rtl/fdl_rx_stale.sv
rtl/fdl_rx_shares.sv
rtl/fdl_rx_held.sv
rtl/fdl_rx_buffer.sv
rtl/fdl_rx_dispatch.sv
rtl/fdl_rx_engine.sv
rtl/fdl_rx_flit_checker.sv
rtl/fdl_rx_free_list.sv
rtl/fdl_rx_hold_buffer.sv
rtl/fdl_rx_retire.sv
rtl/fdl_tlp_flit_decode.sv
rtl/fdl_tlp_start_find.sv
rtl/fdl_tlp_hdr_decode.sv
rtl/fdl_tlp_plan.sv
rtl/fdl_tlp_extract.sv
rtl/fdl_tlp_unpacker.sv
rtl/fdl_tx_bank_alloc.sv
rtl/fdl_tx_input.sv
rtl/fdl_tx_queues.sv
rtl/fdl_tx_lists.sv
rtl/fdl_tx_pick.sv
rtl/fdl_tx_sched.sv
rtl/fdl_tx_store.sv
rtl/fdl_tx_stream.sv
rtl/fdl_top.sv
