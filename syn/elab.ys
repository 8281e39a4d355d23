read_slang -f rtl/mh.f --top mh_bdm -D SYNTHESIS
hierarchy -check -top mh_bdm
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$sr t:$dlatchsr
stat -top mh_bdm
