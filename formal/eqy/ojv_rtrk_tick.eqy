# The read tracker with its tick counter in ojv_wdog_tick against the tracker
# of commit 8ba3e49, at the product parameters. make eqy-splits extracts the
# gold file.
[gold]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_fifo.v build/eqy/gold/d95127f/rtl/ojv_ram_1r1w.v build/eqy/gold/d95127f/rtl/ojv_secded_enc.v build/eqy/gold/d95127f/rtl/ojv_secded_dec.v
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/8ba3e49/rtl/ojv_rtrk.v
prep -top ojv_rtrk
flatten
opt_clean -purge

[gate]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_fifo.v build/eqy/gold/d95127f/rtl/ojv_ram_1r1w.v build/eqy/gold/d95127f/rtl/ojv_secded_enc.v build/eqy/gold/d95127f/rtl/ojv_secded_dec.v
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_wdog_tick.v build/eqy/gold/d95127f/rtl/ojv_rtrk.v
prep -top ojv_rtrk
flatten
opt_clean -purge

# The old counter is 16 bits wide and the new one 14, so eqy cuts neither and
# proves the tick and the low 14 bits by induction. The top two bits of the
# old counter are zero one cycle after any state, because the count only
# rises while it is below a quarter of the 16-bit limit.
[match ojv_rtrk]
gate-match u_tick.count_reg tick_count_reg

[strategy sat]
use sat
depth 5
