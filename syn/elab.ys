# Elaboration check of the whole design
read_slang -f rtl/bfy_dmc.f --top bfy_dmc_top
hierarchy -check -top bfy_dmc_top
proc
flatten
opt_clean
tee -o build/elab/latches.txt select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
stat
