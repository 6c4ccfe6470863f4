# ELABORATE
proc
flatten
opt_clean

# REPORT
select -list t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check
stat

# ASSERT
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
