rtl/common/bfy_pkg.sv
rtl/common/bfy_fifo.sv
rtl/common/bfy_ram_1r1w.sv
rtl/common/bfy_sync.sv
rtl/common/bfy_reset_sync.sv
rtl/sched/bfy_bank_timer.sv
rtl/sched/bfy_cmd_gen.sv
rtl/sched/bfy_arb_gap_timer.sv
rtl/sched/bfy_rank_timer.sv
rtl/sched/bfy_arbiter.sv
rtl/sched/bfy_refresh.sv
rtl/sched/bfy_sched.sv
rtl/port/bfy_port_burst_info.sv
rtl/port/bfy_port_beat_walk.sv
rtl/port/bfy_port_rd_front.sv
rtl/port/bfy_port_rd_back.sv
rtl/port/bfy_port_wr_front.sv
rtl/port/bfy_port_wr_resp.sv
rtl/port/bfy_port_stream.sv
rtl/port/bfy_addr_map.sv
rtl/port/bfy_axi_port.sv
rtl/datapath/bfy_wdata_path.sv
rtl/datapath/bfy_rdata_path.sv
rtl/mon/bfy_lat_mon.sv
rtl/regs/bfy_apb_bridge.sv
rtl/regs/bfy_regs.sv
rtl/top/bfy_dmc_top.sv
