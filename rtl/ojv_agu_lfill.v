// Agnostic fills of list loads
//
// We hold one load op and its mask register and look at one data register a
// cycle, in register order. Register VD + r holds field r >> DEMUL for the
// segments from ((r mod 2^DEMUL) x 64) >> EEW on, so its tail and masked-off
// bytes follow from two clipped bounds and a 64-bit slice of the mask. The
// bounds and the slice are registered before the byte mask is built.

`include "ojv_defs.vh"
module ojv_agu_lfill #(
    parameter VLEN = 512
) (
    input wire clk,
    input wire rst_n,

    // Kill
    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    // Op of a load pass and its mask register
    input  wire                 lf_valid,
    output wire                 lf_ready,
    // Only the fields of a load's data group are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`OJV_OP_W-1:0] lf_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     VLEN-1:0] lf_mask,

    // Fills to wb
    output wire                   fl_valid,
    input  wire                   fl_ready,
    output wire [ `OJV_TAG_W-1:0] fl_tag,
    output wire [`OJV_PREG_W-1:0] fl_reg,
    output wire [     VLEN/8-1:0] fl_bmask,

    // Fills of the op are still to be taken
    output wire busy
);

  localparam VLENB = VLEN / 8;
  localparam TAG_W = `OJV_TAG_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam ELEM_W = `OJV_ELEM_W;
  localparam [ELEM_W:0] REG_BYTES = VLENB;

  integer              b;

  // Op under work
  reg                  op_valid_reg;
  reg                  op_valid_next;
  reg     [       2:0] reg_idx_reg;
  reg     [       2:0] reg_idx_next;
  reg     [ TAG_W-1:0] op_tag_reg;
  reg     [ TAG_W-1:0] op_tag_next;
  reg     [PREG_W-1:0] op_vd_reg;
  reg     [PREG_W-1:0] op_vd_next;
  reg     [       2:0] op_last_reg;
  reg     [       2:0] op_last_next;
  reg     [       1:0] op_eew_reg;
  reg     [       1:0] op_eew_next;
  reg     [       1:0] op_demul_reg;
  reg     [       1:0] op_demul_next;
  reg                  op_vta_reg;
  reg                  op_vta_next;
  reg                  op_vma_reg;
  reg                  op_vma_next;
  reg     [ELEM_W-1:0] op_evl_reg;
  reg     [ELEM_W-1:0] op_evl_next;
  reg     [ELEM_W-1:0] op_vstart_reg;
  reg     [ELEM_W-1:0] op_vstart_next;
  reg     [  VLEN-1:0] op_mask_reg;
  reg     [  VLEN-1:0] op_mask_next;

  // One register's bounds and mask slice
  reg                  cand_valid_reg;
  reg                  cand_valid_next;
  reg     [ TAG_W-1:0] cand_tag_reg;
  reg     [ TAG_W-1:0] cand_tag_next;
  reg     [PREG_W-1:0] cand_reg_reg;
  reg     [PREG_W-1:0] cand_reg_next;
  reg     [       1:0] cand_eew_reg;
  reg     [       1:0] cand_eew_next;
  reg                  cand_vta_reg;
  reg                  cand_vta_next;
  reg                  cand_vma_reg;
  reg                  cand_vma_next;
  reg     [       6:0] cand_tail_reg;
  reg     [       6:0] cand_tail_next;
  reg     [       6:0] cand_pre_reg;
  reg     [       6:0] cand_pre_next;
  reg     [ VLENB-1:0] cand_mask_reg;
  reg     [ VLENB-1:0] cand_mask_next;

  // Fill register
  reg                  fill_valid_reg;
  reg                  fill_valid_next;
  reg     [ TAG_W-1:0] fill_tag_reg;
  reg     [ TAG_W-1:0] fill_tag_next;
  reg     [PREG_W-1:0] fill_reg_reg;
  reg     [PREG_W-1:0] fill_reg_next;
  reg     [ VLENB-1:0] fill_bmask_reg;
  reg     [ VLENB-1:0] fill_bmask_next;

  wire                 op_killed = kill_valid && kill_mask[op_tag_reg];
  wire                 cand_killed = kill_valid && kill_mask[cand_tag_reg];
  wire                 fill_killed = kill_valid && kill_mask[fill_tag_reg];
  wire                 take = lf_valid && lf_ready;

  // Segments held by register r
  reg     [       2:0] field_reg;
  reg     [ELEM_W-1:0] seg_first;
  reg     [  ELEM_W:0] tail_segs;
  reg     [  ELEM_W:0] pre_segs;
  reg     [  ELEM_W:0] reg_segs;
  reg     [       6:0] tail_byte;
  reg     [       6:0] pre_byte;
  reg     [ VLENB-1:0] mask_word;
  reg     [ VLENB-1:0] mask_slice;
  reg                  reg_last;

  always @* begin
    case (op_demul_reg)
      2'd0: field_reg = 3'd0;
      2'd1: field_reg = {2'd0, reg_idx_reg[0]};
      2'd2: field_reg = {1'b0, reg_idx_reg[1:0]};
      default: field_reg = reg_idx_reg;
    endcase
    seg_first = {{(ELEM_W - 3) {1'b0}}, field_reg} << (3'd6 - {1'b0, op_eew_reg});
    reg_segs  = REG_BYTES >> op_eew_reg;

    // Tail and prestart bounds in register bytes, clipped to the register
    tail_segs = {1'b0, op_evl_reg} - {1'b0, seg_first};
    pre_segs  = {1'b0, op_vstart_reg} - {1'b0, seg_first};
    if (op_evl_reg <= seg_first) begin
      tail_byte = 7'd0;
    end else if (tail_segs >= reg_segs) begin
      tail_byte = 7'd64;
    end else begin
      tail_byte = tail_segs[6:0] << op_eew_reg;
    end
    if (op_vstart_reg <= seg_first) begin
      pre_byte = 7'd0;
    end else if (pre_segs >= reg_segs) begin
      pre_byte = 7'd64;
    end else begin
      pre_byte = pre_segs[6:0] << op_eew_reg;
    end

    // Mask bits of our segments, from bit 0 of the slice
    mask_word  = op_mask_reg[seg_first[ELEM_W-1:6]*VLENB+:VLENB];
    mask_slice = mask_word >> seg_first[5:0];
    reg_last   = (reg_idx_reg == op_last_reg);
  end

  // Byte mask of the candidate
  reg [VLENB-1:0] seg_on;
  reg [VLENB-1:0] agnostic;
  reg             fill_free;
  reg             cand_move;
  reg             step;

  always @* begin
    for (b = 0; b < VLENB; b = b + 1) begin
      seg_on[b] = cand_mask_reg[b>>cand_eew_reg];
      agnostic[b] = (cand_vta_reg && (b >= cand_tail_reg)) ||
          (cand_vma_reg && !seg_on[b] && (b >= cand_pre_reg) && (b < cand_tail_reg));
    end
    fill_free = !fill_valid_reg || fl_ready || fill_killed;
    cand_move = cand_valid_reg && !cand_killed && (fill_free || (agnostic == {VLENB{1'b0}}));
    step = op_valid_reg && !op_killed && (!cand_valid_reg || cand_killed || cand_move);
  end

  // Next state
  // NREGS is 1 to 8, so NREGS - 1 fits three bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [3:0] rec_last;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin
    rec_last       = 4'd0;
    op_valid_next  = op_valid_reg && !op_killed && !(step && reg_last);
    reg_idx_next   = step ? reg_idx_reg + 1'b1 : reg_idx_reg;
    op_tag_next    = op_tag_reg;
    op_vd_next     = op_vd_reg;
    op_last_next   = op_last_reg;
    op_eew_next    = op_eew_reg;
    op_demul_next  = op_demul_reg;
    op_vta_next    = op_vta_reg;
    op_vma_next    = op_vma_reg;
    op_evl_next    = op_evl_reg;
    op_vstart_next = op_vstart_reg;
    op_mask_next   = op_mask_reg;
    if (take) begin
      // Stores and ops with nothing agnostic take no cycle here
      op_valid_next = !lf_rec[`OJV_OP_STORE] && !(kill_valid && kill_mask[lf_rec[`OJV_OP_TAG]]) &&
          (lf_rec[`OJV_OP_VTA] || (lf_rec[`OJV_OP_VMA] && !lf_rec[`OJV_OP_VM]));
      reg_idx_next = 3'd0;
      op_tag_next = lf_rec[`OJV_OP_TAG];
      op_vd_next = lf_rec[`OJV_OP_VD];
      rec_last = lf_rec[`OJV_OP_NREGS] - 1'b1;
      op_last_next = rec_last[2:0];
      op_eew_next = lf_rec[`OJV_OP_EEW];
      op_demul_next = lf_rec[`OJV_OP_DEMUL];
      op_vta_next = lf_rec[`OJV_OP_VTA];
      op_vma_next = lf_rec[`OJV_OP_VMA] && !lf_rec[`OJV_OP_VM];
      op_evl_next = lf_rec[`OJV_OP_EVL];
      op_vstart_next = lf_rec[`OJV_OP_VSTART];
      op_mask_next = lf_mask;
    end

    cand_valid_next = cand_valid_reg && !cand_killed && !cand_move;
    cand_tag_next   = cand_tag_reg;
    cand_reg_next   = cand_reg_reg;
    cand_eew_next   = cand_eew_reg;
    cand_vta_next   = cand_vta_reg;
    cand_vma_next   = cand_vma_reg;
    cand_tail_next  = cand_tail_reg;
    cand_pre_next   = cand_pre_reg;
    cand_mask_next  = cand_mask_reg;
    if (step) begin
      cand_valid_next = 1'b1;
      cand_tag_next   = op_tag_reg;
      cand_reg_next   = op_vd_reg + {{(PREG_W - 3) {1'b0}}, reg_idx_reg};
      cand_eew_next   = op_eew_reg;
      cand_vta_next   = op_vta_reg;
      cand_vma_next   = op_vma_reg;
      cand_tail_next  = tail_byte;
      cand_pre_next   = pre_byte;
      cand_mask_next  = mask_slice;
    end

    fill_valid_next = fill_valid_reg && !fl_ready && !fill_killed;
    fill_tag_next   = fill_tag_reg;
    fill_reg_next   = fill_reg_reg;
    fill_bmask_next = fill_bmask_reg;
    if (cand_move && (agnostic != {VLENB{1'b0}})) begin
      fill_valid_next = 1'b1;
      fill_tag_next   = cand_tag_reg;
      fill_reg_next   = cand_reg_reg;
      fill_bmask_next = agnostic;
    end
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg   <= 1'b0;
      cand_valid_reg <= 1'b0;
      fill_valid_reg <= 1'b0;
    end else begin
      op_valid_reg   <= op_valid_next;
      cand_valid_reg <= cand_valid_next;
      fill_valid_reg <= fill_valid_next;
    end
  end

  // Datapath registers, not reset
  always @(posedge clk) begin
    reg_idx_reg    <= reg_idx_next;
    op_tag_reg     <= op_tag_next;
    op_vd_reg      <= op_vd_next;
    op_last_reg    <= op_last_next;
    op_eew_reg     <= op_eew_next;
    op_demul_reg   <= op_demul_next;
    op_vta_reg     <= op_vta_next;
    op_vma_reg     <= op_vma_next;
    op_evl_reg     <= op_evl_next;
    op_vstart_reg  <= op_vstart_next;
    op_mask_reg    <= op_mask_next;
    cand_tag_reg   <= cand_tag_next;
    cand_reg_reg   <= cand_reg_next;
    cand_eew_reg   <= cand_eew_next;
    cand_vta_reg   <= cand_vta_next;
    cand_vma_reg   <= cand_vma_next;
    cand_tail_reg  <= cand_tail_next;
    cand_pre_reg   <= cand_pre_next;
    cand_mask_reg  <= cand_mask_next;
    fill_tag_reg   <= fill_tag_next;
    fill_reg_reg   <= fill_reg_next;
    fill_bmask_reg <= fill_bmask_next;
  end

  // Outputs
  assign lf_ready = rst_n && !op_valid_reg;
  assign fl_valid = rst_n && fill_valid_reg;
  assign fl_tag   = fill_tag_reg;
  assign fl_reg   = fill_reg_reg;
  assign fl_bmask = fill_bmask_reg;
  assign busy     = op_valid_reg || cand_valid_reg || fill_valid_reg;

endmodule
