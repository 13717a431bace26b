[tasks]
progress induction chain upper
vec_rank pdr
tim_bank pdr
ledger induction chain
tim_rank pdr
service induction chain upper
vec_bank pdr
own_bank pdr
tim_refresh pdr
led_capacity pdr
own_slot pdr
ord_kind pdr
vec_place pdr
ord_early pdr
prg_entry induction chain upper

[options]
mode prove
service: timeout 240
progress: timeout 600
ledger: timeout 240
vec_rank: timeout 400
tim_bank: timeout 400
tim_rank: timeout 240
vec_bank: timeout 240
own_bank: timeout 240
tim_refresh: timeout 240
led_capacity: timeout 240
own_slot: timeout 240
ord_kind: timeout 240
vec_place: timeout 240
ord_early: timeout 240
prg_entry: timeout 240
ledger: depth 8
progress: depth 16
service: depth 4
prg_entry: depth 4

[engines]
pdr: abc scorr; dc2; pdr
induction: smtbmc yices

[script]
read_slang -D FORMAL --top bfy_sched_formal bfy_pkg.sv bfy_fifo.sv bfy_bank_timer.sv bfy_cmd_gen.sv bfy_arb_gap_timer.sv bfy_rank_timer.sv bfy_arbiter.sv bfy_refresh.sv bfy_sched.sv bfy_formal_pkg.sv bfy_sched_formal_sva.sv bfy_sched_formal.sv
prep -top bfy_sched_formal
vec_bank: chformal -assert -remove t:$check t:$assert %u n:*.a_vec_bank n:*.a_vec_state %u %d
vec_rank: chformal -assert -remove t:$check t:$assert %u n:*.a_vec_rank %d
vec_place: chformal -assert -remove t:$check t:$assert %u n:*.a_vec_place %d
tim_rank: chformal -assert -assert2assume n:*.a_vec_rank n:*.a_vec_place %u
tim_rank: chformal -assert -remove t:$check t:$assert %u n:*.a_tim_act_rank n:*.a_tim_col_rank %u %d
ord_early: chformal -assert -remove t:$check t:$assert %u n:*.a_ord_early %d
tim_bank: chformal -assert -assert2assume n:*.a_ord_entry n:*.a_ord_hold n:*.a_ord_early n:*.a_ord_quiet %u %u %u
tim_bank: chformal -assert -remove t:$check t:$assert %u n:*.a_tim_act_bank n:*.a_tim_col_bank n:*.a_tim_pre %u %u %d
tim_refresh: chformal -assert -remove t:$check t:$assert %u n:*.a_tim_prea n:*.a_tim_ref n:*.a_tim_window %u %u %d
ord_kind: chformal -assert -remove t:$check t:$assert %u n:*.a_ord_kind %d
own_slot: chformal -assert -remove t:$check t:$assert %u n:*.a_own_one_slot n:*.a_own_from_slot n:*.a_own_single n:*.a_own_withdraw %u %u %u %d
own_bank: chformal -assert -assert2assume n:*.a_own_enter n:*.a_own_from_slot %u
own_bank: chformal -assert -remove t:$check t:$assert %u n:*.a_own_bank %d
led_capacity: chformal -assert -remove t:$check t:$assert %u n:*.a_led_capacity %d
chain: chformal -assert -assert2assume n:*.a_vec_rank n:*.a_vec_bank n:*.a_vec_state n:*.a_vec_place n:*.a_own_one_slot n:*.a_own_from_slot n:*.a_own_single n:*.a_own_withdraw n:*.a_led_capacity n:*.a_ord_kind n:*.a_ord_early n:*.a_tim_prea n:*.a_tim_ref n:*.a_tim_window %u %u %u %u %u %u %u %u %u %u %u %u %u
ledger: chformal -assert -remove t:$check t:$assert %u n:*.a_inv_* n:*.a_own_enter n:*.a_ord_entry n:*.a_ord_quiet n:*.a_ord_hold n:*.a_led_enter n:*.a_led_column n:*.a_led_row_cmd %u %u %u %u %u %u %u %d
upper: chformal -assert -assert2assume n:*.a_inv_* n:*.a_own_enter n:*.a_ord_entry n:*.a_ord_quiet n:*.a_ord_hold n:*.a_led_enter n:*.a_led_column n:*.a_led_row_cmd %u %u %u %u %u %u %u
progress: chformal -assert -remove t:$check t:$assert %u n:*.a_prg_fifo n:*.a_prg_enter n:*.a_prg_refresh n:*.a_prg_due %u %u %u %d
service: chformal -assert -assert2assume n:*.a_prg_fifo n:*.a_prg_enter n:*.a_prg_refresh n:*.a_prg_due %u %u %u
service: chformal -assert -remove t:$check t:$assert %u n:*.a_prg_service n:*.a_prg_step %u %d
prg_entry: chformal -assert -assert2assume n:*.a_prg_service
prg_entry: chformal -assert -remove t:$check t:$assert %u n:*.a_prg_entry n:*.a_prg_queue %u %d

[files]
../../rtl/common/bfy_pkg.sv
../../rtl/common/bfy_fifo.sv
../../rtl/sched/bfy_bank_timer.sv
../../rtl/sched/bfy_cmd_gen.sv
../../rtl/sched/bfy_arb_gap_timer.sv
../../rtl/sched/bfy_rank_timer.sv
../../rtl/sched/bfy_arbiter.sv
../../rtl/sched/bfy_refresh.sv
../../rtl/sched/bfy_sched.sv
bfy_formal_pkg.sv
bfy_sched_formal_sva.sv
bfy_sched_formal.sv
