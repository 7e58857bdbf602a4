# Structural check of the whole design: no latch, loop, undriven or
# multiply driven net.
read_slang -f rtl/cou_hbmc.f --top cou_hbmc -DSYNTHESIS
hierarchy -check -top cou_hbmc
proc
flatten
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
