rtl/common/bfy_pkg.sv
rtl/noc/bfy_noc_pkg.sv
rtl/common/bfy_fifo.sv
rtl/common/bfy_sync.sv
rtl/common/bfy_reset_sync.sv
rtl/regs/bfy_apb_bridge.sv
rtl/noc/bfy_noc_router.sv
rtl/noc/bfy_noc_inject.sv
rtl/noc/bfy_noc_eject.sv
rtl/noc/bfy_noc_req_addr.sv
rtl/noc/bfy_noc_req_wpack.sv
rtl/noc/bfy_noc_req_rret.sv
rtl/noc/bfy_noc_req_bret.sv
rtl/noc/bfy_noc_ni_req.sv
rtl/noc/bfy_noc_mem_rpack.sv
rtl/noc/bfy_noc_mem_conn.sv
rtl/noc/bfy_noc_ni_mem.sv
rtl/noc/bfy_noc_check.sv
rtl/noc/bfy_noc_regs.sv
rtl/noc/bfy_noc_top.sv
