// Host bound checkers and bind files, after rtl/chk.f
rtl/host/chk/cnmp_host_splitter_chk.sv
rtl/host/chk/cnmp_host_sp_bind.sv
rtl/host/chk/cnmp_host_chan_port_chk.sv
rtl/host/chk/cnmp_host_cp_bind.sv
rtl/host/chk/cnmp_host_merge_chk.sv
rtl/host/chk/cnmp_host_mg_det_chk.sv
rtl/host/chk/cnmp_host_mg_cpl_chk.sv
rtl/host/chk/cnmp_host_mg_add_chk.sv
rtl/host/chk/cnmp_host_mg_in_chk.sv
rtl/host/chk/cnmp_host_mg_bind.sv
rtl/host/chk/cnmp_host_desc_fetch_chk.sv
rtl/host/chk/cnmp_host_df_rings_chk.sv
rtl/host/chk/cnmp_host_regs_chk.sv
rtl/host/chk/cnmp_host_df_bind.sv
rtl/host/chk/cnmp_host_mg_slots_formal_chk.sv
rtl/host/chk/cnmp_host_cp_poll_formal_chk.sv
rtl/host/chk/cnmp_host_formal_bind.sv
rtl/host/chk/cnmp_host_cover.sv
rtl/host/chk/cnmp_host_cover_bind.sv
