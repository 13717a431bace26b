# Scheduler boundary check

# elaborate the scheduler alone
read_slang -f rtl/bfy_dmc.f --top bfy_sched
hierarchy -check -top bfy_sched
proc
flatten
opt_clean

# follow every input forward, stopping at flops
select -set through i:* %co*:-$adff,$dff,$dffe,$adffe,$sdff,$sdffe,$sdffce,$aldff,$aldffe,$dffsr,$dffsre

# fail on an output that an input reaches without a flop
tee -o build/elab/sched_boundary.txt select -list @through o:* %i
select -assert-none @through o:* %i
