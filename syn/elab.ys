# Elaboration check of the whole design
read_slang -f rtl/ojv_lsu.f --top ojv_lsu
hierarchy -check -top ojv_lsu
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
