# Structural checks after elaboration of one build
hierarchy -check
proc
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr
