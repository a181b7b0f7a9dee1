# M42: the entry number of the done port is read only while st_done_valid is
# high, and the default of done_pick reaches it only while it is low
[gold]
read_verilog -Irtl rtl/ojv_st_wtrk.v rtl/ojv_wdog_tick.v
prep -top ojv_st_wtrk
expose -evert-dff ojv_st_wtrk/w:done_ent_reg %ci1 ojv_st_wtrk/w:done_valid_reg %ci1
read_verilog -Irtl dv/mutants/eqy/ojv_st_wtrk_view.v
prep -top ojv_st_wtrk_view
flatten

[gate]
read_verilog -Ibuild/mutants/M42/rtl build/mutants/M42/rtl/ojv_st_wtrk.v build/mutants/M42/rtl/ojv_wdog_tick.v
prep -top ojv_st_wtrk
expose -evert-dff ojv_st_wtrk/w:done_ent_reg %ci1 ojv_st_wtrk/w:done_valid_reg %ci1
read_verilog -Irtl dv/mutants/eqy/ojv_st_wtrk_view.v
prep -top ojv_st_wtrk_view
flatten

# The pick and the next entry number differ while no store is done, so they
# are compared only through the view. The done bit is left unmatched as well,
# so every partition that reads the pick also computes whether it is valid.
[match ojv_st_wtrk_view]
gold-nomatch done_ent_d
gold-nomatch u_wtrk.done_pick
gold-nomatch u_wtrk.done_ent_next
gold-nomatch u_wtrk.done_ent_reg.d
gold-nomatch u_wtrk.st_done_ent.d
gold-nomatch done_valid_d
gold-nomatch u_wtrk.done_pick_valid
gold-nomatch u_wtrk.done_valid_next
gold-nomatch u_wtrk.done_valid_reg.d
gold-nomatch u_wtrk.st_done_valid.d

# One partition per net, not per bit
[collect *]
join *

# The wide entry writes defeat the sat strategy, which is stopped after 30 s
# and the partition handed to abc pdr
[strategy sat]
use sat
depth 5
timeout 30

[strategy pdr]
use sby
engine abc pdr
