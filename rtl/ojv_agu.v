// Address generation unit
//
// We take the passes that ord names and turn them into the line stream for
// xlat and the agnostic fills for wb. This landing has the contiguous engine
// only (unit-stride, whole-register and mask ops). We also own the VRF port-A
// arbiter, shared by our mask prefetch and st's image capture.

`include "ojv_defs.vh"
module ojv_agu #(
    parameter VLEN    = 512,
    parameter NUM_OPS = 8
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
    output wire                       img_rd_valid,
    output wire [$clog2(NUM_OPS)-1:0] img_rd_ent,
    output wire [                3:0] img_rd_idx,
    input  wire [           VLEN-1:0] img_rd_data,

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

    // Fills to wb
    output wire                   fl_valid,
    input  wire                   fl_ready,
    output wire [ `OJV_TAG_W-1:0] fl_tag,
    output wire [`OJV_PREG_W-1:0] fl_reg,
    output wire [     VLEN/8-1:0] fl_bmask
);

  wire                   mask_req_valid;
  wire [`OJV_PREG_W-1:0] mask_req_reg;
  wire                   mask_req_grant;
  wire                   mask_rsp_valid;

  // Contention and pipeline state, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   porta_contend;
  wire [            2:0] setup_count;
  wire                   setup_overrun;
  wire                   walk_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  ojv_agu_porta u_porta (
      .clk            (clk),
      .rst_n          (rst_n),
      .agu_req_valid  (mask_req_valid),
      .agu_req_reg    (mask_req_reg),
      .agu_req_grant  (mask_req_grant),
      .agu_rsp_valid  (mask_rsp_valid),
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
      .nxt_valid      (nxt_valid),
      .nxt_take       (nxt_take),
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
      .pass_done_valid(pass_done_valid),
      .pass_done_ent  (pass_done_ent),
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
      .img_rd_valid   (img_rd_valid),
      .img_rd_ent     (img_rd_ent),
      .img_rd_idx     (img_rd_idx),
      .img_rd_data    (img_rd_data),
      .lq_valid       (lq_valid),
      .lq_ready       (lq_ready),
      .lq_kind        (lq_kind),
      .lq_last        (lq_last),
      .lq_ent         (lq_ent),
      .lq_tag         (lq_tag),
      .lq_fof         (lq_fof),
      .lq_va          (lq_va),
      .lq_pre         (lq_pre),
      .lq_ppn         (lq_ppn),
      .lq_status      (lq_status),
      .lq_bmask       (lq_bmask),
      .lq_elem        (lq_elem),
      .lq_reg         (lq_reg),
      .lq_rel         (lq_rel),
      .lq_rot         (lq_rot),
      .fl_valid       (fl_valid),
      .fl_ready       (fl_ready),
      .fl_tag         (fl_tag),
      .fl_reg         (fl_reg),
      .fl_bmask       (fl_bmask),
      .setup_count    (setup_count),
      .setup_overrun  (setup_overrun),
      .walk_busy      (walk_busy)
  );

endmodule
