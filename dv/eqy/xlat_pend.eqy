# The pending-translation state of the line and check queues moved from
# ojv_xlat into two instances of ojv_xlat_pend. Gold is ojv_xlat.v of commit
# eb64a99 and gate the RTL of commit 219149e, which made the move. make
# eqy-splits extracts both. Both sides read the other files of 219149e, which
# the move left unchanged. The queue payloads are mapped to flops on both
# sides, because the kill reads every entry and the two designs list those
# read ports in a different order, which eqy pairs by position.
[gold]
read_verilog -Ibuild/eqy/gold/219149e/rtl build/eqy/gold/219149e/rtl/ojv_fifo.v build/eqy/gold/219149e/rtl/ojv_ram_1r1w.v build/eqy/gold/219149e/rtl/ojv_xlat_pcache.v build/eqy/gold/219149e/rtl/ojv_xlat_miss.v
read_verilog -Ibuild/eqy/gold/219149e/rtl build/eqy/gold/eb64a99/rtl/ojv_xlat.v
prep -top ojv_xlat
flatten
memory_map c:line_*_mem c:chk_*_mem
opt_clean -purge

[gate]
read_verilog -Ibuild/eqy/gold/219149e/rtl build/eqy/gold/219149e/rtl/ojv_fifo.v build/eqy/gold/219149e/rtl/ojv_ram_1r1w.v build/eqy/gold/219149e/rtl/ojv_xlat_pcache.v build/eqy/gold/219149e/rtl/ojv_xlat_miss.v
read_verilog -Ibuild/eqy/gold/219149e/rtl build/eqy/gold/219149e/rtl/ojv_xlat_pend.v build/eqy/gold/219149e/rtl/ojv_xlat.v
prep -top ojv_xlat
flatten
memory_map c:line_*_mem c:chk_*_mem
opt_clean -purge

# The queue state moved into u_line_pend and u_chk_pend. The pointers are
# named after the parent's wires, which sort first.
[match *]
gate-match /u_(line|chk)_pend\.(count|live|wait|idx|status|ppn)_reg(.*)/ \1_\2_reg\3
gate-match /(line|chk)_(head|tail)/ \1_\2_reg

# The head tag, kind and check entry reach the kill of the head through
# outputs that are cut points of their own. Each partition that reads them
# gets their definition from the payload, so they cannot take values that the
# payload does not hold.
[partition *]
amend chk_rsp_ent
amend abort_tag
amend ld_tag
amend wbe_issue_tag
amend wbe_end_tag
amend head_kind
amend head_is_load

[strategy sat]
use sat
depth 5
