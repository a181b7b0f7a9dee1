dv/chk/ojv_disp_chk.sv
dv/chk/ojv_ord_chk.sv
dv/chk/ojv_agu_chk.sv
dv/chk/ojv_agu_coal_chk.sv
dv/chk/ojv_agu_lfill_chk.sv
dv/chk/ojv_xlat_chk.sv
dv/chk/ojv_rtrk_chk.sv
dv/chk/ojv_wb_chk.sv
dv/chk/ojv_st_chk.sv
dv/chk/ojv_sl_gen_chk.sv
dv/chk/ojv_regs_chk.sv
dv/chk/ojv_lsu_chk.sv
formal/ojv_formal_sva.sv
