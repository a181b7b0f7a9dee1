// Element engine of the AGU
//
// We walk the field elements of strided, indexed and segment passes in
// segment order, four slots per cycle, and the address pipe turns each group
// of slots into line pieces for the coalescer. Up to three taken passes wait
// in the setup entries while one walks, so their mask and first index register
// are read through port A ahead of their walk and short ops follow each other
// without a bubble.

`include "ojv_defs.vh"
module ojv_agu_elem #(
    parameter VLEN    = 512,
    parameter NUM_OPS = 8
) (
    input wire clk,
    input wire rst_n,

    // Pass from the AGU top
    input  wire                       pass_valid,
    output wire                       pass_take,
    input  wire [$clog2(NUM_OPS)-1:0] pass_ent,
    input  wire [      `OJV_OP_W-1:0] pass_rec,
    input  wire [    `OJV_ELEM_W-1:0] pass_limit,
    input  wire                       pass_check,

    // Kill and abort
    input wire                     kill_valid,
    input wire [      NUM_OPS-1:0] kill_ent,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,
    input wire                     abort_valid,
    input wire [   `OJV_TAG_W-1:0] abort_tag,

    // Mask and index registers through the port-A arbiter
    output wire                   pa_req_valid,
    output wire [`OJV_PREG_W-1:0] pa_req_reg,
    input  wire                   pa_req_grant,
    input  wire [       VLEN-1:0] pa_rsp_data,

    // Mask and index images of list stores in st
    output wire                        img_rd_valid,
    output wire [ $clog2(NUM_OPS)-1:0] img_rd_ent,
    output wire [                 3:0] img_rd_idx,
    input  wire [            VLEN-1:0] img_rd_data,
    input  wire [VLEN/`OJV_GRAN_W-1:0] img_rd_bad,

    // Poisoned element of a check pass, bad image read of a perform pass
    output wire                       poison_valid,
    output wire [$clog2(NUM_OPS)-1:0] poison_ent,
    output wire [    `OJV_ELEM_W-1:0] poison_elem,
    output wire                       img_err_valid,

    // Fill generator
    output wire                  lf_valid,
    input  wire                  lf_ready,
    output wire [ `OJV_OP_W-1:0] lf_rec,
    output wire [      VLEN-1:0] lf_mask,
    input  wire                  lf_busy,
    input  wire                  lf_fl_valid,
    input  wire [`OJV_TAG_W-1:0] lf_fl_tag,

    // Destination info of indexed loads for wb
    output wire                   ri_valid,
    output wire [ `OJV_TAG_W-1:0] ri_tag,
    output wire [`OJV_PREG_W-1:0] ri_vd,
    output wire [`OJV_PREG_W-1:0] ri_vdold,
    output wire [            1:0] ri_eew,
    output wire [            1:0] ri_demul,
    output wire [            3:0] ri_nregs,

    // Piece stream
    output wire                                    ps_valid,
    input  wire                                    ps_ready,
    output wire [             $clog2(NUM_OPS)-1:0] ps_ent,
    output wire [                  `OJV_TAG_W-1:0] ps_tag,
    output wire [                             1:0] ps_kind,
    output wire                                    ps_fof,
    output wire                                    ps_ord,
    output wire                                    ps_window,
    output wire [                 `OJV_PREG_W-1:0] ps_reg,
    output wire                                    ps_last,
    output wire [                             3:0] ps_pvalid,
    output wire [4*(`OJV_VA_W-$clog2(VLEN/8))-1:0] ps_line,
    output wire [                 4*`OJV_PC_W-1:0] ps_piece,

    output wire busy,
    output wire walk_busy
);

  localparam ENT_W = $clog2(NUM_OPS);
  localparam ELEM_W = `OJV_ELEM_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam OP_W = `OJV_OP_W;
  localparam VA_W = `OJV_VA_W;
  localparam LOGB = $clog2(VLEN / 8);
  localparam NGRAN = VLEN / `OJV_GRAN_W;

  // Setup entries to walker
  wire walk_free;
  wire head_load;
  wire [2:0] head_id;
  wire [ENT_W-1:0] head_ent;
  wire [OP_W-1:0] head_rec;
  wire [ELEM_W-1:0] head_lim;
  wire [VA_W-1:0] head_stride;
  wire [VA_W-1:0] head_stride3;
  wire [VLEN-1:0] head_mask;
  wire [VLEN-1:0] head_idx;
  wire head_check;
  wire [NGRAN-1:0] head_mask_bad;
  wire [NGRAN-1:0] head_idx_bad;

  // Walker index reads
  wire walk_rd_valid;
  wire walk_rd_grant;
  wire walk_rd_store;
  wire [PREG_W-1:0] walk_rd_reg;
  wire [ENT_W-1:0] walk_rd_ent;
  wire [3:0] walk_rd_idx;
  wire walk_rd_check;
  wire [2:0] walk_rd_id;
  wire [1:0] walk_rd_buf;
  wire walk_land_valid;
  wire [2:0] walk_land_id;
  wire [1:0] walk_land_buf;
  wire [VLEN-1:0] walk_land_data;
  wire [NGRAN-1:0] walk_land_bad;

  // Walker to address pipe
  wire g_valid;
  wire g_ready;
  wire g_last;
  wire [2:0] g_id;
  wire [ENT_W-1:0] g_ent;
  wire [`OJV_TAG_W-1:0] g_tag;
  wire g_store;
  wire g_fof;
  wire g_ord;
  wire g_window;
  wire [PREG_W-1:0] g_vd;
  wire [1:0] g_eew;
  wire [VA_W-1:0] g_y;
  wire [3:0] g_pv;
  wire [4*ELEM_W-1:0] g_seg;
  wire [4*VA_W-1:0] g_x;
  wire [4*LOGB-1:0] g_foff;
  wire [11:0] g_rel;
  wire [4*LOGB-1:0] g_rby;
  wire [2:0] lf_id;

  wire setup_busy;
  wire walker_busy;
  wire pipe_busy;

  ojv_agu_elem_setup #(
      .VLEN   (VLEN),
      .NUM_OPS(NUM_OPS)
  ) u_setup (
      .clk            (clk),
      .rst_n          (rst_n),
      .pass_valid     (pass_valid),
      .pass_take      (pass_take),
      .pass_ent       (pass_ent),
      .pass_rec       (pass_rec),
      .pass_limit     (pass_limit),
      .pass_check     (pass_check),
      .kill_valid     (kill_valid),
      .kill_ent       (kill_ent),
      .kill_mask      (kill_mask),
      .pa_req_valid   (pa_req_valid),
      .pa_req_reg     (pa_req_reg),
      .pa_req_grant   (pa_req_grant),
      .pa_rsp_data    (pa_rsp_data),
      .img_rd_valid   (img_rd_valid),
      .img_rd_ent     (img_rd_ent),
      .img_rd_idx     (img_rd_idx),
      .img_rd_data    (img_rd_data),
      .img_rd_bad     (img_rd_bad),
      .img_err_valid  (img_err_valid),
      .lf_valid       (lf_valid),
      .lf_ready       (lf_ready),
      .lf_rec         (lf_rec),
      .lf_mask        (lf_mask),
      .lf_id          (lf_id),
      .walk_rd_valid  (walk_rd_valid),
      .walk_rd_grant  (walk_rd_grant),
      .walk_rd_store  (walk_rd_store),
      .walk_rd_reg    (walk_rd_reg),
      .walk_rd_ent    (walk_rd_ent),
      .walk_rd_idx    (walk_rd_idx),
      .walk_rd_check  (walk_rd_check),
      .walk_rd_id     (walk_rd_id),
      .walk_rd_buf    (walk_rd_buf),
      .walk_land_valid(walk_land_valid),
      .walk_land_id   (walk_land_id),
      .walk_land_buf  (walk_land_buf),
      .walk_land_data (walk_land_data),
      .walk_land_bad  (walk_land_bad),
      .walk_free      (walk_free),
      .head_load      (head_load),
      .head_id        (head_id),
      .head_ent       (head_ent),
      .head_rec       (head_rec),
      .head_lim       (head_lim),
      .head_stride    (head_stride),
      .head_stride3   (head_stride3),
      .head_mask      (head_mask),
      .head_idx       (head_idx),
      .head_check     (head_check),
      .head_mask_bad  (head_mask_bad),
      .head_idx_bad   (head_idx_bad),
      .busy           (setup_busy)
  );

  ojv_agu_elem_walk #(
      .VLEN   (VLEN),
      .NUM_OPS(NUM_OPS)
  ) u_walk (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill_valid     (kill_valid),
      .kill_ent       (kill_ent),
      .kill_mask      (kill_mask),
      .abort_valid    (abort_valid),
      .abort_tag      (abort_tag),
      .walk_free      (walk_free),
      .head_load      (head_load),
      .head_id        (head_id),
      .head_ent       (head_ent),
      .head_rec       (head_rec),
      .head_lim       (head_lim),
      .head_stride    (head_stride),
      .head_stride3   (head_stride3),
      .head_mask      (head_mask),
      .head_idx       (head_idx),
      .head_check     (head_check),
      .head_mask_bad  (head_mask_bad),
      .head_idx_bad   (head_idx_bad),
      .walk_rd_valid  (walk_rd_valid),
      .walk_rd_grant  (walk_rd_grant),
      .walk_rd_store  (walk_rd_store),
      .walk_rd_reg    (walk_rd_reg),
      .walk_rd_ent    (walk_rd_ent),
      .walk_rd_idx    (walk_rd_idx),
      .walk_rd_check  (walk_rd_check),
      .walk_rd_id     (walk_rd_id),
      .walk_rd_buf    (walk_rd_buf),
      .walk_land_valid(walk_land_valid),
      .walk_land_id   (walk_land_id),
      .walk_land_buf  (walk_land_buf),
      .walk_land_data (walk_land_data),
      .walk_land_bad  (walk_land_bad),
      .poison_valid   (poison_valid),
      .poison_ent     (poison_ent),
      .poison_elem    (poison_elem),
      .ri_valid       (ri_valid),
      .ri_tag         (ri_tag),
      .ri_vd          (ri_vd),
      .ri_vdold       (ri_vdold),
      .ri_eew         (ri_eew),
      .ri_demul       (ri_demul),
      .ri_nregs       (ri_nregs),
      .g_valid        (g_valid),
      .g_ready        (g_ready),
      .g_last         (g_last),
      .g_id           (g_id),
      .g_ent          (g_ent),
      .g_tag          (g_tag),
      .g_store        (g_store),
      .g_fof          (g_fof),
      .g_ord          (g_ord),
      .g_window       (g_window),
      .g_vd           (g_vd),
      .g_eew          (g_eew),
      .g_y            (g_y),
      .g_pv           (g_pv),
      .g_seg          (g_seg),
      .g_x            (g_x),
      .g_foff         (g_foff),
      .g_rel          (g_rel),
      .g_rby          (g_rby),
      .busy           (walker_busy),
      .walk_busy      (walk_busy)
  );

  ojv_agu_elem_pipe #(
      .VLEN   (VLEN),
      .NUM_OPS(NUM_OPS)
  ) u_pipe (
      .clk        (clk),
      .rst_n      (rst_n),
      .kill_valid (kill_valid),
      .kill_ent   (kill_ent),
      .kill_mask  (kill_mask),
      .abort_valid(abort_valid),
      .abort_tag  (abort_tag),
      .g_valid    (g_valid),
      .g_ready    (g_ready),
      .g_last     (g_last),
      .g_id       (g_id),
      .g_ent      (g_ent),
      .g_tag      (g_tag),
      .g_store    (g_store),
      .g_fof      (g_fof),
      .g_ord      (g_ord),
      .g_window   (g_window),
      .g_vd       (g_vd),
      .g_eew      (g_eew),
      .g_y        (g_y),
      .g_pv       (g_pv),
      .g_seg      (g_seg),
      .g_x        (g_x),
      .g_foff     (g_foff),
      .g_rel      (g_rel),
      .g_rby      (g_rby),
      .lf_busy    (lf_busy),
      .lf_id      (lf_id),
      .lf_fl_valid(lf_fl_valid),
      .lf_fl_tag  (lf_fl_tag),
      .ps_valid   (ps_valid),
      .ps_ready   (ps_ready),
      .ps_ent     (ps_ent),
      .ps_tag     (ps_tag),
      .ps_kind    (ps_kind),
      .ps_fof     (ps_fof),
      .ps_ord     (ps_ord),
      .ps_window  (ps_window),
      .ps_reg     (ps_reg),
      .ps_last    (ps_last),
      .ps_pvalid  (ps_pvalid),
      .ps_line    (ps_line),
      .ps_piece   (ps_piece),
      .busy       (pipe_busy)
  );

  assign busy = setup_busy | walker_busy | pipe_busy;

endmodule
