# Elaboration check of the whole design: no latch, no combinational loop,
# no undriven or multiply driven net
read_slang -f rtl/ojv_lsu.f --top ojv_lsu
hierarchy -check -top ojv_lsu
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
scc -select
select -assert-none %
