# Pass routing and output muxes of ojv_agu moved into ojv_agu_link, against
# the module that held them. Gold is ojv_agu.v of commit 9aca61d and gate the
# RTL of commit b5de7b2, which made the move. make eqy-splits extracts both.
# The other parts of the AGU come from b5de7b2 on both sides and are read as
# black boxes, so each design is ojv_agu's own logic and the instances of its
# parts. eqy compares every input of every part as well as the ports, so a
# part connected to the wrong net fails the proof.
[gold]
read_verilog -Ibuild/eqy/gold/b5de7b2/rtl -lib build/eqy/gold/b5de7b2/rtl/ojv_agu_porta.v build/eqy/gold/b5de7b2/rtl/ojv_agu_contig.v build/eqy/gold/b5de7b2/rtl/ojv_agu_elem.v build/eqy/gold/b5de7b2/rtl/ojv_agu_coal.v build/eqy/gold/b5de7b2/rtl/ojv_agu_lfill.v build/eqy/gold/b5de7b2/rtl/ojv_agu_elem_rest.v
read_verilog -Ibuild/eqy/gold/b5de7b2/rtl build/eqy/gold/9aca61d/rtl/ojv_agu.v
prep -top ojv_agu
opt_clean -purge

# Only u_link is flattened, and aliases are purged so each net keeps one name
[gate]
read_verilog -Ibuild/eqy/gold/b5de7b2/rtl -lib build/eqy/gold/b5de7b2/rtl/ojv_agu_porta.v build/eqy/gold/b5de7b2/rtl/ojv_agu_contig.v build/eqy/gold/b5de7b2/rtl/ojv_agu_elem.v build/eqy/gold/b5de7b2/rtl/ojv_agu_coal.v build/eqy/gold/b5de7b2/rtl/ojv_agu_lfill.v build/eqy/gold/b5de7b2/rtl/ojv_agu_elem_rest.v
read_verilog -Ibuild/eqy/gold/b5de7b2/rtl build/eqy/gold/b5de7b2/rtl/ojv_agu_link.v build/eqy/gold/b5de7b2/rtl/ojv_agu.v
prep -top ojv_agu
flatten
opt_clean -purge

# The check flags and the routing nets moved into u_link with their names
[match ojv_agu]
gate-match u_link.* \1

[strategy sat]
use sat
depth 5
