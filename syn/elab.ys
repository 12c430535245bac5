# Elaboration checks, run after read_slang and hierarchy
proc
flatten
opt_clean

# Latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Loops, undriven and multiply driven nets
check -assert
