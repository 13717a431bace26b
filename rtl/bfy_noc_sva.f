rtl/sva/bfy_fifo_sva.sv
rtl/sva/bfy_sync_sva.sv
rtl/sva/bfy_reset_sync_sva.sv
rtl/sva/bfy_apb_bridge_sva.sv
rtl/noc/sva/bfy_noc_router_sva.sv
rtl/noc/sva/bfy_noc_inject_sva.sv
rtl/noc/sva/bfy_noc_eject_sva.sv
rtl/noc/sva/bfy_noc_req_addr_sva.sv
rtl/noc/sva/bfy_noc_req_wpack_sva.sv
rtl/noc/sva/bfy_noc_req_rret_sva.sv
rtl/noc/sva/bfy_noc_req_bret_sva.sv
rtl/noc/sva/bfy_noc_ni_req_sva.sv
rtl/noc/sva/bfy_noc_mem_rpack_sva.sv
rtl/noc/sva/bfy_noc_mem_conn_sva.sv
rtl/noc/sva/bfy_noc_ni_mem_sva.sv
rtl/noc/sva/bfy_noc_check_sva.sv
rtl/noc/sva/bfy_noc_regs_sva.sv
rtl/noc/sva/bfy_noc_top_sva.sv
