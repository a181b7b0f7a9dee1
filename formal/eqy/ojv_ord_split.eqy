# The split ord against the unsplit one of commit 8ba3e49, both flattened at
# ojv_ord, at the product parameters. make eqy-splits extracts the gold file.
[gold]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/8ba3e49/rtl/ojv_ord.v
prep -top ojv_ord
flatten
opt_clean -purge

# The ports of the new instances and the parent's wires that only connect
# them are hidden, so each moved register keeps the name it has below its
# new instance
[gate]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_ord.v build/eqy/gold/d95127f/rtl/ojv_ord_range.v build/eqy/gold/d95127f/rtl/ojv_ord_cpl.v
prep -top ojv_ord
setattr -set eqy_port 1 *ojv_ord_range*/x:* *ojv_ord_cpl*/x:*
flatten
rename -hide a:eqy_port
rename -hide w:*_all w:two_pages w:got0 w:got1 w:captured w:checked w:held w:ovl_busy
rename -hide w:status0* w:status1* w:ppn0* w:ppn1* w:limit* w:fault_* w:in_split
# The page status copies in u_cpl would otherwise name the status registers
# and leave them unmatched
rename -hide w:u_cpl.status0* w:u_cpl.status1*
opt_clean -purge

[match ojv_ord]
gate-match u_range.* \1
gate-match u_cpl.* \1

[strategy sat]
use sat
depth 5
