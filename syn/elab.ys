read_slang -f rtl/cz_top.f --top cz_top -DSYNTHESIS
hierarchy -check -top cz_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
stat
