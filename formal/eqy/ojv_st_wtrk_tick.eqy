# The write tracker with its tick counter in ojv_wdog_tick against the
# tracker of commit 8ba3e49, at the product parameters. make eqy-splits
# extracts the gold file.
[gold]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/8ba3e49/rtl/ojv_st_wtrk.v
prep -top ojv_st_wtrk
flatten
opt_clean -purge

[gate]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_st_wtrk.v build/eqy/gold/d95127f/rtl/ojv_wdog_tick.v
prep -top ojv_st_wtrk
flatten
opt_clean -purge

[match ojv_st_wtrk]
gate-match u_tick.count_reg tick_count_reg
gate-match u_tick.count_next tick_count_next

[strategy sat]
use sat
depth 5
