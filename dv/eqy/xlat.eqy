# Translation unit split into ojv_xlat, ojv_xlat_rel and ojv_xlat_check, against
# the unsplit module. Both sides are flattened at the ojv_xlat boundary. Gold is
# ojv_xlat.v of commit 8ba3e49, which make eqy-splits extracts. The submodules
# come from the gate commit on both sides, because ojv_xlat_miss changed its
# TLB credit after 8ba3e49.
[gold]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_fifo.v build/eqy/gold/d95127f/rtl/ojv_ram_1r1w.v build/eqy/gold/d95127f/rtl/ojv_xlat_pcache.v build/eqy/gold/d95127f/rtl/ojv_xlat_miss.v build/eqy/gold/d95127f/rtl/ojv_xlat_pend.v build/eqy/gold/d95127f/rtl/ojv_xlat_plist.v
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/8ba3e49/rtl/ojv_xlat.v
prep -top ojv_xlat
flatten
opt_clean -purge

# Aliases are purged on both sides, so u_check's read of the check queue and
# the port chk_rsp_ent are one net with one match
[gate]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_fifo.v build/eqy/gold/d95127f/rtl/ojv_ram_1r1w.v build/eqy/gold/d95127f/rtl/ojv_xlat_pcache.v build/eqy/gold/d95127f/rtl/ojv_xlat_miss.v build/eqy/gold/d95127f/rtl/ojv_xlat_pend.v build/eqy/gold/d95127f/rtl/ojv_xlat_plist.v
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_xlat_rel.v build/eqy/gold/d95127f/rtl/ojv_xlat_check.v build/eqy/gold/d95127f/rtl/ojv_xlat.v
prep -top ojv_xlat
flatten
opt_clean -purge

# Registers and internal nets moved into u_rel and u_check with their names.
# The check input register is named after the wires that carry it to the
# lookup, and the fault bit after the port that reports it.
[match *]
gate-match /u_rel\.(in_line_\w+|line_(kill|pop|head|tail|\w+_mem)|head_(kind|last|tag|is_load|check|vpn|store_cause|live|drop|ready|fault|cause|line_full|line)|fault_(valid|tag|elem|cause)_(reg|next)|cp_\w+|ld_offer|sl_offer|sl_empty|abort_pulse|end_(pulse|err|elem|cause)|pchk_(pulse|err)|u_line_pend\.\S+)/ \1
gate-match /u_check\.(in_chk_\w+|chk_(pop|kill|head|tail|ent_mem|page_mem)|accept_chk|u_chk_pend\.\S+)/ \1
gate-match chk_valid in_chk_valid_reg
gate-match chk_vpn in_chk_vpn_reg
gate-match chk_store in_chk_store_reg
gate-match fault_valid fault_valid_reg

[strategy sat]
use sat
depth 5
