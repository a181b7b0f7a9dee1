# M44: the prep bit of a setup entry is read only while the entry is valid,
# and every entry clears it when it takes a pass, so its reset value is lost
[gold]
read_verilog -Irtl rtl/ojv_agu_elem_setup.v
prep -top ojv_agu_elem_setup
expose -evert-dff ojv_agu_elem_setup/w:e_prep_reg %ci1 ojv_agu_elem_setup/w:e_valid_reg %ci1
read_verilog -Irtl dv/mutants/eqy/ojv_agu_elem_setup_view.v
prep -top ojv_agu_elem_setup_view
flatten

[gate]
read_verilog -Ibuild/mutants/M44/rtl build/mutants/M44/rtl/ojv_agu_elem_setup.v
prep -top ojv_agu_elem_setup
expose -evert-dff ojv_agu_elem_setup/w:e_prep_reg %ci1 ojv_agu_elem_setup/w:e_valid_reg %ci1
read_verilog -Irtl dv/mutants/eqy/ojv_agu_elem_setup_view.v
prep -top ojv_agu_elem_setup_view
flatten

# The next prep bits differ in reset, where no entry is valid, so they are
# compared only through the view. The next valid bits are left unmatched as
# well, so the view's partition computes them together with the prep bits.
[match ojv_agu_elem_setup_view]
gold-nomatch prep_d
gold-nomatch u_setup.e_prep_reg.d
gold-nomatch valid_d
gold-nomatch u_setup.e_valid_next
gold-nomatch u_setup.e_valid_reg.d

# One partition per net, not per bit
[collect *]
join *

# The wide entry writes defeat the sat strategy, which is stopped after 30 s
# and the partition handed to abc pdr
[strategy sat]
use sat
depth 5
timeout 30

[strategy pdr]
use sby
engine abc pdr
