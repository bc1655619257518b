# Elaboration checks shared by make elab
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch
select -assert-none t:$adlatch
select -assert-none t:$dlatchsr
select -assert-none t:$sr
stat
