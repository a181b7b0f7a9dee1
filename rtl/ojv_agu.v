// Address generation unit
//
// We take the passes that ord names and turn them into the line stream for
// xlat and the agnostic fills for wb. Unit-stride, whole-register and mask ops
// go to the contiguous engine, list ops (strided, indexed, segment) to the
// element engine and its coalescer. A pass is not taken while the other engine
// still holds an earlier one, so the line stream stays in pass order. Between
// passes we restore the destination of a trapped indexed load for wb. We also
// own the VRF port-A arbiter, shared by our reads and st's image capture.

`include "ojv_defs.vh"
module ojv_agu #(
    parameter VLEN    = 512,
    parameter NUM_OPS = 8,
    parameter PA_W    = 48
) (
    input wire clk,
    input wire rst_n,

    // Next pass from ord
    input  wire                       nxt_valid,
    output wire                       nxt_take,
    input  wire [$clog2(NUM_OPS)-1:0] nxt_ent,
    input  wire [                1:0] nxt_pass,
    input  wire [      `OJV_OP_W-1:0] nxt_rec,
    input  wire [     `OJV_PPN_W-1:0] nxt_ppn0,
    input  wire [     `OJV_PPN_W-1:0] nxt_ppn1,
    input  wire                       nxt_pre0,
    input  wire                       nxt_pre1,
    input  wire [                1:0] nxt_status0,
    input  wire [                1:0] nxt_status1,
    input  wire [    `OJV_ELEM_W-1:0] nxt_limit,
    output wire                       pass_done_valid,
    output wire [$clog2(NUM_OPS)-1:0] pass_done_ent,

    // Kill and abort
    input wire                     kill_valid,
    input wire [      NUM_OPS-1:0] kill_ent,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,
    input wire                     abort_valid,
    input wire [   `OJV_TAG_W-1:0] abort_tag,

    // VRF port A
    output wire                   m_vrfa_valid,
    output wire [`OJV_PREG_W-1:0] m_vrfa_reg,
    input  wire [       VLEN-1:0] s_vrfa_data,

    // st image capture through port A
    input  wire                   pa_st_req_valid,
    output wire                   pa_st_req_ready,
    input  wire [`OJV_PREG_W-1:0] pa_st_req_reg,
    output wire                   pa_st_rsp_valid,

    // st image read
    output wire                        img_rd_valid,
    output wire [ $clog2(NUM_OPS)-1:0] img_rd_ent,
    output wire [                 3:0] img_rd_idx,
    input  wire [            VLEN-1:0] img_rd_data,
    input  wire [VLEN/`OJV_GRAN_W-1:0] img_rd_bad,

    // Poisoned element of a check pass to ord
    output wire                       poison_valid,
    output wire [$clog2(NUM_OPS)-1:0] poison_ent,
    output wire [    `OJV_ELEM_W-1:0] poison_elem,

    // Error report of perform-pass image reads
    output wire            agu_err_valid,
    output wire [     3:0] agu_err_cause,
    output wire [PA_W-7:0] agu_err_line,
    output wire            agu_err_id_valid,
    output wire [     5:0] agu_err_id,

    // Line stream to xlat
    output wire                       lq_valid,
    input  wire                       lq_ready,
    output wire [                1:0] lq_kind,
    output wire                       lq_last,
    output wire [$clog2(NUM_OPS)-1:0] lq_ent,
    output wire [     `OJV_TAG_W-1:0] lq_tag,
    output wire                       lq_fof,
    output wire [      `OJV_VA_W-1:0] lq_va,
    output wire                       lq_pre,
    output wire [     `OJV_PPN_W-1:0] lq_ppn,
    output wire [                1:0] lq_status,
    output wire [         VLEN/8-1:0] lq_bmask,
    output wire [    `OJV_ELEM_W-1:0] lq_elem,
    output wire [    `OJV_PREG_W-1:0] lq_reg,
    output wire [                3:0] lq_rel,
    output wire [ $clog2(VLEN/8)-1:0] lq_rot,
    output wire [                1:0] lq_eew,
    output wire                       lq_list,
    output wire                       lq_ord,
    output wire [     `OJV_PCS_W-1:0] lq_pieces,
    output wire                       lq_check,

    // Fills to wb
    output wire                   fl_valid,
    input  wire                   fl_ready,
    output wire [ `OJV_TAG_W-1:0] fl_tag,
    output wire [`OJV_PREG_W-1:0] fl_reg,
    output wire [     VLEN/8-1:0] fl_bmask,
    output wire                   fl_restore,
    output wire [       VLEN-1:0] fl_data,

    // Destination info of indexed loads
    output wire                   ri_valid,
    output wire [ `OJV_TAG_W-1:0] ri_tag,
    output wire [`OJV_PREG_W-1:0] ri_vd,
    output wire [`OJV_PREG_W-1:0] ri_vdold,
    output wire [            1:0] ri_eew,
    output wire [            1:0] ri_demul,
    output wire [            3:0] ri_nregs,

    // Destination restore request from wb
    input  wire                   rs_req_valid,
    output wire                   rs_req_ready,
    input  wire [ `OJV_TAG_W-1:0] rs_req_tag,
    input  wire [`OJV_ELEM_W-1:0] rs_req_elem,
    input  wire [`OJV_PREG_W-1:0] rs_req_vd,
    input  wire [`OJV_PREG_W-1:0] rs_req_vdold,
    input  wire [            1:0] rs_req_eew,
    input  wire [            1:0] rs_req_demul,
    input  wire [            3:0] rs_req_nregs
);

  localparam VLENB = VLEN / 8;
  localparam LOGB = $clog2(VLENB);
  localparam ENT_W = $clog2(NUM_OPS);
  localparam LINE_W = `OJV_VA_W - LOGB;

  wire                   mask_req_valid;
  wire [`OJV_PREG_W-1:0] mask_req_reg;
  wire                   mask_req_grant;
  wire                   mask_rsp_valid;
  wire                   list_req_valid;
  wire [`OJV_PREG_W-1:0] list_req_reg;
  wire                   list_req_grant;

  // Contiguous engine outputs
  wire                   c_nxt_valid;
  wire                   c_nxt_take;
  wire                   c_pass_done_valid;
  wire [      ENT_W-1:0] c_pass_done_ent;
  wire                   c_lq_valid;
  wire                   c_lq_ready;
  wire [            1:0] c_lq_kind;
  wire                   c_lq_last;
  wire [      ENT_W-1:0] c_lq_ent;
  wire [ `OJV_TAG_W-1:0] c_lq_tag;
  wire                   c_lq_fof;
  wire [  `OJV_VA_W-1:0] c_lq_va;
  wire                   c_lq_pre;
  wire [ `OJV_PPN_W-1:0] c_lq_ppn;
  wire [            1:0] c_lq_status;
  wire [      VLENB-1:0] c_lq_bmask;
  wire [`OJV_ELEM_W-1:0] c_lq_elem;
  wire [`OJV_PREG_W-1:0] c_lq_reg;
  wire [            3:0] c_lq_rel;
  wire [       LOGB-1:0] c_lq_rot;
  wire [            1:0] c_lq_eew;
  wire                   c_fl_valid;
  wire                   c_fl_ready;
  wire [ `OJV_TAG_W-1:0] c_fl_tag;
  wire [`OJV_PREG_W-1:0] c_fl_reg;
  wire [      VLENB-1:0] c_fl_bmask;

  // Element engine, coalescer, fill generator and restore
  wire                   e_pass_valid;
  wire                   e_pass_take;

  // Image reads of both engines
  wire                   c_img_rd_valid;
  wire [      ENT_W-1:0] c_img_rd_ent;
  wire [            3:0] c_img_rd_idx;
  wire                   e_img_rd_valid;
  wire [      ENT_W-1:0] e_img_rd_ent;
  wire [            3:0] e_img_rd_idx;
  wire                   e_pa_req_valid;
  wire [`OJV_PREG_W-1:0] e_pa_req_reg;
  wire                   lf_valid;
  wire                   lf_ready;
  wire [  `OJV_OP_W-1:0] lf_rec;
  wire [       VLEN-1:0] lf_mask;
  wire                   lf_busy;
  wire                   lf_fl_valid;
  wire                   lf_fl_ready;
  wire [ `OJV_TAG_W-1:0] lf_fl_tag;
  wire [`OJV_PREG_W-1:0] lf_fl_reg;
  wire [      VLENB-1:0] lf_fl_bmask;
  wire                   ps_valid;
  wire                   ps_ready;
  wire [      ENT_W-1:0] ps_ent;
  wire [ `OJV_TAG_W-1:0] ps_tag;
  wire [            1:0] ps_kind;
  wire                   ps_fof;
  wire                   ps_ord;
  wire                   ps_window;
  wire [`OJV_PREG_W-1:0] ps_reg;
  wire                   ps_last;
  wire [            3:0] ps_pvalid;
  wire [   4*LINE_W-1:0] ps_line;
  wire [4*`OJV_PC_W-1:0] ps_piece;
  wire                   k_lq_valid;
  wire                   k_lq_ready;
  wire [            1:0] k_lq_kind;
  wire                   k_lq_last;
  wire [      ENT_W-1:0] k_lq_ent;
  wire [ `OJV_TAG_W-1:0] k_lq_tag;
  wire                   k_lq_fof;
  wire [  `OJV_VA_W-1:0] k_lq_va;
  wire [      VLENB-1:0] k_lq_bmask;
  wire [`OJV_ELEM_W-1:0] k_lq_elem;
  wire [`OJV_PREG_W-1:0] k_lq_reg;
  wire                   k_lq_list;
  wire                   k_lq_ord;
  wire [ `OJV_PCS_W-1:0] k_lq_pieces;
  wire                   coal_busy;
  wire                   elem_busy;
  wire                   r_pa_req_valid;
  wire [`OJV_PREG_W-1:0] r_pa_req_reg;
  wire                   r_fl_valid;
  wire                   r_fl_ready;
  wire [ `OJV_TAG_W-1:0] r_fl_tag;
  wire [`OJV_PREG_W-1:0] r_fl_reg;
  wire [      VLENB-1:0] r_fl_bmask;
  wire [       VLEN-1:0] r_fl_data;
  wire                   rest_busy;
  wire                   c_img_err_valid;
  wire                   e_img_err_valid;

  // Contention and pipeline state, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   porta_contend;
  wire [            2:0] setup_count;
  wire                   setup_overrun;
  wire                   walk_busy;
  wire                   list_rsp_valid;
  wire                   elem_walk_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   k_lq_check;

  // Routing and grants from the link
  wire                   e_pass_check;
  wire                   rest_start_ok;
  wire                   e_pa_req_grant;
  wire                   r_pa_req_grant;
  wire                   ps_check;

  ojv_agu_porta u_porta (
      .clk            (clk),
      .rst_n          (rst_n),
      .agu_req_valid  (mask_req_valid),
      .agu_req_reg    (mask_req_reg),
      .agu_req_grant  (mask_req_grant),
      .agu_rsp_valid  (mask_rsp_valid),
      .list_req_valid (list_req_valid),
      .list_req_reg   (list_req_reg),
      .list_req_grant (list_req_grant),
      .list_rsp_valid (list_rsp_valid),
      .pa_st_req_valid(pa_st_req_valid),
      .pa_st_req_ready(pa_st_req_ready),
      .pa_st_req_reg  (pa_st_req_reg),
      .pa_st_rsp_valid(pa_st_rsp_valid),
      .m_vrfa_valid   (m_vrfa_valid),
      .m_vrfa_reg     (m_vrfa_reg),
      .contend        (porta_contend)
  );

  ojv_agu_contig #(
      .VLEN   (VLEN),
      .NUM_OPS(NUM_OPS)
  ) u_contig (
      .clk            (clk),
      .rst_n          (rst_n),
      .nxt_valid      (c_nxt_valid),
      .nxt_take       (c_nxt_take),
      .nxt_ent        (nxt_ent),
      .nxt_pass       (nxt_pass),
      .nxt_rec        (nxt_rec),
      .nxt_ppn0       (nxt_ppn0),
      .nxt_ppn1       (nxt_ppn1),
      .nxt_pre0       (nxt_pre0),
      .nxt_pre1       (nxt_pre1),
      .nxt_status0    (nxt_status0),
      .nxt_status1    (nxt_status1),
      .nxt_limit      (nxt_limit),
      .pass_done_valid(c_pass_done_valid),
      .pass_done_ent  (c_pass_done_ent),
      .kill_valid     (kill_valid),
      .kill_ent       (kill_ent),
      .kill_mask      (kill_mask),
      .abort_valid    (abort_valid),
      .abort_tag      (abort_tag),
      .pa_req_valid   (mask_req_valid),
      .pa_req_reg     (mask_req_reg),
      .pa_req_grant   (mask_req_grant),
      .pa_rsp_valid   (mask_rsp_valid),
      .pa_rsp_data    (s_vrfa_data),
      .img_rd_valid   (c_img_rd_valid),
      .img_rd_ent     (c_img_rd_ent),
      .img_rd_idx     (c_img_rd_idx),
      .img_rd_data    (img_rd_data),
      .img_rd_bad     (img_rd_bad),
      .img_err_valid  (c_img_err_valid),
      .lq_valid       (c_lq_valid),
      .lq_ready       (c_lq_ready),
      .lq_kind        (c_lq_kind),
      .lq_last        (c_lq_last),
      .lq_ent         (c_lq_ent),
      .lq_tag         (c_lq_tag),
      .lq_fof         (c_lq_fof),
      .lq_va          (c_lq_va),
      .lq_pre         (c_lq_pre),
      .lq_ppn         (c_lq_ppn),
      .lq_status      (c_lq_status),
      .lq_bmask       (c_lq_bmask),
      .lq_elem        (c_lq_elem),
      .lq_reg         (c_lq_reg),
      .lq_rel         (c_lq_rel),
      .lq_rot         (c_lq_rot),
      .lq_eew         (c_lq_eew),
      .fl_valid       (c_fl_valid),
      .fl_ready       (c_fl_ready),
      .fl_tag         (c_fl_tag),
      .fl_reg         (c_fl_reg),
      .fl_bmask       (c_fl_bmask),
      .setup_count    (setup_count),
      .setup_overrun  (setup_overrun),
      .walk_busy      (walk_busy)
  );

  ojv_agu_elem #(
      .VLEN   (VLEN),
      .NUM_OPS(NUM_OPS)
  ) u_elem (
      .clk          (clk),
      .rst_n        (rst_n),
      .pass_valid   (e_pass_valid),
      .pass_take    (e_pass_take),
      .pass_ent     (nxt_ent),
      .pass_rec     (nxt_rec),
      .pass_limit   (nxt_limit),
      .pass_check   (e_pass_check),
      .kill_valid   (kill_valid),
      .kill_ent     (kill_ent),
      .kill_mask    (kill_mask),
      .abort_valid  (abort_valid),
      .abort_tag    (abort_tag),
      .pa_req_valid (e_pa_req_valid),
      .pa_req_reg   (e_pa_req_reg),
      .pa_req_grant (e_pa_req_grant),
      .pa_rsp_data  (s_vrfa_data),
      .img_rd_valid (e_img_rd_valid),
      .img_rd_ent   (e_img_rd_ent),
      .img_rd_idx   (e_img_rd_idx),
      .img_rd_data  (img_rd_data),
      .img_rd_bad   (img_rd_bad),
      .poison_valid (poison_valid),
      .poison_ent   (poison_ent),
      .poison_elem  (poison_elem),
      .img_err_valid(e_img_err_valid),
      .lf_valid     (lf_valid),
      .lf_ready     (lf_ready),
      .lf_rec       (lf_rec),
      .lf_mask      (lf_mask),
      .lf_busy      (lf_busy),
      .lf_fl_valid  (lf_fl_valid),
      .lf_fl_tag    (lf_fl_tag),
      .ri_valid     (ri_valid),
      .ri_tag       (ri_tag),
      .ri_vd        (ri_vd),
      .ri_vdold     (ri_vdold),
      .ri_eew       (ri_eew),
      .ri_demul     (ri_demul),
      .ri_nregs     (ri_nregs),
      .ps_valid     (ps_valid),
      .ps_ready     (ps_ready),
      .ps_ent       (ps_ent),
      .ps_tag       (ps_tag),
      .ps_kind      (ps_kind),
      .ps_fof       (ps_fof),
      .ps_ord       (ps_ord),
      .ps_window    (ps_window),
      .ps_reg       (ps_reg),
      .ps_last      (ps_last),
      .ps_pvalid    (ps_pvalid),
      .ps_line      (ps_line),
      .ps_piece     (ps_piece),
      .busy         (elem_busy),
      .walk_busy    (elem_walk_busy)
  );

  ojv_agu_coal #(
      .VLEN   (VLEN),
      .NUM_OPS(NUM_OPS)
  ) u_coal (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill_valid(kill_valid),
      .kill_ent  (kill_ent),
      .kill_mask (kill_mask),
      .ps_valid  (ps_valid),
      .ps_ready  (ps_ready),
      .ps_ent    (ps_ent),
      .ps_tag    (ps_tag),
      .ps_kind   (ps_kind),
      .ps_fof    (ps_fof),
      .ps_ord    (ps_ord),
      .ps_window (ps_window),
      .ps_check  (ps_check),
      .ps_reg    (ps_reg),
      .ps_last   (ps_last),
      .ps_pvalid (ps_pvalid),
      .ps_line   (ps_line),
      .ps_piece  (ps_piece),
      .lq_valid  (k_lq_valid),
      .lq_ready  (k_lq_ready),
      .lq_kind   (k_lq_kind),
      .lq_last   (k_lq_last),
      .lq_ent    (k_lq_ent),
      .lq_tag    (k_lq_tag),
      .lq_fof    (k_lq_fof),
      .lq_va     (k_lq_va),
      .lq_bmask  (k_lq_bmask),
      .lq_elem   (k_lq_elem),
      .lq_reg    (k_lq_reg),
      .lq_list   (k_lq_list),
      .lq_ord    (k_lq_ord),
      .lq_check  (k_lq_check),
      .lq_pieces (k_lq_pieces),
      .busy      (coal_busy)
  );

  ojv_agu_lfill #(
      .VLEN(VLEN)
  ) u_lfill (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill_valid(kill_valid),
      .kill_mask (kill_mask),
      .lf_valid  (lf_valid),
      .lf_ready  (lf_ready),
      .lf_rec    (lf_rec),
      .lf_mask   (lf_mask),
      .fl_valid  (lf_fl_valid),
      .fl_ready  (lf_fl_ready),
      .fl_tag    (lf_fl_tag),
      .fl_reg    (lf_fl_reg),
      .fl_bmask  (lf_fl_bmask),
      .busy      (lf_busy)
  );

  ojv_agu_elem_rest #(
      .VLEN(VLEN)
  ) u_rest (
      .clk         (clk),
      .rst_n       (rst_n),
      .kill_valid  (kill_valid),
      .kill_mask   (kill_mask),
      .start_ok    (rest_start_ok),
      .rs_req_valid(rs_req_valid),
      .rs_req_ready(rs_req_ready),
      .rs_req_tag  (rs_req_tag),
      .rs_req_elem (rs_req_elem),
      .rs_req_vd   (rs_req_vd),
      .rs_req_vdold(rs_req_vdold),
      .rs_req_eew  (rs_req_eew),
      .rs_req_demul(rs_req_demul),
      .rs_req_nregs(rs_req_nregs),
      .pa_req_valid(r_pa_req_valid),
      .pa_req_reg  (r_pa_req_reg),
      .pa_req_grant(r_pa_req_grant),
      .pa_rsp_data (s_vrfa_data),
      .fl_valid    (r_fl_valid),
      .fl_ready    (r_fl_ready),
      .fl_tag      (r_fl_tag),
      .fl_reg      (r_fl_reg),
      .fl_bmask    (r_fl_bmask),
      .fl_data     (r_fl_data),
      .busy        (rest_busy)
  );

  ojv_agu_link #(
      .VLEN   (VLEN),
      .NUM_OPS(NUM_OPS),
      .PA_W   (PA_W)
  ) u_link (
      .clk              (clk),
      .rst_n            (rst_n),
      .nxt_valid        (nxt_valid),
      .nxt_take         (nxt_take),
      .nxt_ent          (nxt_ent),
      .nxt_pass         (nxt_pass),
      .nxt_rec          (nxt_rec),
      .pass_done_valid  (pass_done_valid),
      .pass_done_ent    (pass_done_ent),
      .kill_valid       (kill_valid),
      .kill_ent         (kill_ent),
      .kill_mask        (kill_mask),
      .c_nxt_valid      (c_nxt_valid),
      .c_nxt_take       (c_nxt_take),
      .c_pass_done_valid(c_pass_done_valid),
      .c_pass_done_ent  (c_pass_done_ent),
      .setup_count      (setup_count),
      .walk_busy        (walk_busy),
      .e_pass_valid     (e_pass_valid),
      .e_pass_take      (e_pass_take),
      .e_pass_check     (e_pass_check),
      .elem_busy        (elem_busy),
      .coal_busy        (coal_busy),
      .lf_busy          (lf_busy),
      .rs_req_valid     (rs_req_valid),
      .rest_busy        (rest_busy),
      .rest_start_ok    (rest_start_ok),
      .e_pa_req_valid   (e_pa_req_valid),
      .e_pa_req_reg     (e_pa_req_reg),
      .e_pa_req_grant   (e_pa_req_grant),
      .r_pa_req_valid   (r_pa_req_valid),
      .r_pa_req_reg     (r_pa_req_reg),
      .r_pa_req_grant   (r_pa_req_grant),
      .list_req_valid   (list_req_valid),
      .list_req_reg     (list_req_reg),
      .list_req_grant   (list_req_grant),
      .c_img_rd_valid   (c_img_rd_valid),
      .c_img_rd_ent     (c_img_rd_ent),
      .c_img_rd_idx     (c_img_rd_idx),
      .e_img_rd_valid   (e_img_rd_valid),
      .e_img_rd_ent     (e_img_rd_ent),
      .e_img_rd_idx     (e_img_rd_idx),
      .img_rd_valid     (img_rd_valid),
      .img_rd_ent       (img_rd_ent),
      .img_rd_idx       (img_rd_idx),
      .c_img_err_valid  (c_img_err_valid),
      .e_img_err_valid  (e_img_err_valid),
      .agu_err_valid    (agu_err_valid),
      .agu_err_cause    (agu_err_cause),
      .agu_err_line     (agu_err_line),
      .agu_err_id_valid (agu_err_id_valid),
      .agu_err_id       (agu_err_id),
      .ps_ent           (ps_ent),
      .ps_kind          (ps_kind),
      .ps_check         (ps_check),
      .c_lq_valid       (c_lq_valid),
      .c_lq_ready       (c_lq_ready),
      .c_lq_kind        (c_lq_kind),
      .c_lq_last        (c_lq_last),
      .c_lq_ent         (c_lq_ent),
      .c_lq_tag         (c_lq_tag),
      .c_lq_fof         (c_lq_fof),
      .c_lq_va          (c_lq_va),
      .c_lq_pre         (c_lq_pre),
      .c_lq_ppn         (c_lq_ppn),
      .c_lq_status      (c_lq_status),
      .c_lq_bmask       (c_lq_bmask),
      .c_lq_elem        (c_lq_elem),
      .c_lq_reg         (c_lq_reg),
      .c_lq_rel         (c_lq_rel),
      .c_lq_rot         (c_lq_rot),
      .c_lq_eew         (c_lq_eew),
      .k_lq_valid       (k_lq_valid),
      .k_lq_ready       (k_lq_ready),
      .k_lq_kind        (k_lq_kind),
      .k_lq_last        (k_lq_last),
      .k_lq_ent         (k_lq_ent),
      .k_lq_tag         (k_lq_tag),
      .k_lq_fof         (k_lq_fof),
      .k_lq_va          (k_lq_va),
      .k_lq_bmask       (k_lq_bmask),
      .k_lq_elem        (k_lq_elem),
      .k_lq_reg         (k_lq_reg),
      .k_lq_list        (k_lq_list),
      .k_lq_ord         (k_lq_ord),
      .k_lq_check       (k_lq_check),
      .k_lq_pieces      (k_lq_pieces),
      .lq_valid         (lq_valid),
      .lq_ready         (lq_ready),
      .lq_kind          (lq_kind),
      .lq_last          (lq_last),
      .lq_ent           (lq_ent),
      .lq_tag           (lq_tag),
      .lq_fof           (lq_fof),
      .lq_va            (lq_va),
      .lq_pre           (lq_pre),
      .lq_ppn           (lq_ppn),
      .lq_status        (lq_status),
      .lq_bmask         (lq_bmask),
      .lq_elem          (lq_elem),
      .lq_reg           (lq_reg),
      .lq_rel           (lq_rel),
      .lq_rot           (lq_rot),
      .lq_eew           (lq_eew),
      .lq_list          (lq_list),
      .lq_ord           (lq_ord),
      .lq_pieces        (lq_pieces),
      .lq_check         (lq_check),
      .c_fl_valid       (c_fl_valid),
      .c_fl_ready       (c_fl_ready),
      .c_fl_tag         (c_fl_tag),
      .c_fl_reg         (c_fl_reg),
      .c_fl_bmask       (c_fl_bmask),
      .lf_fl_valid      (lf_fl_valid),
      .lf_fl_ready      (lf_fl_ready),
      .lf_fl_tag        (lf_fl_tag),
      .lf_fl_reg        (lf_fl_reg),
      .lf_fl_bmask      (lf_fl_bmask),
      .r_fl_valid       (r_fl_valid),
      .r_fl_ready       (r_fl_ready),
      .r_fl_tag         (r_fl_tag),
      .r_fl_reg         (r_fl_reg),
      .r_fl_bmask       (r_fl_bmask),
      .r_fl_data        (r_fl_data),
      .fl_valid         (fl_valid),
      .fl_ready         (fl_ready),
      .fl_tag           (fl_tag),
      .fl_reg           (fl_reg),
      .fl_bmask         (fl_bmask),
      .fl_restore       (fl_restore),
      .fl_data          (fl_data)
  );

endmodule
