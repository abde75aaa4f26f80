read_slang -f rtl/cz_top.f --top cz_top -DSYNTHESIS
hierarchy -check -top cz_top
proc
flatten
opt_clean
check -assert
# The latch of the clock-gate model is intended, every other latch is not.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u a:src=*cz_clock_gate.sv* %d
stat
