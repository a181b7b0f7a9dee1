# The split wb against the unsplit one of commit 8ba3e49, both flattened at
# ojv_wb, at the product parameters. make eqy-splits extracts the gold file.
[gold]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/8ba3e49/rtl/ojv_wb.v build/eqy/gold/d95127f/rtl/ojv_wb_list.v build/eqy/gold/d95127f/rtl/ojv_wb_dbe.v build/eqy/gold/d95127f/rtl/ojv_wb_rest.v
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_fifo.v build/eqy/gold/d95127f/rtl/ojv_secded_enc.v build/eqy/gold/d95127f/rtl/ojv_secded_dec.v
prep -top ojv_wb
flatten
opt_clean -purge

[gate]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_wb.v build/eqy/gold/d95127f/rtl/ojv_wb_place.v build/eqy/gold/d95127f/rtl/ojv_wb_cpl.v build/eqy/gold/d95127f/rtl/ojv_wb_list.v
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_wb_dbe.v build/eqy/gold/d95127f/rtl/ojv_wb_rest.v build/eqy/gold/d95127f/rtl/ojv_fifo.v build/eqy/gold/d95127f/rtl/ojv_secded_enc.v build/eqy/gold/d95127f/rtl/ojv_secded_dec.v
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
