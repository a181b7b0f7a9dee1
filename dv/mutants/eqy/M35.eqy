# M35: the default of a piece is always overwritten, because the group
# register can only name an existing group
[gold]
read_verilog -Irtl rtl/ojv_wb_list.v
prep -top ojv_wb_list

[gate]
read_verilog -Ibuild/mutants/M35/rtl build/mutants/M35/rtl/ojv_wb_list.v
prep -top ojv_wb_list

# One partition per net, not per bit
[collect *]
join *

[strategy sat]
use sat
depth 5
