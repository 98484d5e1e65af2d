hierarchy -check -top hk_rsp
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr
