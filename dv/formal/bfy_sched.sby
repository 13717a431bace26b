[tasks]
prg_entry unbounded attempt
vec_rank unbounded proof
tim_bank unbounded proof
progress_bmc bounded
ord_entry_bmc bounded
ledger_bmc bounded
tim_rank unbounded proof
own_enter_bmc bounded
ord_quiet_bmc bounded
ord_hold unbounded proof
vec_bank unbounded proof
own_bank unbounded proof
tim_refresh unbounded proof
own_slot unbounded proof
led_capacity unbounded proof
ord_kind unbounded proof
vec_place unbounded proof
ord_early unbounded proof

[options]
unbounded: mode prove
proof: timeout 1800
attempt: timeout 480
bounded: mode bmc
own_enter_bmc: depth 48
ord_entry_bmc: depth 26
ord_quiet_bmc: depth 36
ledger_bmc: depth 26
progress_bmc: depth 32

[engines]
unbounded: abc scorr; dc2; pdr
bounded: abc bmc3

[script]
unbounded: read_slang -D FORMAL --top bfy_sched_formal bfy_pkg.sv bfy_fifo.sv bfy_bank_timer.sv bfy_cmd_gen.sv bfy_arb_gap_timer.sv bfy_rank_timer.sv bfy_arbiter.sv bfy_refresh.sv bfy_sched.sv bfy_formal_pkg.sv bfy_sched_formal_sva.sv bfy_sched_formal.sv
bounded: read_slang -D FORMAL -G REFRESH_INTERVAL=64 --top bfy_sched_formal bfy_pkg.sv bfy_fifo.sv bfy_bank_timer.sv bfy_cmd_gen.sv bfy_arb_gap_timer.sv bfy_rank_timer.sv bfy_arbiter.sv bfy_refresh.sv bfy_sched.sv bfy_formal_pkg.sv bfy_sched_formal_sva.sv bfy_sched_formal.sv
prep -top bfy_sched_formal
vec_bank: chformal -assert -remove t:$check t:$assert %u n:*.a_vec_bank n:*.a_vec_state %u %d
vec_rank: chformal -assert -remove t:$check t:$assert %u n:*.a_vec_rank %d
vec_place: chformal -assert -remove t:$check t:$assert %u n:*.a_vec_place %d
tim_rank: chformal -assert -assert2assume n:*.a_vec_rank n:*.a_vec_place %u
tim_rank: chformal -assert -remove t:$check t:$assert %u n:*.a_tim_act_rank n:*.a_tim_col_rank %u %d
ord_early: chformal -assert -remove t:$check t:$assert %u n:*.a_ord_early %d
ord_hold: chformal -assert -assert2assume n:*.a_ord_entry n:*.a_ord_quiet %u
ord_hold: chformal -assert -remove t:$check t:$assert %u n:*.a_ord_hold %d
tim_bank: chformal -assert -assert2assume n:*.a_ord_entry n:*.a_ord_hold n:*.a_ord_early n:*.a_ord_quiet %u %u %u
tim_bank: chformal -assert -remove t:$check t:$assert %u n:*.a_tim_act_bank n:*.a_tim_col_bank n:*.a_tim_pre %u %u %d
tim_refresh: chformal -assert -remove t:$check t:$assert %u n:*.a_tim_prea n:*.a_tim_ref n:*.a_tim_window %u %u %d
ord_kind: chformal -assert -remove t:$check t:$assert %u n:*.a_ord_kind %d
own_slot: chformal -assert -remove t:$check t:$assert %u n:*.a_own_one_slot n:*.a_own_from_slot n:*.a_own_single n:*.a_own_withdraw %u %u %u %d
own_bank: chformal -assert -assert2assume n:*.a_own_enter n:*.a_own_from_slot %u
own_bank: chformal -assert -remove t:$check t:$assert %u n:*.a_own_bank %d
led_capacity: chformal -assert -remove t:$check t:$assert %u n:*.a_led_capacity n:*.a_led_staged %u %d
prg_entry: chformal -assert -remove t:$check t:$assert %u n:*.a_prg_entry %d
own_enter_bmc: chformal -assert -remove t:$check t:$assert %u n:*.a_own_enter %d
ord_entry_bmc: chformal -assert -remove t:$check t:$assert %u n:*.a_ord_entry %d
ord_quiet_bmc: chformal -assert -remove t:$check t:$assert %u n:*.a_ord_quiet %d
ledger_bmc: chformal -assert -remove t:$check t:$assert %u n:*.a_led_enter n:*.a_led_column n:*.a_led_row_cmd %u %u %d
progress_bmc: chformal -assert -remove t:$check t:$assert %u n:*.a_prg_fifo n:*.a_prg_enter n:*.a_prg_refresh %u %u %d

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
