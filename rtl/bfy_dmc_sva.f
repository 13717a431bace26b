rtl/sva/bfy_addr_map_sva.sv
rtl/sva/bfy_apb_bridge_sva.sv
rtl/sva/bfy_arbiter_sva.sv
rtl/sva/bfy_axi_port_sva.sv
rtl/sva/bfy_bank_timer_sva.sv
rtl/sva/bfy_cmd_gen_sva.sv
rtl/sva/bfy_column_spacing_sva.sv
rtl/sva/bfy_fifo_sva.sv
rtl/sva/bfy_lat_mon_sva.sv
rtl/sva/bfy_port_rd_back_sva.sv
rtl/sva/bfy_port_stream_sva.sv
rtl/sva/bfy_port_wr_front_sva.sv
rtl/sva/bfy_ram_1r1w_sva.sv
rtl/sva/bfy_rank_timer_sva.sv
rtl/sva/bfy_rdata_path_sva.sv
rtl/sva/bfy_refresh_sva.sv
rtl/sva/bfy_regs_sva.sv
rtl/sva/bfy_reset_sync_sva.sv
rtl/sva/bfy_sched_sva.sv
rtl/sva/bfy_sync_sva.sv
rtl/sva/bfy_wdata_path_sva.sv
rtl/sva/bfy_dmc_cover.sv
