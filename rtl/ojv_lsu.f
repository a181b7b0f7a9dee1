+incdir+rtl
rtl/ojv_fifo.v
rtl/ojv_secded_enc.v
rtl/ojv_secded_dec.v
rtl/ojv_ram_1r1w.v
rtl/ojv_cpl_arb.v
rtl/ojv_disp.v
rtl/ojv_ord_range.v
rtl/ojv_ord_cpl.v
rtl/ojv_ord.v
rtl/ojv_agu_porta.v
rtl/ojv_agu_contig_image.v
rtl/ojv_agu_contig.v
rtl/ojv_agu_walk.v
rtl/ojv_agu_elem_setup.v
rtl/ojv_agu_elem_walk.v
rtl/ojv_agu_elem_pipe.v
rtl/ojv_agu_elem.v
rtl/ojv_agu_elem_rest.v
rtl/ojv_agu_coal.v
rtl/ojv_agu_lfill.v
rtl/ojv_agu_link.v
rtl/ojv_agu.v
rtl/ojv_xlat_pcache.v
rtl/ojv_xlat_miss.v
rtl/ojv_xlat_pend.v
rtl/ojv_xlat_plist.v
rtl/ojv_xlat_rel.v
rtl/ojv_xlat_check.v
rtl/ojv_xlat.v
rtl/ojv_wdog_tick.v
rtl/ojv_rtrk.v
rtl/ojv_wb_list.v
rtl/ojv_wb_dbe.v
rtl/ojv_wb_rest.v
rtl/ojv_wb_place.v
rtl/ojv_wb_cpl.v
rtl/ojv_wb.v
rtl/ojv_st_cap_data.v
rtl/ojv_st_cap_img.v
rtl/ojv_st_cap.v
rtl/ojv_st_asm.v
rtl/ojv_st_wtrk.v
rtl/ojv_st.v
rtl/ojv_regs.v
rtl/ojv_lsu.v
