// Contiguous pass engine of the AGU
//
// We turn each unit-stride, whole-register or mask pass into an image of its
// active bytes, shift that image into line order and priority-encode every
// line once, so the walker only has to pick the next non-empty line each
// cycle. Setup is an elastic pipeline of up to four ops behind the walker, so
// the first line of one op follows the last line of the previous op directly.

`include "ojv_defs.vh"
module ojv_agu_contig #(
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

    // Mask from the VRF (loads) through the port-A arbiter
    output wire                   pa_req_valid,
    output wire [`OJV_PREG_W-1:0] pa_req_reg,
    input  wire                   pa_req_grant,
    input  wire                   pa_rsp_valid,
    input  wire [       VLEN-1:0] pa_rsp_data,

    // Mask from st's image 0 (store perform passes)
    output wire                        img_rd_valid,
    output wire [ $clog2(NUM_OPS)-1:0] img_rd_ent,
    output wire [                 3:0] img_rd_idx,
    input  wire [            VLEN-1:0] img_rd_data,
    input  wire [VLEN/`OJV_GRAN_W-1:0] img_rd_bad,
    output wire                        img_err_valid,

    // Line stream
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

    // Fills
    output wire                   fl_valid,
    input  wire                   fl_ready,
    output wire [ `OJV_TAG_W-1:0] fl_tag,
    output wire [`OJV_PREG_W-1:0] fl_reg,
    output wire [     VLEN/8-1:0] fl_bmask,

    // Pipeline state for the checker
    output wire [2:0] setup_count,
    output wire       setup_overrun,
    output wire       walk_busy
);

  localparam VLENB = VLEN / 8;
  localparam LOGB = $clog2(VLENB);
  localparam ENT_W = $clog2(NUM_OPS);
  localparam TAG_W = `OJV_TAG_W;
  localparam ELEM_W = `OJV_ELEM_W;
  localparam PPN_W = `OJV_PPN_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam NREG = 8;
  localparam NLINE = 9;
  localparam GROUP_B = NREG * VLENB;
  localparam EXT_B = NLINE * VLENB;
  localparam BYTES_W = ELEM_W + 3;
  localparam LINE_LO_W = `OJV_PAGE_OFF_W - LOGB;
  localparam HI_W = `OJV_VA_W - `OJV_PAGE_OFF_W;
  localparam ID_W = 3;
  localparam SETUP_SLOTS = 3'd4;
  localparam OFFSET_W = 16;
  localparam NGRAN = VLEN / `OJV_GRAN_W;

  // Op info carried from stage 2 to the walker
  localparam OI_ENT = 0;
  localparam OI_TAG = OI_ENT + ENT_W;
  localparam OI_ID = OI_TAG + TAG_W;
  localparam OI_STORE = OI_ID + ID_W;
  localparam OI_FOF = OI_STORE + 1;
  localparam OI_EEW = OI_FOF + 1;
  localparam OI_VD = OI_EEW + 2;
  localparam OI_ROT = OI_VD + PREG_W;
  localparam OI_LINE_LO = OI_ROT + LOGB;
  localparam OI_HI = OI_LINE_LO + LINE_LO_W;
  localparam OI_HI1 = OI_HI + HI_W;
  localparam OI_START_CARRY = OI_HI1 + HI_W;
  localparam OI_PPN0 = OI_START_CARRY + 1;
  localparam OI_PPN1 = OI_PPN0 + PPN_W;
  localparam OI_PRE0 = OI_PPN1 + PPN_W;
  localparam OI_PRE1 = OI_PRE0 + 1;
  localparam OI_STATUS0 = OI_PRE1 + 1;
  localparam OI_STATUS1 = OI_STATUS0 + 2;
  localparam OI_W = OI_STATUS1 + 2;

  integer i;
  integer j;

  // Kill match of one op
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

  // Control state
  reg                   s1_valid_reg;
  reg                   s1_valid_next;
  reg                   s2_valid_reg;
  reg                   s2_valid_next;
  reg                   s3_valid_reg;
  reg                   s3_valid_next;
  reg                   s4_valid_reg;
  reg                   s4_valid_next;
  reg                   s5_valid_reg;
  reg                   s5_valid_next;
  reg                   s6_valid_reg;
  reg                   s6_valid_next;
  reg  [      NREG-1:0] s4_fill_pend_reg;
  reg  [      NREG-1:0] s4_fill_pend_next;
  reg  [      NREG-1:0] s5_fill_pend_reg;
  reg  [      NREG-1:0] s5_fill_pend_next;
  reg  [      NREG-1:0] s6_fill_pend_reg;
  reg  [      NREG-1:0] s6_fill_pend_next;
  reg  [      ID_W-1:0] id_reg;
  reg  [      ID_W-1:0] id_next;
  reg  [           1:0] img_pipe_reg;
  reg  [           1:0] img_pipe_next;
  reg                   img_err_reg;
  reg                   img_err_next;

  // Stage 1: op as named by ord
  reg  [ `OJV_OP_W-1:0] s1_rec_reg;
  reg  [ `OJV_OP_W-1:0] s1_rec_next;
  reg  [     ENT_W-1:0] s1_ent_reg;
  reg  [     ENT_W-1:0] s1_ent_next;
  reg  [      ID_W-1:0] s1_id_reg;
  reg  [      ID_W-1:0] s1_id_next;
  reg  [     PPN_W-1:0] s1_ppn0_reg;
  reg  [     PPN_W-1:0] s1_ppn0_next;
  reg  [     PPN_W-1:0] s1_ppn1_reg;
  reg  [     PPN_W-1:0] s1_ppn1_next;
  reg                   s1_pre0_reg;
  reg                   s1_pre0_next;
  reg                   s1_pre1_reg;
  reg                   s1_pre1_next;
  reg  [           1:0] s1_status0_reg;
  reg  [           1:0] s1_status0_next;
  reg  [           1:0] s1_status1_reg;
  reg  [           1:0] s1_status1_next;
  reg  [    ELEM_W-1:0] s1_limit_reg;
  reg  [    ELEM_W-1:0] s1_limit_next;

  // Stage 2: byte bounds
  reg  [      OI_W-1:0] s2_info_reg;
  reg  [      OI_W-1:0] s2_info_next;
  reg  [   BYTES_W-1:0] s2_lo_reg;
  reg  [   BYTES_W-1:0] s2_lo_next;
  reg  [   BYTES_W-1:0] s2_hi_reg;
  reg  [   BYTES_W-1:0] s2_hi_next;
  reg  [   BYTES_W-1:0] s2_evl_reg;
  reg  [   BYTES_W-1:0] s2_evl_next;
  reg  [           3:0] s2_nregs_reg;
  reg  [           3:0] s2_nregs_next;
  reg                   s2_vm_reg;
  reg                   s2_vm_next;
  reg                   s2_vta_reg;
  reg                   s2_vta_next;
  reg                   s2_vma_reg;
  reg                   s2_vma_next;

  // Stage 3: mask landing register
  reg  [      OI_W-1:0] s3_info_reg;
  reg  [      OI_W-1:0] s3_info_next;
  reg  [   BYTES_W-1:0] s3_lo_reg;
  reg  [   BYTES_W-1:0] s3_lo_next;
  reg  [   BYTES_W-1:0] s3_hi_reg;
  reg  [   BYTES_W-1:0] s3_hi_next;
  reg  [   BYTES_W-1:0] s3_evl_reg;
  reg  [   BYTES_W-1:0] s3_evl_next;
  reg  [           3:0] s3_nregs_reg;
  reg  [           3:0] s3_nregs_next;
  reg                   s3_vm_reg;
  reg                   s3_vm_next;
  reg                   s3_vta_reg;
  reg                   s3_vta_next;
  reg                   s3_vma_reg;
  reg                   s3_vma_next;
  reg  [      VLEN-1:0] s3_mask_reg;
  reg  [      VLEN-1:0] s3_mask_next;

  // Stage 4: active and fill images in op byte order
  reg  [      OI_W-1:0] s4_info_reg;
  reg  [      OI_W-1:0] s4_info_next;
  reg  [   GROUP_B-1:0] s4_act_reg;
  reg  [   GROUP_B-1:0] s4_act_next;
  reg  [   GROUP_B-1:0] s4_fill_reg;
  reg  [   GROUP_B-1:0] s4_fill_next;

  // Stage 5: active image in line order
  reg  [      OI_W-1:0] s5_info_reg;
  reg  [      OI_W-1:0] s5_info_next;
  reg  [     EXT_B-1:0] s5_line_reg;
  reg  [     EXT_B-1:0] s5_line_next;
  reg  [   GROUP_B-1:0] s5_fill_reg;
  reg  [   GROUP_B-1:0] s5_fill_next;

  // Stage 6: first active byte of every line
  reg  [      OI_W-1:0] s6_info_reg;
  reg  [      OI_W-1:0] s6_info_next;
  reg  [     EXT_B-1:0] s6_line_reg;
  reg  [     EXT_B-1:0] s6_line_next;
  reg  [   GROUP_B-1:0] s6_fill_reg;
  reg  [   GROUP_B-1:0] s6_fill_next;
  reg  [     NLINE-1:0] s6_lines_reg;
  reg  [     NLINE-1:0] s6_lines_next;
  reg  [NLINE*LOGB-1:0] s6_first_reg;
  reg  [NLINE*LOGB-1:0] s6_first_next;

  // Take
  wire                  rec_store;
  wire                  rec_vm;
  wire                  pass_known;
  wire                  nxt_killed;
  wire                  can_take;
  wire                  need_vrf;
  wire                  need_img;

  assign rec_store = nxt_rec[`OJV_OP_STORE];
  assign rec_vm = nxt_rec[`OJV_OP_VM];
  assign pass_known = (nxt_pass == `OJV_PASS_LOAD) | (nxt_pass == `OJV_PASS_PERFORM);
  assign nxt_killed = kill_hit(
      kill_valid, kill_ent, kill_mask, rec_store, nxt_ent, nxt_rec[`OJV_OP_TAG]
  );
  assign setup_count = {2'b00, s1_valid_reg} + {2'b00, s2_valid_reg} + {2'b00, s3_valid_reg} +
      {2'b00, s4_valid_reg} + {2'b00, s5_valid_reg} + {2'b00, s6_valid_reg};
  assign can_take = rst_n & nxt_valid & pass_known & ~nxt_killed & (setup_count < SETUP_SLOTS);
  assign need_vrf = ~rec_store & ~rec_vm;
  assign need_img = rec_store & ~rec_vm;

  assign pa_req_valid = can_take & need_vrf;
  assign pa_req_reg = nxt_rec[`OJV_OP_VMASK];
  assign nxt_take = can_take & (~need_vrf | pa_req_grant);

  assign img_rd_valid = nxt_take & need_img;
  assign img_rd_ent = nxt_ent;
  assign img_rd_idx = 4'd0;

  // Per-stage kill
  wire s1_killed;
  wire s2_killed;
  wire s3_killed;
  wire s4_killed;
  wire s5_killed;
  wire s6_killed;

  assign s1_killed = kill_hit(
      kill_valid,
      kill_ent,
      kill_mask,
      s1_rec_reg[`OJV_OP_STORE],
      s1_ent_reg,
      s1_rec_reg[`OJV_OP_TAG]
  );
  assign s2_killed = kill_hit(
      kill_valid,
      kill_ent,
      kill_mask,
      s2_info_reg[OI_STORE],
      s2_info_reg[OI_ENT+:ENT_W],
      s2_info_reg[OI_TAG+:TAG_W]
  );
  assign s3_killed = kill_hit(
      kill_valid,
      kill_ent,
      kill_mask,
      s3_info_reg[OI_STORE],
      s3_info_reg[OI_ENT+:ENT_W],
      s3_info_reg[OI_TAG+:TAG_W]
  );
  assign s4_killed = kill_hit(
      kill_valid,
      kill_ent,
      kill_mask,
      s4_info_reg[OI_STORE],
      s4_info_reg[OI_ENT+:ENT_W],
      s4_info_reg[OI_TAG+:TAG_W]
  );
  assign s5_killed = kill_hit(
      kill_valid,
      kill_ent,
      kill_mask,
      s5_info_reg[OI_STORE],
      s5_info_reg[OI_ENT+:ENT_W],
      s5_info_reg[OI_TAG+:TAG_W]
  );
  assign s6_killed = kill_hit(
      kill_valid,
      kill_ent,
      kill_mask,
      s6_info_reg[OI_STORE],
      s6_info_reg[OI_ENT+:ENT_W],
      s6_info_reg[OI_TAG+:TAG_W]
  );
  // Stage 1 datapath: bounds, page carries, upper address increment
  wire [1:0] s1_eew;
  wire [ELEM_W-1:0] s1_evl;
  wire [ELEM_W-1:0] s1_lim;
  wire s1_store;
  wire [BYTES_W-1:0] s1_lo;
  wire [BYTES_W-1:0] s1_hi;
  wire [BYTES_W-1:0] s1_evlb;
  // Only the carry out of the page offset is needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`OJV_PAGE_OFF_W:0] s1_start_off;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`OJV_VA_W-1:0] s1_base;
  wire [OI_W-1:0] s1_info;

  assign s1_eew = s1_rec_reg[`OJV_OP_EEW];
  assign s1_evl = s1_rec_reg[`OJV_OP_EVL];
  assign s1_store = s1_rec_reg[`OJV_OP_STORE];
  assign s1_base = s1_rec_reg[`OJV_OP_BASE];
  assign s1_lim = (s1_store && (s1_limit_reg < s1_evl)) ? s1_limit_reg : s1_evl;
  assign s1_lo = {3'b000, s1_rec_reg[`OJV_OP_VSTART]} << s1_eew;
  assign s1_hi = {3'b000, s1_lim} << s1_eew;
  assign s1_evlb = {3'b000, s1_evl} << s1_eew;
  assign s1_start_off = {1'b0, s1_base[`OJV_PAGE_OFF_W-1:0]} + s1_lo[`OJV_PAGE_OFF_W:0];

  assign s1_info[OI_ENT+:ENT_W] = s1_ent_reg;
  assign s1_info[OI_TAG+:TAG_W] = s1_rec_reg[`OJV_OP_TAG];
  assign s1_info[OI_ID+:ID_W] = s1_id_reg;
  assign s1_info[OI_STORE] = s1_store;
  assign s1_info[OI_FOF] = ~s1_store & (s1_rec_reg[`OJV_OP_UMOP] == `OJV_UMOP_FOF);
  assign s1_info[OI_EEW+:2] = s1_eew;
  assign s1_info[OI_VD+:PREG_W] = s1_rec_reg[`OJV_OP_VD];
  assign s1_info[OI_ROT+:LOGB] = s1_base[LOGB-1:0];
  assign s1_info[OI_LINE_LO+:LINE_LO_W] = s1_base[`OJV_PAGE_OFF_W-1:LOGB];
  assign s1_info[OI_HI+:HI_W] = s1_base[`OJV_VA_W-1:`OJV_PAGE_OFF_W];
  assign s1_info[OI_HI1+:HI_W] = s1_base[`OJV_VA_W-1:`OJV_PAGE_OFF_W] + 1'b1;
  assign s1_info[OI_START_CARRY] = s1_start_off[`OJV_PAGE_OFF_W];
  assign s1_info[OI_PPN0+:PPN_W] = s1_ppn0_reg;
  assign s1_info[OI_PPN1+:PPN_W] = s1_ppn1_reg;
  assign s1_info[OI_PRE0] = s1_pre0_reg;
  assign s1_info[OI_PRE1] = s1_pre1_reg;
  assign s1_info[OI_STATUS0+:2] = s1_status0_reg;
  assign s1_info[OI_STATUS1+:2] = s1_status1_reg;

  // Stage 3 datapath: active and fill bytes from bounds and mask
  reg [GROUP_B-1:0] s3_act;
  reg [GROUP_B-1:0] s3_fill;
  reg [NREG-1:0] s3_fill_pend;
  reg s3_mbit;
  reg s3_in_lo;
  reg s3_in_hi;
  reg s3_in_evl;
  wire [1:0] s3_eew;
  wire s3_store;

  assign s3_eew   = s3_info_reg[OI_EEW+:2];
  assign s3_store = s3_info_reg[OI_STORE];

  always @* begin
    for (i = 0; i < GROUP_B; i = i + 1) begin
      case (s3_eew)
        2'd0: s3_mbit = s3_mask_reg[i];
        2'd1: s3_mbit = s3_mask_reg[i/2];
        2'd2: s3_mbit = s3_mask_reg[i/4];
        default: s3_mbit = s3_mask_reg[i/8];
      endcase
      s3_in_lo = (i[BYTES_W-1:0] >= s3_lo_reg);
      s3_in_hi = (i[BYTES_W-1:0] < s3_hi_reg);
      s3_in_evl = (i[BYTES_W-1:0] < s3_evl_reg);
      s3_act[i] = s3_in_lo & s3_in_hi & (s3_vm_reg | s3_mbit);
      s3_fill[i] = ~s3_store & ((s3_vta_reg & ~s3_in_evl) |
          (s3_vma_reg & ~s3_vm_reg & s3_in_lo & s3_in_evl & ~s3_mbit));
    end
    for (i = 0; i < NREG; i = i + 1) begin
      s3_fill_pend[i] = (|s3_fill[i*VLENB+:VLENB]) & (i[3:0] < s3_nregs_reg);
    end
  end

  // Stage 4 datapath: shift into line order
  wire [EXT_B-1:0] s4_line;
  assign s4_line = {{VLENB{1'b0}}, s4_act_reg} << s4_info_reg[OI_ROT+:LOGB];

  // Stage 5 datapath: per-line first active byte
  reg [NLINE-1:0] s5_lines;
  reg [NLINE*LOGB-1:0] s5_first;
  always @* begin
    s5_lines = {NLINE{1'b0}};
    s5_first = {NLINE * LOGB{1'b0}};
    for (j = 0; j < NLINE; j = j + 1) begin
      s5_lines[j] = |s5_line_reg[j*VLENB+:VLENB];
      for (i = VLENB - 1; i >= 0; i = i - 1) begin
        if (s5_line_reg[j*VLENB+i]) begin
          s5_first[j*LOGB+:LOGB] = i[LOGB-1:0];
        end
      end
    end
  end

  // Stage 6 datapath: lowest active element of every line
  reg [NLINE*ELEM_W-1:0] s6_elem;
  reg [OFFSET_W-1:0] s6_offset;
  always @* begin
    for (j = 0; j < NLINE; j = j + 1) begin
      s6_offset = {OFFSET_W{1'b0}};
      s6_offset[LOGB+3:0] = {j[3:0], s6_first_reg[j*LOGB+:LOGB]};
      s6_offset = s6_offset - {{(OFFSET_W - LOGB) {1'b0}}, s6_info_reg[OI_ROT+:LOGB]};
      s6_offset = s6_offset >> s6_info_reg[OI_EEW+:2];
      s6_elem[j*ELEM_W+:ELEM_W] = s6_offset[ELEM_W-1:0];
    end
  end

  // Mask bits from a bad image granule read as masked off
  reg [VLEN-1:0] img_good;
  always @* begin
    for (i = 0; i < NGRAN; i = i + 1) begin
      img_good[i*`OJV_GRAN_W+:`OJV_GRAN_W] = {`OJV_GRAN_W{~img_rd_bad[i]}};
    end
  end

  // Elastic setup stages collapse into any free slot downstream
  wire free3;
  wire free4;
  wire free5;
  wire free6;
  wire walk_take;
  wire s6_live;
  wire [NREG-1:0] s6_clr;

  assign free6 = ~s6_valid_reg | s6_killed | walk_take;
  assign free5 = ~s5_valid_reg | s5_killed | free6;
  assign free4 = ~s4_valid_reg | s4_killed | free5;
  assign free3 = ~s3_valid_reg | s3_killed | free4;
  assign setup_overrun = s2_valid_reg & ~free3;
  assign s6_live = s6_valid_reg & ~s6_killed;

  // Next state
  always @* begin
    id_next = nxt_take ? id_reg + 1'b1 : id_reg;

    // Every image read with a bad granule is reported, also for an op killed
    // after its read
    img_pipe_next = {img_pipe_reg[0], img_rd_valid};
    img_err_next = img_pipe_reg[1] & (|img_rd_bad);

    s1_valid_next = nxt_take;
    s1_rec_next = nxt_take ? nxt_rec : s1_rec_reg;
    s1_ent_next = nxt_take ? nxt_ent : s1_ent_reg;
    s1_id_next = nxt_take ? id_reg : s1_id_reg;
    s1_ppn0_next = nxt_take ? nxt_ppn0 : s1_ppn0_reg;
    s1_ppn1_next = nxt_take ? nxt_ppn1 : s1_ppn1_reg;
    s1_pre0_next = nxt_take ? nxt_pre0 : s1_pre0_reg;
    s1_pre1_next = nxt_take ? nxt_pre1 : s1_pre1_reg;
    s1_status0_next = nxt_take ? nxt_status0 : s1_status0_reg;
    s1_status1_next = nxt_take ? nxt_status1 : s1_status1_reg;
    s1_limit_next = nxt_take ? nxt_limit : s1_limit_reg;

    // Stages 1 and 2 never stall: a take is allowed only while a setup slot is free
    s2_valid_next = s1_valid_reg & ~s1_killed;
    s2_info_next = s1_valid_reg ? s1_info : s2_info_reg;
    s2_lo_next = s1_valid_reg ? s1_lo : s2_lo_reg;
    s2_hi_next = s1_valid_reg ? s1_hi : s2_hi_reg;
    s2_evl_next = s1_valid_reg ? s1_evlb : s2_evl_reg;
    s2_nregs_next = s1_valid_reg ? s1_rec_reg[`OJV_OP_NREGS] : s2_nregs_reg;
    s2_vm_next = s1_valid_reg ? s1_rec_reg[`OJV_OP_VM] : s2_vm_reg;
    s2_vta_next = s1_valid_reg ? s1_rec_reg[`OJV_OP_VTA] : s2_vta_reg;
    s2_vma_next = s1_valid_reg ? s1_rec_reg[`OJV_OP_VMA] : s2_vma_reg;

    // Stage 3 takes the mask two cycles after the request
    if (free3) begin
      s3_valid_next = s2_valid_reg & ~s2_killed;
      s3_info_next = s2_info_reg;
      s3_lo_next = s2_lo_reg;
      s3_hi_next = s2_hi_reg;
      s3_evl_next = s2_evl_reg;
      s3_nregs_next = s2_nregs_reg;
      s3_vm_next = s2_vm_reg;
      s3_vta_next = s2_vta_reg;
      s3_vma_next = s2_vma_reg;
    end else begin
      s3_valid_next = s3_valid_reg & ~s3_killed;
      s3_info_next = s3_info_reg;
      s3_lo_next = s3_lo_reg;
      s3_hi_next = s3_hi_reg;
      s3_evl_next = s3_evl_reg;
      s3_nregs_next = s3_nregs_reg;
      s3_vm_next = s3_vm_reg;
      s3_vta_next = s3_vta_reg;
      s3_vma_next = s3_vma_reg;
    end
    s3_mask_next = s3_mask_reg;
    if (free3 && s2_valid_reg && !s2_vm_reg) begin
      if (s2_info_reg[OI_STORE]) begin
        s3_mask_next = img_rd_data & img_good;
      end else if (pa_rsp_valid) begin
        s3_mask_next = pa_rsp_data;
      end
    end

    if (free4) begin
      s4_valid_next = s3_valid_reg & ~s3_killed;
      s4_info_next = s3_info_reg;
      s4_act_next = s3_act;
      s4_fill_next = s3_fill;
      s4_fill_pend_next = s3_fill_pend;
    end else begin
      s4_valid_next = s4_valid_reg & ~s4_killed;
      s4_info_next = s4_info_reg;
      s4_act_next = s4_act_reg;
      s4_fill_next = s4_fill_reg;
      s4_fill_pend_next = s4_fill_pend_reg;
    end

    if (free5) begin
      s5_valid_next = s4_valid_reg & ~s4_killed;
      s5_info_next = s4_info_reg;
      s5_line_next = s4_line;
      s5_fill_next = s4_fill_reg;
      s5_fill_pend_next = s4_fill_pend_reg;
    end else begin
      s5_valid_next = s5_valid_reg & ~s5_killed;
      s5_info_next = s5_info_reg;
      s5_line_next = s5_line_reg;
      s5_fill_next = s5_fill_reg;
      s5_fill_pend_next = s5_fill_pend_reg;
    end

    if (free6) begin
      s6_valid_next = s5_valid_reg & ~s5_killed;
      s6_info_next = s5_info_reg;
      s6_line_next = s5_line_reg;
      s6_fill_next = s5_fill_reg;
      s6_fill_pend_next = s5_fill_pend_reg;
      s6_lines_next = s5_lines;
      s6_first_next = s5_first;
    end else begin
      s6_valid_next = s6_valid_reg & ~s6_killed;
      s6_info_next = s6_info_reg;
      s6_line_next = s6_line_reg;
      s6_fill_next = s6_fill_reg;
      s6_fill_pend_next = s6_fill_pend_reg & ~s6_clr;
      s6_lines_next = s6_lines_reg;
      s6_first_next = s6_first_reg;
    end
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg     <= 1'b0;
      s2_valid_reg     <= 1'b0;
      s3_valid_reg     <= 1'b0;
      s4_valid_reg     <= 1'b0;
      s5_valid_reg     <= 1'b0;
      s6_valid_reg     <= 1'b0;
      s4_fill_pend_reg <= {NREG{1'b0}};
      s5_fill_pend_reg <= {NREG{1'b0}};
      s6_fill_pend_reg <= {NREG{1'b0}};
      id_reg           <= {ID_W{1'b0}};
      img_pipe_reg     <= 2'b00;
      img_err_reg      <= 1'b0;
    end else begin
      s1_valid_reg     <= s1_valid_next;
      s2_valid_reg     <= s2_valid_next;
      s3_valid_reg     <= s3_valid_next;
      s4_valid_reg     <= s4_valid_next;
      s5_valid_reg     <= s5_valid_next;
      s6_valid_reg     <= s6_valid_next;
      s4_fill_pend_reg <= s4_fill_pend_next;
      s5_fill_pend_reg <= s5_fill_pend_next;
      s6_fill_pend_reg <= s6_fill_pend_next;
      id_reg           <= id_next;
      img_pipe_reg     <= img_pipe_next;
      img_err_reg      <= img_err_next;
    end
  end

  // Datapath registers, not reset
  always @(posedge clk) begin
    s1_rec_reg   <= s1_rec_next;
    s1_ent_reg   <= s1_ent_next;
    s1_id_reg    <= s1_id_next;
    s1_ppn0_reg  <= s1_ppn0_next;
    s1_ppn1_reg  <= s1_ppn1_next;
    s1_pre0_reg  <= s1_pre0_next;
    s1_pre1_reg  <= s1_pre1_next;
    s1_status0_reg <= s1_status0_next;
    s1_status1_reg <= s1_status1_next;
    s1_limit_reg <= s1_limit_next;
    s2_info_reg  <= s2_info_next;
    s2_lo_reg    <= s2_lo_next;
    s2_hi_reg    <= s2_hi_next;
    s2_evl_reg   <= s2_evl_next;
    s2_nregs_reg <= s2_nregs_next;
    s2_vm_reg    <= s2_vm_next;
    s2_vta_reg   <= s2_vta_next;
    s2_vma_reg   <= s2_vma_next;
    s3_info_reg  <= s3_info_next;
    s3_lo_reg    <= s3_lo_next;
    s3_hi_reg    <= s3_hi_next;
    s3_evl_reg   <= s3_evl_next;
    s3_nregs_reg <= s3_nregs_next;
    s3_vm_reg    <= s3_vm_next;
    s3_vta_reg   <= s3_vta_next;
    s3_vma_reg   <= s3_vma_next;
    s3_mask_reg  <= s3_mask_next;
    s4_info_reg  <= s4_info_next;
    s4_act_reg   <= s4_act_next;
    s4_fill_reg  <= s4_fill_next;
    s5_info_reg  <= s5_info_next;
    s5_line_reg  <= s5_line_next;
    s5_fill_reg  <= s5_fill_next;
    s6_info_reg  <= s6_info_next;
    s6_line_reg  <= s6_line_next;
    s6_fill_reg  <= s6_fill_next;
    s6_lines_reg    <= s6_lines_next;
    s6_first_reg <= s6_first_next;
  end

  assign img_err_valid = img_err_reg;

  // Walker
  ojv_agu_walk #(
      .VLEN   (VLEN),
      .NUM_OPS(NUM_OPS)
  ) u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .kill_valid       (kill_valid),
      .kill_ent         (kill_ent),
      .kill_mask        (kill_mask),
      .abort_valid      (abort_valid),
      .abort_tag        (abort_tag),
      .ready_valid      (s6_live),
      .ready_take       (walk_take),
      .ready_fill_clear (s6_clr),
      .ready_ent        (s6_info_reg[OI_ENT+:ENT_W]),
      .ready_tag        (s6_info_reg[OI_TAG+:TAG_W]),
      .ready_id         (s6_info_reg[OI_ID+:ID_W]),
      .ready_store      (s6_info_reg[OI_STORE]),
      .ready_fof        (s6_info_reg[OI_FOF]),
      .ready_vd         (s6_info_reg[OI_VD+:PREG_W]),
      .ready_rot        (s6_info_reg[OI_ROT+:LOGB]),
      .ready_eew        (s6_info_reg[OI_EEW+:2]),
      .ready_line_lo    (s6_info_reg[OI_LINE_LO+:LINE_LO_W]),
      .ready_hi         (s6_info_reg[OI_HI+:HI_W]),
      .ready_hi1        (s6_info_reg[OI_HI1+:HI_W]),
      .ready_start_carry(s6_info_reg[OI_START_CARRY]),
      .ready_ppn0       (s6_info_reg[OI_PPN0+:PPN_W]),
      .ready_ppn1       (s6_info_reg[OI_PPN1+:PPN_W]),
      .ready_pre0       (s6_info_reg[OI_PRE0]),
      .ready_pre1       (s6_info_reg[OI_PRE1]),
      .ready_status0    (s6_info_reg[OI_STATUS0+:2]),
      .ready_status1    (s6_info_reg[OI_STATUS1+:2]),
      .ready_line       (s6_line_reg),
      .ready_fill       (s6_fill_reg),
      .ready_fill_pend  (s6_fill_pend_reg),
      .ready_lines      (s6_lines_reg),
      .ready_elem       (s6_elem),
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
      .pass_done_valid  (pass_done_valid),
      .pass_done_ent    (pass_done_ent),
      .fl_valid         (fl_valid),
      .fl_ready         (fl_ready),
      .fl_tag           (fl_tag),
      .fl_reg           (fl_reg),
      .fl_bmask         (fl_bmask),
      .walk_busy        (walk_busy)
  );

endmodule
