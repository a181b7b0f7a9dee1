# Named piece fields in the element address pipe against the previous text.
# Gold is the RTL of commit 8ba3e49, which make eqy-splits extracts.
[gold]
read_verilog -Ibuild/eqy/gold/8ba3e49/rtl build/eqy/gold/8ba3e49/rtl/ojv_agu_elem_pipe.v
prep -top ojv_agu_elem_pipe

[gate]
read_verilog -Ibuild/eqy/gold/d95127f/rtl build/eqy/gold/d95127f/rtl/ojv_agu_elem_pipe.v
prep -top ojv_agu_elem_pipe

[strategy sat]
use sat
depth 5
