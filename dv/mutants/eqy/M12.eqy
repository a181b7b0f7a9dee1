# M12: the element of an end item is undefined by the unit interface
[gold]
read_verilog -Irtl rtl/ojv_agu_walk.v
prep -top ojv_agu_walk
expose -evert-dff ojv_agu_walk/w:out_elem_reg %ci1 ojv_agu_walk/w:out_kind_reg %ci1
read_verilog -Irtl dv/mutants/eqy/ojv_agu_walk_view.v
prep -top ojv_agu_walk_view
flatten

[gate]
read_verilog -Ibuild/mutants/M12/rtl build/mutants/M12/rtl/ojv_agu_walk.v
prep -top ojv_agu_walk
expose -evert-dff ojv_agu_walk/w:out_elem_reg %ci1 ojv_agu_walk/w:out_kind_reg %ci1
read_verilog -Irtl dv/mutants/eqy/ojv_agu_walk_view.v
prep -top ojv_agu_walk_view
flatten

# The next element differs on end items, so the next element and kind are
# compared only through the view
[match ojv_agu_walk_view]
gold-nomatch elem_next
gold-nomatch u_walk.out_elem_next
gold-nomatch u_walk.lq_elem.d
gold-nomatch u_walk.out_elem_reg.d
gold-nomatch kind_next
gold-nomatch u_walk.out_kind_next
gold-nomatch u_walk.lq_kind.d
gold-nomatch u_walk.out_kind_reg.d

# One partition per net, not per bit
[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
