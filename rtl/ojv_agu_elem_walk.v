// Walker of the AGU element engine
//
// We load a pass from setup entry 0 and walk its field elements in segment
// order, four lane slots per group, handing each group to the address pipe.
// The later index registers of the pass are read into four buffers ahead of
// the walk. A lane whose mask bit or index comes from a bad image granule is
// dropped, and a check pass reports its lowest poisoned segment once.

`include "ojv_defs.vh"
module ojv_agu_elem_walk #(
    parameter VLEN    = 512,
    parameter NUM_OPS = 8
) (
    input wire clk,
    input wire rst_n,

    // Kill and abort
    input wire                     kill_valid,
    input wire [      NUM_OPS-1:0] kill_ent,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,
    input wire                     abort_valid,
    input wire [   `OJV_TAG_W-1:0] abort_tag,

    // Entry 0 from setup
    output wire                        walk_free,
    input  wire                        head_load,
    input  wire [                 2:0] head_id,
    input  wire [ $clog2(NUM_OPS)-1:0] head_ent,
    input  wire [       `OJV_OP_W-1:0] head_rec,
    input  wire [     `OJV_ELEM_W-1:0] head_lim,
    input  wire [       `OJV_VA_W-1:0] head_stride,
    input  wire [       `OJV_VA_W-1:0] head_stride3,
    input  wire [            VLEN-1:0] head_mask,
    input  wire [            VLEN-1:0] head_idx,
    input  wire                        head_check,
    input  wire [VLEN/`OJV_GRAN_W-1:0] head_mask_bad,
    input  wire [VLEN/`OJV_GRAN_W-1:0] head_idx_bad,

    // Index reads of the walking pass
    output wire                        walk_rd_valid,
    input  wire                        walk_rd_grant,
    output wire                        walk_rd_store,
    output wire [     `OJV_PREG_W-1:0] walk_rd_reg,
    output wire [ $clog2(NUM_OPS)-1:0] walk_rd_ent,
    output wire [                 3:0] walk_rd_idx,
    output wire                        walk_rd_check,
    output wire [                 2:0] walk_rd_id,
    output wire [                 1:0] walk_rd_buf,
    input  wire                        walk_land_valid,
    input  wire [                 2:0] walk_land_id,
    input  wire [                 1:0] walk_land_buf,
    input  wire [            VLEN-1:0] walk_land_data,
    input  wire [VLEN/`OJV_GRAN_W-1:0] walk_land_bad,

    // Poisoned element of a check pass
    output wire                       poison_valid,
    output wire [$clog2(NUM_OPS)-1:0] poison_ent,
    output wire [    `OJV_ELEM_W-1:0] poison_elem,

    // Destination info of indexed loads for wb
    output wire                   ri_valid,
    output wire [ `OJV_TAG_W-1:0] ri_tag,
    output wire [`OJV_PREG_W-1:0] ri_vd,
    output wire [`OJV_PREG_W-1:0] ri_vdold,
    output wire [            1:0] ri_eew,
    output wire [            1:0] ri_demul,
    output wire [            3:0] ri_nregs,

    // Group to the address pipe
    output wire                        g_valid,
    input  wire                        g_ready,
    output wire                        g_last,
    output wire [                 2:0] g_id,
    output wire [ $clog2(NUM_OPS)-1:0] g_ent,
    output wire [      `OJV_TAG_W-1:0] g_tag,
    output wire                        g_store,
    output wire                        g_fof,
    output wire                        g_ord,
    output wire                        g_window,
    output wire [     `OJV_PREG_W-1:0] g_vd,
    output wire [                 1:0] g_eew,
    output wire [       `OJV_VA_W-1:0] g_y,
    output wire [                 3:0] g_pv,
    output wire [   4*`OJV_ELEM_W-1:0] g_seg,
    output wire [     4*`OJV_VA_W-1:0] g_x,
    output wire [4*$clog2(VLEN/8)-1:0] g_foff,
    output wire [                11:0] g_rel,
    output wire [4*$clog2(VLEN/8)-1:0] g_rby,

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
  localparam NBUF = 4;
  localparam LANES = 4;
  localparam SEG_W = ELEM_W + 1;
  localparam IR_W = 4;
  localparam SEEK_LAST = ELEM_W - 1;
  localparam NGRAN = VLEN / `OJV_GRAN_W;
  localparam GRAN_W = $clog2(NGRAN);

  integer k;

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

  // Walker
  reg                   w_valid_reg;
  reg                   w_valid_next;
  reg                   w_seek_reg;
  reg                   w_seek_next;
  reg                   w_abort_reg;
  reg                   w_abort_next;
  reg  [      NBUF-1:0] w_have_reg;
  reg  [      NBUF-1:0] w_have_next;
  reg  [      ID_W-1:0] w_id_reg;
  reg  [      ID_W-1:0] w_id_next;
  reg  [     ENT_W-1:0] w_ent_reg;
  reg  [     ENT_W-1:0] w_ent_next;
  reg  [     TAG_W-1:0] w_tag_reg;
  reg  [     TAG_W-1:0] w_tag_next;
  reg                   w_store_reg;
  reg                   w_store_next;
  reg                   w_fof_reg;
  reg                   w_fof_next;
  reg                   w_ord_reg;
  reg                   w_ord_next;
  reg                   w_window_reg;
  reg                   w_window_next;
  reg                   w_indexed_reg;
  reg                   w_indexed_next;
  reg  [           2:0] w_nf_reg;
  reg  [           2:0] w_nf_next;
  reg  [           1:0] w_eew_reg;
  reg  [           1:0] w_eew_next;
  reg  [           1:0] w_ieew_reg;
  reg  [           1:0] w_ieew_next;
  reg  [           1:0] w_demul_reg;
  reg  [           1:0] w_demul_next;
  reg                   w_vm_reg;
  reg                   w_vm_next;
  reg  [    PREG_W-1:0] w_vd_reg;
  reg  [    PREG_W-1:0] w_vd_next;
  reg  [    PREG_W-1:0] w_vs2_reg;
  reg  [    PREG_W-1:0] w_vs2_next;
  reg  [    ELEM_W-1:0] w_vstart_reg;
  reg  [    ELEM_W-1:0] w_vstart_next;
  reg  [    ELEM_W-1:0] w_lim_reg;
  reg  [    ELEM_W-1:0] w_lim_next;
  reg  [      VA_W-1:0] w_base_reg;
  reg  [      VA_W-1:0] w_base_next;
  reg  [      VA_W-1:0] w_stride_reg;
  reg  [      VA_W-1:0] w_stride_next;
  reg  [      VA_W-1:0] w_stride3_reg;
  reg  [      VA_W-1:0] w_stride3_next;
  reg  [      VA_W-1:0] w_run_reg;
  reg  [      VA_W-1:0] w_run_next;
  reg  [     SEG_W-1:0] w_seg_reg;
  reg  [     SEG_W-1:0] w_seg_next;
  reg                   w_half_reg;
  reg                   w_half_next;
  reg  [           3:0] w_seek_bit_reg;
  reg  [           3:0] w_seek_bit_next;
  reg  [      IR_W-1:0] w_req_ir_reg;
  reg  [      IR_W-1:0] w_req_ir_next;
  reg  [      IR_W-1:0] w_last_ir_reg;
  reg  [      IR_W-1:0] w_last_ir_next;
  reg  [      VLEN-1:0] w_mask_reg;
  reg  [      VLEN-1:0] w_mask_next;
  reg  [ NBUF*VLEN-1:0] w_buf_reg;
  reg  [ NBUF*VLEN-1:0] w_buf_next;

  // Bad granules of the images behind the mask and index buffers
  reg                   w_check_reg;
  reg                   w_check_next;
  reg                   w_poison_done_reg;
  reg                   w_poison_done_next;
  reg  [     NGRAN-1:0] w_mask_bad_reg;
  reg  [     NGRAN-1:0] w_mask_bad_next;
  reg  [NBUF*NGRAN-1:0] w_buf_bad_reg;
  reg  [NBUF*NGRAN-1:0] w_buf_bad_next;

  // Poison report
  reg                   poison_valid_reg;
  reg                   poison_valid_next;
  reg  [     ENT_W-1:0] poison_ent_reg;
  reg  [     ENT_W-1:0] poison_ent_next;
  reg  [    ELEM_W-1:0] poison_elem_reg;
  reg  [    ELEM_W-1:0] poison_elem_next;

  // Destination info register
  reg                   ri_valid_reg;
  reg                   ri_valid_next;
  reg  [      OP_W-1:0] ri_rec_reg;
  reg  [      OP_W-1:0] ri_rec_next;

  wire                  w_killed;

  assign w_killed = kill_hit(kill_valid, kill_ent, kill_mask, w_store_reg, w_ent_reg, w_tag_reg);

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
  wire [VLEN-1:0] idx_win;
  wire [LANES-1:0] mask_win;
  wire [NGRAN-1:0] idx_bad_win;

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
  assign w_fire = w_valid_reg & ~w_killed & ~w_seek_reg & g_ready & idx_ready;
  assign walk_free = ~w_valid_reg | w_killed | (w_fire & group_last);
  assign mask_shift = w_mask_reg >> w_seg_reg;
  assign idx_win = w_buf_reg[cur_ir[1:0]*VLEN+:VLEN] >> {cur_bytes[LOGB-1:0], 3'b000};
  assign mask_win = mask_shift[LANES-1:0];
  assign idx_bad_win = w_buf_bad_reg[cur_ir[1:0]*NGRAN+:NGRAN];

  // Lane slots of the group
  reg [LANES-1:0] lane_pv;
  reg [LANES-1:0] lane_poison;
  reg [LANES*ELEM_W-1:0] lane_segs;
  reg [LANES*VA_W-1:0] lane_x;
  reg [LANES*LOGB-1:0] lane_foff;
  reg [LANES*3-1:0] lane_rel;
  reg [LANES*LOGB-1:0] lane_rby;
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
      lane_poison[k] = lane_live & (lane_mask_bad | (lane_idx_bad & lane_active));
      lane_pv[k] = lane_live & lane_active & ~lane_poison[k];
      lane_segs[k*ELEM_W+:ELEM_W] = lane_seg[ELEM_W-1:0];
      lane_x[k*VA_W+:VA_W] = w_indexed_reg ? lane_idx : lane_mult;
      lane_foff[k*LOGB+:LOGB] = {lane_field, 3'b000} >> (2'd3 - w_eew_reg);
      lane_rel[k*3+:3] = lane_fsh + lane_bytes[LOGB+2:LOGB];
      lane_rby[k*LOGB+:LOGB] = lane_bytes[LOGB-1:0];
    end
  end

  // Lowest poisoned lane of the group
  reg [ELEM_W-1:0] poison_lane_elem;

  always @* begin
    poison_lane_elem = lane_segs[ELEM_W-1:0];
    for (k = LANES - 1; k >= 0; k = k - 1) begin
      if (lane_poison[k]) begin
        poison_lane_elem = lane_segs[k*ELEM_W+:ELEM_W];
      end
    end
  end

  // Index reads of the walking pass run ahead of the walk
  wire [IR_W:0] idx_ahead;
  wire w_req;

  assign idx_ahead = {1'b0, cur_ir} + NBUF;
  assign w_req = w_valid_reg & ~w_killed & w_indexed_reg & ~w_abort_reg &
      (w_req_ir_reg <= w_last_ir_reg) & ({1'b0, w_req_ir_reg} < idx_ahead);

  assign walk_rd_valid = w_req;
  assign walk_rd_store = w_store_reg;
  assign walk_rd_reg = w_vs2_reg + {{(PREG_W - IR_W) {1'b0}}, w_req_ir_reg};
  assign walk_rd_ent = w_ent_reg;
  assign walk_rd_idx = {3'b000, ~w_vm_reg} + w_req_ir_reg;
  assign walk_rd_check = w_check_reg;
  assign walk_rd_id = w_id_reg;
  assign walk_rd_buf = w_req_ir_reg[1:0];

  // Walker load values
  wire head_store;
  wire [1:0] load_spc_log;
  wire [ELEM_W-1:0] load_vstart;
  wire [ELEM_W-1:0] load_vsa;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOGB+IR_W-1:0] load_last_bytes;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [IR_W-1:0] load_first_ir;
  wire [ELEM_W-1:0] head_lim_less;

  assign head_store = head_rec[`OJV_OP_STORE];
  assign head_lim_less = head_lim - 1'b1;
  assign load_spc_log = (head_rec[`OJV_OP_NF] == 3'd0) ? 2'd2 :
      (head_rec[`OJV_OP_NF] == 3'd1) ? 2'd1 : 2'd0;
  assign load_vstart = head_rec[`OJV_OP_VSTART];
  assign load_vsa = load_vstart & ~((10'd1 << load_spc_log) - 10'd1);
  // A pass with limit 0 (a store trapped at element 0) reads no index ahead;
  // lim - 1 would wrap and send the read-ahead past the op's own images
  assign load_last_bytes = (head_lim == {ELEM_W{1'b0}}) ? {(LOGB + IR_W) {1'b0}} :
      head_lim_less[LOGB+IR_W-1:0] << head_rec[`OJV_OP_IEEW];
  assign load_first_ir = first_ir(load_vstart, head_rec[`OJV_OP_IEEW]);

  // Next state
  reg [VA_W-1:0] run_add;
  reg [VA_W-1:0] seek_add;

  always @* begin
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
    if (w_req && walk_rd_grant) begin
      w_req_ir_next = w_req_ir_reg + 1'b1;
    end
    if (walk_land_valid && w_valid_reg && (walk_land_id == w_id_reg)) begin
      w_have_next[walk_land_buf] = 1'b1;
      w_buf_next[walk_land_buf*VLEN+:VLEN] = walk_land_data;
      w_buf_bad_next[walk_land_buf*NGRAN+:NGRAN] = walk_land_bad;
    end

    // Lowest poisoned segment of a check pass, once per pass
    poison_valid_next = w_fire & w_check_reg & ~w_poison_done_reg & (|lane_poison);
    poison_ent_next   = w_ent_reg;
    poison_elem_next  = poison_lane_elem;
    if (poison_valid_next) begin
      w_poison_done_next = 1'b1;
    end

    if (head_load) begin
      w_valid_next = 1'b1;
      w_abort_next = 1'b0;
      w_id_next = head_id;
      w_ent_next = head_ent;
      w_tag_next = head_rec[`OJV_OP_TAG];
      w_store_next = head_store;
      w_fof_next = ~head_store & (head_rec[`OJV_OP_MOP] == `OJV_MOP_UNIT) &
          (head_rec[`OJV_OP_UMOP] == `OJV_UMOP_FOF);
      w_ord_next = (head_rec[`OJV_OP_MOP] == `OJV_MOP_IDXO);
      w_window_next = (head_rec[`OJV_OP_MOP] == `OJV_MOP_IDXU);
      w_indexed_next = indexed_op(head_rec[`OJV_OP_MOP]);
      w_nf_next = head_rec[`OJV_OP_NF];
      w_eew_next = head_rec[`OJV_OP_EEW];
      w_ieew_next = head_rec[`OJV_OP_IEEW];
      w_demul_next = head_rec[`OJV_OP_DEMUL];
      w_vm_next = head_rec[`OJV_OP_VM];
      w_vd_next = head_rec[`OJV_OP_VD];
      w_vs2_next = head_rec[`OJV_OP_VS2];
      w_vstart_next = load_vstart;
      w_lim_next = head_lim;
      w_base_next = head_rec[`OJV_OP_BASE];
      w_stride_next = head_stride;
      w_stride3_next = head_stride3;
      w_run_next = head_rec[`OJV_OP_BASE];
      w_seg_next = {1'b0, load_vsa};
      w_half_next = 1'b0;
      w_seek_next = ~indexed_op(head_rec[`OJV_OP_MOP]) & (load_vsa != {ELEM_W{1'b0}});
      w_seek_bit_next = 4'd0;
      w_req_ir_next = load_first_ir + 1'b1;
      w_last_ir_next = load_last_bytes[LOGB+IR_W-1:LOGB];
      w_mask_next = head_mask;
      w_have_next = {{(NBUF - 1) {1'b0}}, 1'b1} << load_first_ir[1:0];
      w_buf_next[load_first_ir[1:0]*VLEN+:VLEN] = head_idx;
      w_check_next = head_check;
      w_poison_done_next = 1'b0;
      w_mask_bad_next = head_mask_bad;
      w_buf_bad_next[load_first_ir[1:0]*NGRAN+:NGRAN] = head_idx_bad;
    end

    // Destination info of an indexed load as it starts walking
    ri_valid_next = head_load & ~head_store & indexed_op(head_rec[`OJV_OP_MOP]);
    ri_rec_next   = head_load ? head_rec : ri_rec_reg;
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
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
    end else begin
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
    end
  end

  // Datapath registers, not reset
  always @(posedge clk) begin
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

  // Group to the address pipe
  assign g_valid = w_fire & ((|lane_pv) | group_last);
  assign g_last = group_last;
  assign g_id = w_id_reg;
  assign g_ent = w_ent_reg;
  assign g_tag = w_tag_reg;
  assign g_store = w_store_reg;
  assign g_fof = w_fof_reg;
  assign g_ord = w_ord_reg;
  assign g_window = w_window_reg;
  assign g_vd = w_vd_reg;
  assign g_eew = w_eew_reg;
  assign g_y = w_indexed_reg ? w_base_reg : w_run_reg;
  assign g_pv = lane_pv;
  assign g_seg = lane_segs;
  assign g_x = lane_x;
  assign g_foff = lane_foff;
  assign g_rel = lane_rel;
  assign g_rby = lane_rby;

  // Destination info
  assign ri_valid = ri_valid_reg & ~(kill_valid & kill_mask[ri_rec_reg[`OJV_OP_TAG]]);
  assign ri_tag = ri_rec_reg[`OJV_OP_TAG];
  assign ri_vd = ri_rec_reg[`OJV_OP_VD];
  assign ri_vdold = ri_rec_reg[`OJV_OP_VDOLD];
  assign ri_eew = ri_rec_reg[`OJV_OP_EEW];
  assign ri_demul = ri_rec_reg[`OJV_OP_DEMUL];
  assign ri_nregs = ri_rec_reg[`OJV_OP_NREGS];

  // A check pass of a killed store reports nothing
  assign poison_valid = poison_valid_reg & ~(kill_valid & kill_ent[poison_ent_reg]);
  assign poison_ent = poison_ent_reg;
  assign poison_elem = poison_elem_reg;

  assign busy = w_valid_reg | ri_valid_reg;
  assign walk_busy = w_valid_reg;

endmodule
