// Element engine of the AGU
//
// We walk the field elements of strided, indexed and segment passes in
// segment order, four slots per cycle, and hand each group of slots to the
// address pipe, which turns them into line pieces for the coalescer. Up to
// three taken passes wait in setup entries while one walks, so their mask and
// first index register are read through port A ahead of their walk and short
// ops follow each other without a bubble.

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

  localparam VLENB = VLEN / 8;
  localparam LOGB = $clog2(VLENB);
  localparam ENT_W = $clog2(NUM_OPS);
  localparam TAG_W = `OJV_TAG_W;
  localparam ELEM_W = `OJV_ELEM_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam OP_W = `OJV_OP_W;
  localparam VA_W = `OJV_VA_W;
  localparam ID_W = 3;
  localparam NENT = 3;
  localparam NBUF = 4;
  localparam LANES = 4;
  localparam SEG_W = ELEM_W + 1;
  localparam IR_W = 4;
  localparam SEEK_LAST = ELEM_W - 1;
  localparam NGRAN = VLEN / `OJV_GRAN_W;
  localparam GRAN_W = $clog2(NGRAN);

  // Grant pipe owners
  localparam OWN_WALK = 2'd0;
  localparam OWN_MASK = 2'd1;
  localparam OWN_IDX = 2'd2;

  integer i;
  integer k;
  integer n;

  function kill_hit;
    input kill_on;
    input [NUM_OPS-1:0] entries;
    input [`OJV_NUM_TAGS-1:0] tags;
    input store;
    input [ENT_W-1:0] ent;
    input [TAG_W-1:0] tag;
    begin
      kill_hit = kill_on & (store ? entries[ent] : tags[tag]);
    end
  endfunction

  function indexed_op;
    input [1:0] mop;
    begin
      indexed_op = (mop == `OJV_MOP_IDXU) | (mop == `OJV_MOP_IDXO);
    end
  endfunction

  // Index register that holds element vstart, as an offset from VS2
  function [IR_W-1:0] first_ir;
    input [ELEM_W-1:0] vstart;
    input [1:0] ieew;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [LOGB+IR_W-1:0] bytes;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      bytes = vstart[LOGB+IR_W-1:0] << ieew;
      first_ir = bytes[LOGB+IR_W-1:LOGB];
    end
  endfunction

  // Setup entries, oldest at 0
  reg  [       NENT-1:0] e_valid_reg;
  reg  [       NENT-1:0] e_valid_next;
  reg  [       NENT-1:0] e_prep_reg;
  reg  [       NENT-1:0] e_prep_next;
  reg  [       NENT-1:0] e_mask_req_reg;
  reg  [       NENT-1:0] e_mask_req_next;
  reg  [       NENT-1:0] e_mask_have_reg;
  reg  [       NENT-1:0] e_mask_have_next;
  reg  [       NENT-1:0] e_idx_req_reg;
  reg  [       NENT-1:0] e_idx_req_next;
  reg  [       NENT-1:0] e_idx_have_reg;
  reg  [       NENT-1:0] e_idx_have_next;
  reg  [       NENT-1:0] e_lf_done_reg;
  reg  [       NENT-1:0] e_lf_done_next;
  reg  [  NENT*ID_W-1:0] e_id_reg;
  reg  [  NENT*ID_W-1:0] e_id_next;
  reg  [  NENT*OP_W-1:0] e_rec_reg;
  reg  [  NENT*OP_W-1:0] e_rec_next;
  reg  [ NENT*ENT_W-1:0] e_ent_reg;
  reg  [ NENT*ENT_W-1:0] e_ent_next;
  reg  [NENT*ELEM_W-1:0] e_lim_reg;
  reg  [NENT*ELEM_W-1:0] e_lim_next;
  reg  [  NENT*VA_W-1:0] e_stride_reg;
  reg  [  NENT*VA_W-1:0] e_stride_next;
  reg  [  NENT*VA_W-1:0] e_stride3_reg;
  reg  [  NENT*VA_W-1:0] e_stride3_next;
  reg  [  NENT*VLEN-1:0] e_mask_reg;
  reg  [  NENT*VLEN-1:0] e_mask_next;
  reg  [  NENT*VLEN-1:0] e_idx_reg;
  reg  [  NENT*VLEN-1:0] e_idx_next;
  reg  [       NENT-1:0] e_check_reg;
  reg  [       NENT-1:0] e_check_next;
  reg  [ NENT*NGRAN-1:0] e_mask_bad_reg;
  reg  [ NENT*NGRAN-1:0] e_mask_bad_next;
  reg  [ NENT*NGRAN-1:0] e_idx_bad_reg;
  reg  [ NENT*NGRAN-1:0] e_idx_bad_next;

  reg  [       ID_W-1:0] id_reg;
  reg  [       ID_W-1:0] id_next;
  reg  [       ID_W-1:0] lf_id_reg;
  reg  [       ID_W-1:0] lf_id_next;

  // Stride times three, one cycle after the take
  reg                    prep_valid_reg;
  reg                    prep_valid_next;
  reg  [       ID_W-1:0] prep_id_reg;
  reg  [       ID_W-1:0] prep_id_next;
  reg  [       VA_W-1:0] prep_stride_reg;
  reg  [       VA_W-1:0] prep_stride_next;

  // Port-A grant pipe
  reg  [            1:0] gp_valid_reg;
  reg  [            1:0] gp_valid_next;
  reg  [            3:0] gp_own_reg;
  reg  [            3:0] gp_own_next;
  reg  [     2*ID_W-1:0] gp_id_reg;
  reg  [     2*ID_W-1:0] gp_id_next;
  reg  [            3:0] gp_ir_reg;
  reg  [            3:0] gp_ir_next;
  reg  [            1:0] gp_img_reg;
  reg  [            1:0] gp_img_next;
  reg  [            1:0] gp_check_reg;
  reg  [            1:0] gp_check_next;

  // Walker
  reg                    w_valid_reg;
  reg                    w_valid_next;
  reg                    w_seek_reg;
  reg                    w_seek_next;
  reg                    w_abort_reg;
  reg                    w_abort_next;
  reg  [       NBUF-1:0] w_have_reg;
  reg  [       NBUF-1:0] w_have_next;
  reg  [       ID_W-1:0] w_id_reg;
  reg  [       ID_W-1:0] w_id_next;
  reg  [      ENT_W-1:0] w_ent_reg;
  reg  [      ENT_W-1:0] w_ent_next;
  reg  [      TAG_W-1:0] w_tag_reg;
  reg  [      TAG_W-1:0] w_tag_next;
  reg                    w_store_reg;
  reg                    w_store_next;
  reg                    w_fof_reg;
  reg                    w_fof_next;
  reg                    w_ord_reg;
  reg                    w_ord_next;
  reg                    w_window_reg;
  reg                    w_window_next;
  reg                    w_indexed_reg;
  reg                    w_indexed_next;
  reg  [            2:0] w_nf_reg;
  reg  [            2:0] w_nf_next;
  reg  [            1:0] w_eew_reg;
  reg  [            1:0] w_eew_next;
  reg  [            1:0] w_ieew_reg;
  reg  [            1:0] w_ieew_next;
  reg  [            1:0] w_demul_reg;
  reg  [            1:0] w_demul_next;
  reg                    w_vm_reg;
  reg                    w_vm_next;
  reg  [     PREG_W-1:0] w_vd_reg;
  reg  [     PREG_W-1:0] w_vd_next;
  reg  [     PREG_W-1:0] w_vs2_reg;
  reg  [     PREG_W-1:0] w_vs2_next;
  reg  [     ELEM_W-1:0] w_vstart_reg;
  reg  [     ELEM_W-1:0] w_vstart_next;
  reg  [     ELEM_W-1:0] w_lim_reg;
  reg  [     ELEM_W-1:0] w_lim_next;
  reg  [       VA_W-1:0] w_base_reg;
  reg  [       VA_W-1:0] w_base_next;
  reg  [       VA_W-1:0] w_stride_reg;
  reg  [       VA_W-1:0] w_stride_next;
  reg  [       VA_W-1:0] w_stride3_reg;
  reg  [       VA_W-1:0] w_stride3_next;
  reg  [       VA_W-1:0] w_run_reg;
  reg  [       VA_W-1:0] w_run_next;
  reg  [      SEG_W-1:0] w_seg_reg;
  reg  [      SEG_W-1:0] w_seg_next;
  reg                    w_half_reg;
  reg                    w_half_next;
  reg  [            3:0] w_seek_bit_reg;
  reg  [            3:0] w_seek_bit_next;
  reg  [       IR_W-1:0] w_req_ir_reg;
  reg  [       IR_W-1:0] w_req_ir_next;
  reg  [       IR_W-1:0] w_last_ir_reg;
  reg  [       IR_W-1:0] w_last_ir_next;
  reg  [       VLEN-1:0] w_mask_reg;
  reg  [       VLEN-1:0] w_mask_next;
  reg  [  NBUF*VLEN-1:0] w_buf_reg;
  reg  [  NBUF*VLEN-1:0] w_buf_next;

  // Bad granules of the images behind the mask and index buffers
  reg                    w_check_reg;
  reg                    w_check_next;
  reg                    w_poison_done_reg;
  reg                    w_poison_done_next;
  reg  [      NGRAN-1:0] w_mask_bad_reg;
  reg  [      NGRAN-1:0] w_mask_bad_next;
  reg  [ NBUF*NGRAN-1:0] w_buf_bad_reg;
  reg  [ NBUF*NGRAN-1:0] w_buf_bad_next;

  // Poison and image error reports
  reg                    poison_valid_reg;
  reg                    poison_valid_next;
  reg  [      ENT_W-1:0] poison_ent_reg;
  reg  [      ENT_W-1:0] poison_ent_next;
  reg  [     ELEM_W-1:0] poison_elem_reg;
  reg  [     ELEM_W-1:0] poison_elem_next;
  reg                    img_err_reg;
  reg                    img_err_next;

  // Destination info register
  reg                    ri_valid_reg;
  reg                    ri_valid_next;
  reg  [       OP_W-1:0] ri_rec_reg;
  reg  [       OP_W-1:0] ri_rec_next;

  // Kills
  reg  [       NENT-1:0] e_killed;
  reg                    kill_store;
  reg  [      TAG_W-1:0] kill_tag;
  wire                   w_killed;
  wire                   pass_killed;

  always @* begin
    for (i = 0; i < NENT; i = i + 1) begin
      kill_store = e_rec_reg[i*OP_W+`OJV_OP_STORE];
      kill_tag = e_rec_reg[i*OP_W+:TAG_W];
      e_killed[i] = e_valid_reg[i] & kill_hit(kill_valid, kill_ent, kill_mask, kill_store,
                                              e_ent_reg[i*ENT_W+:ENT_W], kill_tag);
    end
  end

  assign w_killed = kill_hit(kill_valid, kill_ent, kill_mask, w_store_reg, w_ent_reg, w_tag_reg);
  assign pass_killed = kill_hit(
      kill_valid, kill_ent, kill_mask, pass_rec[`OJV_OP_STORE], pass_ent, pass_rec[`OJV_OP_TAG]
  );

  // Take into the first free entry
  wire entry_free;
  wire [VA_W-1:0] take_stride;
  wire [3:0] take_fields;

  assign entry_free = ~(&e_valid_reg);
  assign pass_take = rst_n & pass_valid & ~pass_killed & entry_free;
  assign take_fields = {1'b0, pass_rec[`OJV_OP_NF]} + 4'd1;
  assign take_stride = (pass_rec[`OJV_OP_MOP] == `OJV_MOP_STRIDE) ? pass_rec[`OJV_OP_STRIDE] :
      ({{(VA_W - 4) {1'b0}}, take_fields} << pass_rec[`OJV_OP_EEW]);

  // Walker group
  wire [1:0] spc_log;
  wire [SEG_W-1:0] seg_step;
  wire [SEG_W-1:0] next_seg;
  // Only the index register offsets are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOGB+IR_W-1:0] cur_bytes;
  wire [LOGB+IR_W-1:0] next_bytes;
  wire [VLEN-1:0] mask_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IR_W-1:0] cur_ir;
  wire [IR_W-1:0] next_ir;
  wire group_end;
  wire group_last;
  wire idx_ready;
  wire w_fire;
  wire w_free;
  wire [VLEN-1:0] idx_win;
  wire [LANES-1:0] mask_win;
  wire [NGRAN-1:0] idx_bad_win;
  wire adv;

  assign spc_log = (w_nf_reg == 3'd0) ? 2'd2 : (w_nf_reg == 3'd1) ? 2'd1 : 2'd0;
  assign seg_step = {{(SEG_W - 3) {1'b0}}, 3'd1} << spc_log;
  assign next_seg = w_seg_reg + seg_step;
  assign cur_bytes = w_seg_reg[LOGB+IR_W-1:0] << w_ieew_reg;
  assign next_bytes = next_seg[LOGB+IR_W-1:0] << w_ieew_reg;
  assign cur_ir = cur_bytes[LOGB+IR_W-1:LOGB];
  assign next_ir = next_bytes[LOGB+IR_W-1:LOGB];
  assign group_end = ~w_nf_reg[2] | w_half_reg;
  assign group_last = w_abort_reg | (group_end & (next_seg >= {1'b0, w_lim_reg}));
  assign idx_ready = w_abort_reg | ~w_indexed_reg | w_have_reg[cur_ir[1:0]];
  assign w_fire = w_valid_reg & ~w_killed & ~w_seek_reg & adv & idx_ready;
  assign w_free = ~w_valid_reg | w_killed | (w_fire & group_last);
  assign mask_shift = w_mask_reg >> w_seg_reg;
  assign idx_win = w_buf_reg[cur_ir[1:0]*VLEN+:VLEN] >> {cur_bytes[LOGB-1:0], 3'b000};
  assign mask_win = mask_shift[LANES-1:0];
  assign idx_bad_win = w_buf_bad_reg[cur_ir[1:0]*NGRAN+:NGRAN];

  // Lane slots of the group
  reg [LANES-1:0] g_pv;
  reg [LANES-1:0] g_poison;
  reg [LANES*ELEM_W-1:0] g_seg;
  reg [LANES*VA_W-1:0] g_x;
  reg [LANES*LOGB-1:0] g_foff;
  reg [LANES*3-1:0] g_rel;
  reg [LANES*LOGB-1:0] g_rby;
  reg [1:0] lane_off;
  reg [2:0] lane_field;
  reg [SEG_W-1:0] lane_seg;
  reg [LOGB+2:0] lane_bytes;
  reg [2:0] lane_fsh;
  reg [VA_W-1:0] lane_idx;
  reg [VA_W-1:0] lane_mult;
  reg lane_live;
  reg lane_active;
  reg lane_mask_bad;
  reg lane_idx_bad;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LOGB-1:0] lane_idx_byte;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (k = 0; k < LANES; k = k + 1) begin
      case (spc_log)
        2'd2: begin
          lane_off   = k[1:0];
          lane_field = 3'd0;
        end
        2'd1: begin
          lane_off   = {1'b0, k[1]};
          lane_field = {2'b00, k[0]};
        end
        default: begin
          lane_off   = 2'd0;
          lane_field = {w_half_reg, k[1:0]};
        end
      endcase
      lane_seg   = w_seg_reg + {{(SEG_W - 2) {1'b0}}, lane_off};
      lane_bytes = lane_seg[LOGB+2:0] << w_eew_reg;
      lane_fsh   = lane_field << w_demul_reg;
      case (w_ieew_reg)
        2'd0: lane_idx = {{(VA_W - 8) {1'b0}}, idx_win[lane_off*8+:8]};
        2'd1: lane_idx = {{(VA_W - 16) {1'b0}}, idx_win[lane_off*16+:16]};
        2'd2: lane_idx = {{(VA_W - 32) {1'b0}}, idx_win[lane_off*32+:32]};
        default: lane_idx = idx_win[lane_off*64+:64];
      endcase
      case (lane_off)
        2'd0: lane_mult = {VA_W{1'b0}};
        2'd1: lane_mult = w_stride_reg;
        2'd2: lane_mult = {w_stride_reg[VA_W-2:0], 1'b0};
        default: lane_mult = w_stride3_reg;
      endcase

      // A mask bit or index from a bad image granule poisons the segment. A
      // bad index counts only where the mask leaves the segment active.
      lane_idx_byte = lane_seg[LOGB-1:0] << w_ieew_reg;
      lane_live = ~w_abort_reg & (lane_field <= w_nf_reg) & (lane_seg >= {1'b0, w_vstart_reg}) &
          (lane_seg < {1'b0, w_lim_reg});
      lane_active = w_vm_reg | mask_win[lane_off];
      lane_mask_bad = ~w_vm_reg & w_mask_bad_reg[lane_seg[GRAN_W+5:6]];
      lane_idx_bad = w_indexed_reg & idx_bad_win[lane_idx_byte[LOGB-1:3]];
      g_poison[k] = lane_live & (lane_mask_bad | (lane_idx_bad & lane_active));
      g_pv[k] = lane_live & lane_active & ~g_poison[k];
      g_seg[k*ELEM_W+:ELEM_W] = lane_seg[ELEM_W-1:0];
      g_x[k*VA_W+:VA_W] = w_indexed_reg ? lane_idx : lane_mult;
      g_foff[k*LOGB+:LOGB] = {lane_field, 3'b000} >> (2'd3 - w_eew_reg);
      g_rel[k*3+:3] = lane_fsh + lane_bytes[LOGB+2:LOGB];
      g_rby[k*LOGB+:LOGB] = lane_bytes[LOGB-1:0];
    end
  end

  // Lowest poisoned lane of the group
  reg [ELEM_W-1:0] poison_lane_elem;

  always @* begin
    poison_lane_elem = g_seg[ELEM_W-1:0];
    for (k = LANES - 1; k >= 0; k = k - 1) begin
      if (g_poison[k]) begin
        poison_lane_elem = g_seg[k*ELEM_W+:ELEM_W];
      end
    end
  end

  // Index reads of the walking pass run ahead of the walk
  wire [IR_W:0] idx_ahead;
  wire w_req;

  assign idx_ahead = {1'b0, cur_ir} + NBUF;
  assign w_req = w_valid_reg & ~w_killed & w_indexed_reg & ~w_abort_reg &
      (w_req_ir_reg <= w_last_ir_reg) & ({1'b0, w_req_ir_reg} < idx_ahead);

  // Entry reads: mask first, then the first index register
  reg [NENT-1:0] e_need_mask;
  reg [NENT-1:0] e_need_idx;
  reg [NENT-1:0] e_ask;
  reg ask_found;
  reg [1:0] ask_ent;
  reg ask_mask;
  reg [PREG_W-1:0] ask_reg;
  // Records are read in part only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [OP_W-1:0] ask_rec;
  reg [OP_W-1:0] need_rec;
  reg [1:0] need_mop;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    for (i = 0; i < NENT; i = i + 1) begin
      need_rec = e_rec_reg[i*OP_W+:OP_W];
      e_need_mask[i] = ~need_rec[`OJV_OP_VM];
      need_mop = need_rec[`OJV_OP_MOP];
      e_need_idx[i] = need_mop[0];
      e_ask[i] = e_valid_reg[i] & ~e_killed[i] &
          ((e_need_mask[i] & ~e_mask_req_reg[i]) | (e_need_idx[i] & ~e_idx_req_reg[i]));
    end
    ask_found = 1'b0;
    ask_ent   = 2'd0;
    for (i = NENT - 1; i >= 0; i = i - 1) begin
      if (e_ask[i]) begin
        ask_found = 1'b1;
        ask_ent   = i[1:0];
      end
    end
    ask_rec = e_rec_reg[ask_ent*OP_W+:OP_W];
    ask_mask = e_need_mask[ask_ent] & ~e_mask_req_reg[ask_ent];
    ask_reg = ask_mask ? ask_rec[`OJV_OP_VMASK] :
        ask_rec[`OJV_OP_VS2] +
        {{(PREG_W - IR_W) {1'b0}}, first_ir(ask_rec[`OJV_OP_VSTART], ask_rec[`OJV_OP_IEEW])};
  end

  // A store reads its captured images in st instead of the VRF. The image
  // read always goes ahead and lands two cycles later, like a port-A grant.
  wire req_img;
  wire req_grant;

  assign req_img = w_req ? w_store_reg : ask_rec[`OJV_OP_STORE];
  assign req_grant = req_img | pa_req_grant;
  assign pa_req_valid = rst_n & (w_req | ask_found) & ~req_img;
  assign pa_req_reg = w_req ? w_vs2_reg + {{(PREG_W - IR_W) {1'b0}}, w_req_ir_reg} : ask_reg;
  assign img_rd_valid = rst_n & (w_req | ask_found) & req_img;
  assign img_rd_ent = w_req ? w_ent_reg : e_ent_reg[ask_ent*ENT_W+:ENT_W];
  assign img_rd_idx = w_req ? {3'b000, ~w_vm_reg} + w_req_ir_reg :
      ask_mask ? 4'd0 :
      {3'b000, ~ask_rec[`OJV_OP_VM]} + first_ir(
      ask_rec[`OJV_OP_VSTART], ask_rec[`OJV_OP_IEEW]
  );

  // Fill generator start and walker load from entry 0
  wire [OP_W-1:0] e0_rec;
  wire e0_store;
  wire lf_fire;
  wire e0_ready;
  wire w_load;

  assign e0_rec = e_rec_reg[OP_W-1:0];
  assign e0_store = e0_rec[`OJV_OP_STORE];
  assign lf_valid = e_valid_reg[0] & ~e_killed[0] & ~e0_store & ~e_lf_done_reg[0] &
      (~e_need_mask[0] | e_mask_have_reg[0]);
  assign lf_rec = e0_rec;
  assign lf_mask = e_mask_reg[VLEN-1:0];
  assign lf_fire = lf_valid & lf_ready;
  assign e0_ready = e_valid_reg[0] & ~e_killed[0] & e_prep_reg[0] &
      (~e_need_mask[0] | e_mask_have_reg[0]) & (~e_need_idx[0] | e_idx_have_reg[0]);
  assign w_load = e0_ready & w_free & (e0_store | e_lf_done_reg[0] | lf_fire);

  // Landing of port-A data two cycles after the grant
  wire land_valid;
  wire [1:0] land_own;
  wire [ID_W-1:0] land_id;
  wire [1:0] land_buf;
  wire [VLEN-1:0] land_data;
  wire [NGRAN-1:0] land_bad;

  assign land_valid = gp_valid_reg[1];
  assign land_own = gp_own_reg[3:2];
  assign land_id = gp_id_reg[2*ID_W-1:ID_W];
  assign land_buf = gp_ir_reg[3:2];
  assign land_data = gp_img_reg[1] ? img_rd_data : pa_rsp_data;
  assign land_bad = gp_img_reg[1] ? img_rd_bad : {NGRAN{1'b0}};

  // Walker load values
  wire [1:0] load_spc_log;
  wire [ELEM_W-1:0] load_vstart;
  wire [ELEM_W-1:0] load_vsa;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOGB+IR_W-1:0] load_last_bytes;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IR_W-1:0] load_first_ir;
  wire [ELEM_W-1:0] e0_lim;
  wire [ELEM_W-1:0] e0_lim_less;

  assign e0_lim = e_lim_reg[ELEM_W-1:0];
  assign e0_lim_less = e0_lim - 1'b1;
  assign load_spc_log = (e0_rec[`OJV_OP_NF] == 3'd0) ? 2'd2 : (e0_rec[`OJV_OP_NF] == 3'd1) ? 2'd1 : 2'd0;
  assign load_vstart = e0_rec[`OJV_OP_VSTART];
  assign load_vsa = load_vstart & ~((10'd1 << load_spc_log) - 10'd1);
  assign load_last_bytes = e0_lim_less[LOGB+IR_W-1:0] << e0_rec[`OJV_OP_IEEW];
  assign load_first_ir = first_ir(load_vstart, e0_rec[`OJV_OP_IEEW]);

  // Next state
  reg [NENT-1:0] keep;
  reg [VA_W-1:0] run_add;
  reg [VA_W-1:0] seek_add;

  always @* begin
    id_next = pass_take ? id_reg + 1'b1 : id_reg;
    lf_id_next = lf_fire ? e_id_reg[ID_W-1:0] : lf_id_reg;

    // Stride times three for the entry taken last cycle
    prep_valid_next = pass_take;
    prep_id_next = id_reg;
    prep_stride_next = pass_take ? take_stride : prep_stride_reg;

    // Grant pipe
    gp_valid_next = {gp_valid_reg[0], (pa_req_valid & pa_req_grant) | img_rd_valid};
    gp_img_next = {gp_img_reg[0], req_img};
    gp_check_next = {gp_check_reg[0], w_req ? w_check_reg : e_check_reg[ask_ent]};
    gp_own_next = {gp_own_reg[1:0], w_req ? OWN_WALK : (ask_mask ? OWN_MASK : OWN_IDX)};
    gp_id_next = {gp_id_reg[ID_W-1:0], w_req ? w_id_reg : e_id_reg[ask_ent*ID_W+:ID_W]};
    gp_ir_next = {gp_ir_reg[1:0], w_req_ir_reg[1:0]};

    // Entries: updates in place, then the survivors move to the front
    e_valid_next = e_valid_reg & ~e_killed;
    e_prep_next = e_prep_reg;
    e_mask_req_next = e_mask_req_reg;
    e_mask_have_next = e_mask_have_reg;
    e_idx_req_next = e_idx_req_reg;
    e_idx_have_next = e_idx_have_reg;
    e_lf_done_next = e_lf_done_reg;
    e_stride3_next = e_stride3_reg;
    e_mask_next = e_mask_reg;
    e_idx_next = e_idx_reg;
    e_check_next = e_check_reg;
    e_mask_bad_next = e_mask_bad_reg;
    e_idx_bad_next = e_idx_bad_reg;
    if (lf_fire) begin
      e_lf_done_next[0] = 1'b1;
    end
    if (w_load) begin
      e_valid_next[0] = 1'b0;
    end
    if ((w_req | ask_found) && req_grant && !w_req) begin
      if (ask_mask) begin
        e_mask_req_next[ask_ent] = 1'b1;
      end else begin
        e_idx_req_next[ask_ent] = 1'b1;
      end
    end
    for (i = 0; i < NENT; i = i + 1) begin
      if (land_valid && (land_own != OWN_WALK) && (e_id_reg[i*ID_W+:ID_W] == land_id)) begin
        if (land_own == OWN_MASK) begin
          e_mask_have_next[i] = 1'b1;
          e_mask_next[i*VLEN+:VLEN] = land_data;
          e_mask_bad_next[i*NGRAN+:NGRAN] = land_bad;
        end else begin
          e_idx_have_next[i] = 1'b1;
          e_idx_next[i*VLEN+:VLEN] = land_data;
          e_idx_bad_next[i*NGRAN+:NGRAN] = land_bad;
        end
      end
      if (prep_valid_reg && (e_id_reg[i*ID_W+:ID_W] == prep_id_reg)) begin
        e_prep_next[i] = 1'b1;
        e_stride3_next[i*VA_W+:VA_W] = prep_stride_reg + {prep_stride_reg[VA_W-2:0], 1'b0};
      end
    end

    keep = e_valid_next;
    e_valid_next = {NENT{1'b0}};
    e_id_next = e_id_reg;
    e_rec_next = e_rec_reg;
    e_ent_next = e_ent_reg;
    e_lim_next = e_lim_reg;
    e_stride_next = e_stride_reg;
    n = 0;
    for (i = 0; i < NENT; i = i + 1) begin
      if (keep[i]) begin
        e_valid_next[n] = 1'b1;
        e_prep_next[n] = e_prep_next[i];
        e_mask_req_next[n] = e_mask_req_next[i];
        e_mask_have_next[n] = e_mask_have_next[i];
        e_idx_req_next[n] = e_idx_req_next[i];
        e_idx_have_next[n] = e_idx_have_next[i];
        e_lf_done_next[n] = e_lf_done_next[i];
        e_id_next[n*ID_W+:ID_W] = e_id_reg[i*ID_W+:ID_W];
        e_rec_next[n*OP_W+:OP_W] = e_rec_reg[i*OP_W+:OP_W];
        e_ent_next[n*ENT_W+:ENT_W] = e_ent_reg[i*ENT_W+:ENT_W];
        e_lim_next[n*ELEM_W+:ELEM_W] = e_lim_reg[i*ELEM_W+:ELEM_W];
        e_stride_next[n*VA_W+:VA_W] = e_stride_reg[i*VA_W+:VA_W];
        e_stride3_next[n*VA_W+:VA_W] = e_stride3_next[i*VA_W+:VA_W];
        e_mask_next[n*VLEN+:VLEN] = e_mask_next[i*VLEN+:VLEN];
        e_idx_next[n*VLEN+:VLEN] = e_idx_next[i*VLEN+:VLEN];
        e_check_next[n] = e_check_reg[i];
        e_mask_bad_next[n*NGRAN+:NGRAN] = e_mask_bad_next[i*NGRAN+:NGRAN];
        e_idx_bad_next[n*NGRAN+:NGRAN] = e_idx_bad_next[i*NGRAN+:NGRAN];
        n = n + 1;
      end
    end
    if (pass_take) begin
      e_valid_next[n] = 1'b1;
      e_prep_next[n] = 1'b0;
      e_mask_req_next[n] = 1'b0;
      e_mask_have_next[n] = 1'b0;
      e_idx_req_next[n] = 1'b0;
      e_idx_have_next[n] = 1'b0;
      e_lf_done_next[n] = 1'b0;
      e_id_next[n*ID_W+:ID_W] = id_reg;
      e_rec_next[n*OP_W+:OP_W] = pass_rec;
      e_ent_next[n*ENT_W+:ENT_W] = pass_ent;
      e_lim_next[n*ELEM_W+:ELEM_W] = (pass_rec[`OJV_OP_STORE] &&
          (pass_limit < pass_rec[`OJV_OP_EVL])) ? pass_limit : pass_rec[`OJV_OP_EVL];
      e_stride_next[n*VA_W+:VA_W] = take_stride;
      e_check_next[n] = pass_check;
    end

    // Walker
    w_valid_next = w_valid_reg & ~w_killed & ~(w_fire & group_last);
    w_seek_next = w_seek_reg;
    w_abort_next = w_abort_reg;
    w_have_next = w_have_reg;
    w_id_next = w_id_reg;
    w_ent_next = w_ent_reg;
    w_tag_next = w_tag_reg;
    w_store_next = w_store_reg;
    w_fof_next = w_fof_reg;
    w_ord_next = w_ord_reg;
    w_window_next = w_window_reg;
    w_indexed_next = w_indexed_reg;
    w_nf_next = w_nf_reg;
    w_eew_next = w_eew_reg;
    w_ieew_next = w_ieew_reg;
    w_demul_next = w_demul_reg;
    w_vm_next = w_vm_reg;
    w_vd_next = w_vd_reg;
    w_vs2_next = w_vs2_reg;
    w_vstart_next = w_vstart_reg;
    w_lim_next = w_lim_reg;
    w_base_next = w_base_reg;
    w_stride_next = w_stride_reg;
    w_stride3_next = w_stride3_reg;
    w_run_next = w_run_reg;
    w_seg_next = w_seg_reg;
    w_half_next = w_half_reg;
    w_seek_bit_next = w_seek_bit_reg;
    w_req_ir_next = w_req_ir_reg;
    w_last_ir_next = w_last_ir_reg;
    w_mask_next = w_mask_reg;
    w_buf_next = w_buf_reg;
    w_check_next = w_check_reg;
    w_poison_done_next = w_poison_done_reg;
    w_mask_bad_next = w_mask_bad_reg;
    w_buf_bad_next = w_buf_bad_reg;

    // Start segment of a strided pass that resumes: vstart x stride, one bit per cycle
    seek_add = w_seg_reg[w_seek_bit_reg] ? (w_stride_reg << w_seek_bit_reg) : {VA_W{1'b0}};
    run_add = group_end ? (w_stride_reg << spc_log) : {VA_W{1'b0}};
    if (w_seek_reg) begin
      w_run_next = w_run_reg + seek_add;
      w_seek_bit_next = w_seek_bit_reg + 1'b1;
      w_seek_next = (w_seek_bit_reg != SEEK_LAST[3:0]);
    end else if (w_fire && !group_last) begin
      w_run_next  = w_run_reg + run_add;
      w_half_next = w_nf_reg[2] & ~w_half_reg;
      if (group_end) begin
        w_seg_next = next_seg;
        if (next_ir != cur_ir) begin
          w_have_next[cur_ir[1:0]] = 1'b0;
        end
      end
    end
    if (abort_valid && w_valid_reg && !w_store_reg && (abort_tag == w_tag_reg)) begin
      w_abort_next = 1'b1;
    end
    if (w_req && req_grant) begin
      w_req_ir_next = w_req_ir_reg + 1'b1;
    end
    if (land_valid && (land_own == OWN_WALK) && w_valid_reg && (land_id == w_id_reg)) begin
      w_have_next[land_buf] = 1'b1;
      w_buf_next[land_buf*VLEN+:VLEN] = land_data;
      w_buf_bad_next[land_buf*NGRAN+:NGRAN] = land_bad;
    end

    // Lowest poisoned segment of a check pass, once per pass
    poison_valid_next = w_fire & w_check_reg & ~w_poison_done_reg & (|g_poison);
    poison_ent_next   = w_ent_reg;
    poison_elem_next  = poison_lane_elem;
    if (poison_valid_next) begin
      w_poison_done_next = 1'b1;
    end

    // Only the image reads of a perform pass are reported; a check pass
    // traps on the poisoned element instead
    img_err_next = land_valid & gp_img_reg[1] & ~gp_check_reg[1] & (|img_rd_bad);

    if (w_load) begin
      w_valid_next = 1'b1;
      w_abort_next = 1'b0;
      w_id_next = e_id_reg[ID_W-1:0];
      w_ent_next = e_ent_reg[ENT_W-1:0];
      w_tag_next = e0_rec[`OJV_OP_TAG];
      w_store_next = e0_store;
      w_fof_next = ~e0_store & (e0_rec[`OJV_OP_MOP] == `OJV_MOP_UNIT) &
          (e0_rec[`OJV_OP_UMOP] == `OJV_UMOP_FOF);
      w_ord_next = (e0_rec[`OJV_OP_MOP] == `OJV_MOP_IDXO);
      w_window_next = (e0_rec[`OJV_OP_MOP] == `OJV_MOP_IDXU);
      w_indexed_next = indexed_op(e0_rec[`OJV_OP_MOP]);
      w_nf_next = e0_rec[`OJV_OP_NF];
      w_eew_next = e0_rec[`OJV_OP_EEW];
      w_ieew_next = e0_rec[`OJV_OP_IEEW];
      w_demul_next = e0_rec[`OJV_OP_DEMUL];
      w_vm_next = e0_rec[`OJV_OP_VM];
      w_vd_next = e0_rec[`OJV_OP_VD];
      w_vs2_next = e0_rec[`OJV_OP_VS2];
      w_vstart_next = load_vstart;
      w_lim_next = e0_lim;
      w_base_next = e0_rec[`OJV_OP_BASE];
      w_stride_next = e_stride_reg[VA_W-1:0];
      w_stride3_next = e_stride3_reg[VA_W-1:0];
      w_run_next = e0_rec[`OJV_OP_BASE];
      w_seg_next = {1'b0, load_vsa};
      w_half_next = 1'b0;
      w_seek_next = ~indexed_op(e0_rec[`OJV_OP_MOP]) & (load_vsa != {ELEM_W{1'b0}});
      w_seek_bit_next = 4'd0;
      w_req_ir_next = load_first_ir + 1'b1;
      w_last_ir_next = load_last_bytes[LOGB+IR_W-1:LOGB];
      w_mask_next = e_mask_reg[VLEN-1:0];
      w_have_next = {{(NBUF - 1) {1'b0}}, 1'b1} << load_first_ir[1:0];
      w_buf_next[load_first_ir[1:0]*VLEN+:VLEN] = e_idx_reg[VLEN-1:0];
      w_check_next = e_check_reg[0];
      w_poison_done_next = 1'b0;
      w_mask_bad_next = e_mask_bad_reg[NGRAN-1:0];
      w_buf_bad_next[load_first_ir[1:0]*NGRAN+:NGRAN] = e_idx_bad_reg[NGRAN-1:0];
    end

    // Destination info of an indexed load as it starts walking
    ri_valid_next = w_load & ~e0_store & indexed_op(e0_rec[`OJV_OP_MOP]);
    ri_rec_next   = w_load ? e0_rec : ri_rec_reg;
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg       <= {NENT{1'b0}};
      e_prep_reg        <= {NENT{1'b0}};
      e_mask_req_reg    <= {NENT{1'b0}};
      e_mask_have_reg   <= {NENT{1'b0}};
      e_idx_req_reg     <= {NENT{1'b0}};
      e_idx_have_reg    <= {NENT{1'b0}};
      e_lf_done_reg     <= {NENT{1'b0}};
      e_id_reg          <= {NENT * ID_W{1'b0}};
      id_reg            <= {ID_W{1'b0}};
      lf_id_reg         <= {ID_W{1'b0}};
      prep_valid_reg    <= 1'b0;
      prep_id_reg       <= {ID_W{1'b0}};
      gp_valid_reg      <= 2'b00;
      gp_own_reg        <= 4'd0;
      gp_id_reg         <= {2 * ID_W{1'b0}};
      gp_ir_reg         <= 4'd0;
      gp_img_reg        <= 2'b00;
      gp_check_reg      <= 2'b00;
      w_valid_reg       <= 1'b0;
      w_seek_reg        <= 1'b0;
      w_abort_reg       <= 1'b0;
      w_have_reg        <= {NBUF{1'b0}};
      w_id_reg          <= {ID_W{1'b0}};
      w_seg_reg         <= {SEG_W{1'b0}};
      w_half_reg        <= 1'b0;
      w_seek_bit_reg    <= 4'd0;
      w_req_ir_reg      <= {IR_W{1'b0}};
      w_last_ir_reg     <= {IR_W{1'b0}};
      ri_valid_reg      <= 1'b0;
      w_poison_done_reg <= 1'b0;
      poison_valid_reg  <= 1'b0;
      img_err_reg       <= 1'b0;
    end else begin
      e_valid_reg       <= e_valid_next;
      e_prep_reg        <= e_prep_next;
      e_mask_req_reg    <= e_mask_req_next;
      e_mask_have_reg   <= e_mask_have_next;
      e_idx_req_reg     <= e_idx_req_next;
      e_idx_have_reg    <= e_idx_have_next;
      e_lf_done_reg     <= e_lf_done_next;
      e_id_reg          <= e_id_next;
      id_reg            <= id_next;
      lf_id_reg         <= lf_id_next;
      prep_valid_reg    <= prep_valid_next;
      prep_id_reg       <= prep_id_next;
      gp_valid_reg      <= gp_valid_next;
      gp_own_reg        <= gp_own_next;
      gp_id_reg         <= gp_id_next;
      gp_ir_reg         <= gp_ir_next;
      gp_img_reg        <= gp_img_next;
      gp_check_reg      <= gp_check_next;
      w_valid_reg       <= w_valid_next;
      w_seek_reg        <= w_seek_next;
      w_abort_reg       <= w_abort_next;
      w_have_reg        <= w_have_next;
      w_id_reg          <= w_id_next;
      w_seg_reg         <= w_seg_next;
      w_half_reg        <= w_half_next;
      w_seek_bit_reg    <= w_seek_bit_next;
      w_req_ir_reg      <= w_req_ir_next;
      w_last_ir_reg     <= w_last_ir_next;
      ri_valid_reg      <= ri_valid_next;
      w_poison_done_reg <= w_poison_done_next;
      poison_valid_reg  <= poison_valid_next;
      img_err_reg       <= img_err_next;
    end
  end

  // Datapath registers, not reset
  always @(posedge clk) begin
    e_rec_reg       <= e_rec_next;
    e_ent_reg       <= e_ent_next;
    e_lim_reg       <= e_lim_next;
    e_stride_reg    <= e_stride_next;
    e_stride3_reg   <= e_stride3_next;
    e_mask_reg      <= e_mask_next;
    e_idx_reg       <= e_idx_next;
    e_check_reg     <= e_check_next;
    e_mask_bad_reg  <= e_mask_bad_next;
    e_idx_bad_reg   <= e_idx_bad_next;
    prep_stride_reg <= prep_stride_next;
    w_ent_reg       <= w_ent_next;
    w_tag_reg       <= w_tag_next;
    w_store_reg     <= w_store_next;
    w_fof_reg       <= w_fof_next;
    w_ord_reg       <= w_ord_next;
    w_window_reg    <= w_window_next;
    w_indexed_reg   <= w_indexed_next;
    w_nf_reg        <= w_nf_next;
    w_eew_reg       <= w_eew_next;
    w_ieew_reg      <= w_ieew_next;
    w_demul_reg     <= w_demul_next;
    w_vm_reg        <= w_vm_next;
    w_vd_reg        <= w_vd_next;
    w_vs2_reg       <= w_vs2_next;
    w_vstart_reg    <= w_vstart_next;
    w_lim_reg       <= w_lim_next;
    w_base_reg      <= w_base_next;
    w_stride_reg    <= w_stride_next;
    w_stride3_reg   <= w_stride3_next;
    w_run_reg       <= w_run_next;
    w_mask_reg      <= w_mask_next;
    w_buf_reg       <= w_buf_next;
    w_check_reg     <= w_check_next;
    w_mask_bad_reg  <= w_mask_bad_next;
    w_buf_bad_reg   <= w_buf_bad_next;
    poison_ent_reg  <= poison_ent_next;
    poison_elem_reg <= poison_elem_next;
    ri_rec_reg      <= ri_rec_next;
  end

  // Destination info
  assign ri_valid = ri_valid_reg & ~(kill_valid & kill_mask[ri_rec_reg[`OJV_OP_TAG]]);
  assign ri_tag = ri_rec_reg[`OJV_OP_TAG];
  assign ri_vd = ri_rec_reg[`OJV_OP_VD];
  assign ri_vdold = ri_rec_reg[`OJV_OP_VDOLD];
  assign ri_eew = ri_rec_reg[`OJV_OP_EEW];
  assign ri_demul = ri_rec_reg[`OJV_OP_DEMUL];
  assign ri_nregs = ri_rec_reg[`OJV_OP_NREGS];

  // Address pipe
  wire pipe_busy;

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
      .g_valid    (w_fire & ((|g_pv) | group_last)),
      .g_ready    (adv),
      .g_last     (group_last),
      .g_id       (w_id_reg),
      .g_ent      (w_ent_reg),
      .g_tag      (w_tag_reg),
      .g_store    (w_store_reg),
      .g_fof      (w_fof_reg),
      .g_ord      (w_ord_reg),
      .g_window   (w_window_reg),
      .g_vd       (w_vd_reg),
      .g_eew      (w_eew_reg),
      .g_y        (w_indexed_reg ? w_base_reg : w_run_reg),
      .g_pv       (g_pv),
      .g_seg      (g_seg),
      .g_x        (g_x),
      .g_foff     (g_foff),
      .g_rel      (g_rel),
      .g_rby      (g_rby),
      .lf_busy    (lf_busy),
      .lf_id      (lf_id_reg),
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

  assign busy = (|e_valid_reg) | w_valid_reg | pipe_busy | ri_valid_reg;

  // Reports; a check pass of a killed store reports nothing
  assign poison_valid = poison_valid_reg & ~(kill_valid & kill_ent[poison_ent_reg]);
  assign poison_ent = poison_ent_reg;
  assign poison_elem = poison_elem_reg;
  assign img_err_valid = img_err_reg;
  assign walk_busy = w_valid_reg;

endmodule
