# The split wb against the unsplit one of commit 8ba3e49, both flattened at
# ojv_wb, at the product parameters. make eqy-splits extracts the gold file.
[gold]
read_verilog -Irtl build/eqy/gold/8ba3e49/rtl/ojv_wb.v rtl/ojv_wb_list.v rtl/ojv_wb_dbe.v rtl/ojv_wb_rest.v
read_verilog -Irtl rtl/ojv_fifo.v rtl/ojv_secded_enc.v rtl/ojv_secded_dec.v
prep -top ojv_wb
flatten
opt_clean -purge

[gate]
read_verilog -Irtl rtl/ojv_wb.v rtl/ojv_wb_place.v rtl/ojv_wb_cpl.v rtl/ojv_wb_list.v
read_verilog -Irtl rtl/ojv_wb_dbe.v rtl/ojv_wb_rest.v rtl/ojv_fifo.v rtl/ojv_secded_enc.v rtl/ojv_secded_dec.v
prep -top ojv_wb
flatten
opt_clean -purge

# The moved nets keep their names below their new instance. Aliases are
# purged first, so each net keeps one name.
[match ojv_wb]
gate-match u_place.* \1
gate-match u_cpl.* \1

[strategy sat]
use sat
depth 5
