# Setup IDs of the AGU element engine: ojv_agu_elem_setup alone at its
# product size, with passes, kills, grants and the walker free. The plain
# tasks are the unbounded abc pdr proofs that make formal runs, the _bmc tasks
# the same properties bounded, and the setup_reach_* tasks are expected to
# fail where the environment reaches eight takes while one pass stays in the
# walker (1) or in entry 0 (2).

[tasks]
setup_distinct pdr p_distinct
setup_landing pdr p_landing
setup_distinct_bmc bmc p_distinct
setup_landing_bmc bmc p_landing
setup_reach_1 reach p_reach_1
setup_reach_2 reach p_reach_2

[options]
pdr: mode prove
bmc: mode bmc
reach: mode bmc
bmc: depth 40
reach: depth 24
timeout 500

[engines]
pdr: abc pdr
bmc: abc bmc3
reach: abc bmc3

[script]
p_distinct: read_slang -D CHECK_DISTINCT -I . ojv_agu_elem_setup.v ojv_agu_setup_formal.sv --top ojv_agu_setup_formal
p_landing: read_slang -D CHECK_LANDING -I . ojv_agu_elem_setup.v ojv_agu_setup_formal.sv --top ojv_agu_setup_formal
p_reach_1: read_slang -D CHECK_REACH -D REACH_GOAL=1 -I . ojv_agu_elem_setup.v ojv_agu_setup_formal.sv --top ojv_agu_setup_formal
p_reach_2: read_slang -D CHECK_REACH -D REACH_GOAL=2 -I . ojv_agu_elem_setup.v ojv_agu_setup_formal.sv --top ojv_agu_setup_formal
prep -top ojv_agu_setup_formal
flatten
opt -full
wreduce
opt_clean
# Out-of-range selects become free values rather than x, which abc rejects
techmap t:$shiftx
setundef -anyseq
# Entries move to the front through shifters with 32-bit offsets, which map to
# some 300,000 and-gates. The abc pass, whose script sweeps them with SAT, folds
# them down to the record bits that the properties read.
techmap
abc -g simple
opt_clean

# Paths are relative to the project root, where make formal runs sby
[files]
rtl/ojv_defs.vh
rtl/ojv_agu_elem_setup.v
formal/ojv_agu_setup_formal.sv
