# Contiguous engine split into ojv_agu_contig and ojv_agu_contig_image, against
# the unsplit module. Both sides are flattened at the ojv_agu_contig boundary.
# Gold is the RTL of commit 8ba3e49, which make eqy-splits extracts.
[gold]
read_verilog -Ibuild/eqy/gold/8ba3e49/rtl build/eqy/gold/8ba3e49/rtl/ojv_agu_walk.v build/eqy/gold/8ba3e49/rtl/ojv_agu_contig.v
prep -top ojv_agu_contig
flatten
opt_clean -purge

# Aliases are purged on both sides. Otherwise a net and its alias (s6_elem and
# the walker's ready_elem, the take and load strobes) were driven in opposite
# directions in the two designs, and each of the two partitions saw the other
# as a free input. The ports of u_image are hidden first, so each register
# keeps its own name.
[gate]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_agu_walk.v build/eqy/gold/d95127f/rtl/ojv_agu_contig_image.v build/eqy/gold/d95127f/rtl/ojv_agu_contig.v
prep -top ojv_agu_contig
setattr -set eqy_port 1 *ojv_agu_contig_image*/x:*
flatten
rename -hide a:eqy_port
opt_clean -purge

# The stage registers and the images of stages 3 to 6 moved into u_image with
# their names. Loop temporaries (s3_mbit, s6_offset) are left out because
# their names stand for the last iteration only. Matching the images keeps the
# byte-wise stage 3 logic in one small partition per byte.
[match *]
gate-match /u_image\.(s[3-6]_\w+_(reg|next)|s[3-6]_killed|free[3-6]|s3_act|s3_fill|s3_fill_pend|s4_line|s5_lines|s5_first|img_good)/ \1

[strategy sat]
use sat
depth 5
