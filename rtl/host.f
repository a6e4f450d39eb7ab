// Host merge reducer sources (cnmp_host_top), after rtl/common.f and rtl/ram_model.f
rtl/host/cnmp_host_mg_pkg.sv
rtl/host/cnmp_host_mg_in.sv
rtl/host/cnmp_host_mg_slot.sv
rtl/host/cnmp_host_mg_slot_group.sv
rtl/host/cnmp_host_mg_slots.sv
rtl/host/cnmp_host_mg_add.sv
rtl/host/cnmp_host_mg_writer.sv
rtl/host/cnmp_host_mg_trace.sv
rtl/host/cnmp_host_mg_det.sv
rtl/host/cnmp_host_mg_abort.sv
rtl/host/cnmp_host_mg_cpl.sv
rtl/host/cnmp_host_merge.sv
rtl/host/cnmp_host_sp_pkg.sv
rtl/host/cnmp_host_sp_queue.sv
rtl/host/cnmp_host_sp_slots.sv
rtl/host/cnmp_host_sp_sel.sv
rtl/host/cnmp_host_sp_map.sv
rtl/host/cnmp_host_sp_lanes.sv
rtl/host/cnmp_host_sp_marks.sv
rtl/host/cnmp_host_sp_desc.sv
rtl/host/cnmp_host_sp_pack.sv
rtl/host/cnmp_host_splitter.sv
rtl/host/cnmp_host_cp_pkg.sv
rtl/host/cnmp_host_cp_pack.sv
rtl/host/cnmp_host_cp_slots.sv
rtl/host/cnmp_host_cp_poll.sv
rtl/host/cnmp_host_cp_read.sv
rtl/host/cnmp_host_cp_queue.sv
rtl/host/cnmp_host_cp_issue.sv
rtl/host/cnmp_host_cp_report.sv
rtl/host/cnmp_host_chan_port.sv
rtl/host/cnmp_host_top.sv
rtl/host/cnmp_host_regs_pkg.sv
rtl/host/cnmp_host_regs_db.sv
rtl/host/cnmp_host_regs_log.sv
rtl/host/cnmp_host_regs.sv
rtl/host/cnmp_host_df_pkg.sv
rtl/host/cnmp_host_df_rings.sv
rtl/host/cnmp_host_df_axi.sv
rtl/host/cnmp_host_df_pf.sv
rtl/host/cnmp_host_df_items.sv
rtl/host/cnmp_host_desc_fetch.sv
