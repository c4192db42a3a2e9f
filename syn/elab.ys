# runs after read_slang and hierarchy -check

proc

# no latch is intended anywhere in the design
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# undriven and multiply driven nets, combinational loops
flatten
opt_clean
check -assert
