# Elaboration check of the whole NoC, at the reset mesh and at the 2 x 2 mesh
read_slang -f rtl/bfy_noc.f --top bfy_noc_top
hierarchy -check -top bfy_noc_top
proc
flatten
opt_clean
tee -o build/elab/noc_latches.txt select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
stat

design -reset
read_slang -f rtl/bfy_noc.f --top bfy_noc_top -G NX_P=2 -G NY_P=2
hierarchy -check -top bfy_noc_top
proc
flatten
opt_clean
tee -o build/elab/noc_latches_2x2.txt select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
stat
