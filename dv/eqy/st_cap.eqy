# Store capture split into ojv_st_cap, ojv_st_cap_data and ojv_st_cap_img,
# against the unsplit module. Both sides are flattened at the ojv_st_cap
# boundary. Gold is the RTL of commit 8ba3e49, which make eqy-splits extracts.
[gold]
read_verilog -Ibuild/eqy/gold/8ba3e49/rtl build/eqy/gold/8ba3e49/rtl/ojv_st_cap.v
prep -top ojv_st_cap
flatten

[gate]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_st_cap_data.v build/eqy/gold/d95127f/rtl/ojv_st_cap_img.v build/eqy/gold/d95127f/rtl/ojv_st_cap.v
prep -top ojv_st_cap
flatten

# Registers and helpers moved into u_data and u_img with their names. Loop
# temporaries are left out because their names stand for the last iteration.
# The loop index i is not compared either. No logic reads it, and its value
# after the last loop differs because the loops now sit in three modules.
[match *]
gold-nomatch i
gate-match /u_data\.((vd|contig|data_left|data_idx|data_done|resv_slots|own_slots|slot_map|free_slots|slot_cnt|pb_\w+)_(reg|next)|data_claim|early_free)/ \1
gate-match /u_img\.((vmask|vs2|masked|vstart|evl|split|img_left|img_idx|img_done|scan_done|lo_valid|lo|hi_valid|hi|resv_imgs|own_imgs|img_map|free_imgs|img_cnt|pa_(valid|vreg|ent|img|last|mask)|pq_\w+|sa_\w+|sb_\w+)_(reg|next)|img_claim|pa_take|pa_load|pq_pop_live|pq_head_ent|therm_\w+|img_src|cur_idx|cur_left)/ \1

[strategy sat]
use sat
depth 5
