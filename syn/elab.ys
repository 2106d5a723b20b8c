# Elaboration checks on a design already read with read_slang

hierarchy -check -auto-top
proc

# Latches. Function temporaries assigned on only some branches come out of
# proc as latches that drive nothing, so unused cells are removed first.
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# Initial values, which the flow drops without a warning
select -assert-none a:init

# Loops, undriven and multiply driven nets
flatten
check -assert
