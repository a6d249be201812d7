# Structural checks on the elaborated design: no latch, loop or bad net
hierarchy -check -auto-top
proc
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
