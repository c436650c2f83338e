+incdir+rtl
rtl/gdr_pkg.sv
rtl/gdr_bg_pkg.sv
rtl/gdr_ldpc_pkg.sv
rtl/gdr_pool_pkg.sv
rtl/gdr_rr_pkg.sv
rtl/gdr_sched_pkg.sv
rtl/gdr_axi_rd.sv
rtl/gdr_axi_wr.sv
rtl/gdr_axil_slave.sv
rtl/gdr_bg_rom.sv
rtl/gdr_circ_shifter.sv
rtl/gdr_core.sv
rtl/gdr_crc.sv
rtl/gdr_fifo.sv
rtl/gdr_harq_ahead.sv
rtl/gdr_harq_ahead_buf.sv
rtl/gdr_harq_ahead_pick.sv
rtl/gdr_harq_ahead_order.sv
rtl/gdr_harq_alloc.sv
rtl/gdr_harq_chain.sv
rtl/gdr_harq_cols.sv
rtl/gdr_harq_axi.sv
rtl/gdr_harq_inflight.sv
rtl/gdr_harq_mgr.sv
rtl/gdr_harq_prefetch.sv
rtl/gdr_harq_proc.sv
rtl/gdr_harq_wb.sv
rtl/gdr_irq_coalesce.sv
rtl/gdr_job_parser.sv
rtl/gdr_job_parser_back.sv
rtl/gdr_job_parser_front.sv
rtl/gdr_ldpc_core.sv
rtl/gdr_ldpc_fetch.sv
rtl/gdr_ldpc_lane_array.sv
rtl/gdr_ldpc_readout.sv
rtl/gdr_ldpc_sched.sv
rtl/gdr_llr_fetch.sv
rtl/gdr_llr_pool.sv
rtl/gdr_out_cpl.sv
rtl/gdr_out_deseg.sv
rtl/gdr_out_deseg_beat.sv
rtl/gdr_out_deseg_carry.sv
rtl/gdr_out_deseg_crc.sv
rtl/gdr_out_deseg_ctrl.sv
rtl/gdr_out_gather.sv
rtl/gdr_out_order.sv
rtl/gdr_out_packer.sv
rtl/gdr_out_slots.sv
rtl/gdr_pool_alloc.sv
rtl/gdr_pool_pack.sv
rtl/gdr_pool_release.sv
rtl/gdr_pool_share.sv
rtl/gdr_pool_store.sv
rtl/gdr_queue_fetch.sv
rtl/gdr_queue_mgr.sv
rtl/gdr_queue_ring.sv
rtl/gdr_ram_1p.sv
rtl/gdr_ram_1r1w.sv
rtl/gdr_rate_recovery.sv
rtl/gdr_regs.sv
rtl/gdr_rr_combine.sv
rtl/gdr_rr_deinterleave.sv
rtl/gdr_rr_divider.sv
rtl/gdr_rr_gearbox.sv
rtl/gdr_rr_harq_buf.sv
rtl/gdr_rr_position.sv
rtl/gdr_rr_setup.sv
rtl/gdr_rr_stage.sv
rtl/gdr_rr_stage_bank.sv
rtl/gdr_rr_stage_read.sv
rtl/gdr_rr_writeback.sv
rtl/gdr_rst_sync.sv
rtl/gdr_sched.sv
rtl/gdr_sched_admit.sv
rtl/gdr_sched_dwrr_queue.sv
rtl/gdr_sched_dwrr_pick.sv
rtl/gdr_sched_dwrr.sv
rtl/gdr_sched_fetch.sv
rtl/gdr_top_la.sv
