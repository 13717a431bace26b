rtl/common/bfy_pkg.sv
rtl/common/bfy_fifo.sv
rtl/sched/bfy_bank_timer.sv
rtl/sched/bfy_cmd_gen.sv
rtl/sched/bfy_arb_gap_timer.sv
rtl/sched/bfy_rank_timer.sv
rtl/sched/bfy_arbiter.sv
rtl/sched/bfy_refresh.sv
rtl/sched/bfy_sched.sv
rtl/sva/bfy_fifo_sva.sv
rtl/sva/bfy_bank_timer_sva.sv
rtl/sva/bfy_cmd_gen_sva.sv
rtl/sva/bfy_rank_timer_sva.sv
rtl/sva/bfy_arbiter_sva.sv
rtl/sva/bfy_refresh_sva.sv
rtl/sva/bfy_sched_sva.sv
