// Line and fill walker of the contiguous engine
//
// We hold one set-up op and send one line item per cycle, always the lowest
// line left with an active byte, and load the next op from the setup pipe in
// the cycle the last item goes. A second walker sends the agnostic fills of
// our op, then of the op waiting behind it, and the last item of a pass is
// held back until every fill of that pass has been taken.

`include "ojv_defs.vh"
module ojv_agu_walk #(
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

    // Set-up op from the last setup stage
    input  wire                                      ready_valid,
    output wire                                      ready_take,
    output wire [                               7:0] ready_fill_clear,
    input  wire [               $clog2(NUM_OPS)-1:0] ready_ent,
    input  wire [                    `OJV_TAG_W-1:0] ready_tag,
    input  wire [                               2:0] ready_id,
    input  wire                                      ready_store,
    input  wire                                      ready_fof,
    input  wire [                   `OJV_PREG_W-1:0] ready_vd,
    input  wire [                $clog2(VLEN/8)-1:0] ready_rot,
    input  wire [                               1:0] ready_eew,
    input  wire [`OJV_PAGE_OFF_W-$clog2(VLEN/8)-1:0] ready_line_lo,
    input  wire [     `OJV_VA_W-`OJV_PAGE_OFF_W-1:0] ready_hi,
    input  wire [     `OJV_VA_W-`OJV_PAGE_OFF_W-1:0] ready_hi1,
    input  wire                                      ready_start_carry,
    input  wire [                    `OJV_PPN_W-1:0] ready_ppn0,
    input  wire [                    `OJV_PPN_W-1:0] ready_ppn1,
    input  wire                                      ready_pre0,
    input  wire                                      ready_pre1,
    input  wire [                               1:0] ready_status0,
    input  wire [                               1:0] ready_status1,
    input  wire [                      9*VLEN/8-1:0] ready_line,
    input  wire [                          VLEN-1:0] ready_fill,
    input  wire [                               7:0] ready_fill_pend,
    input  wire [                               8:0] ready_lines,
    input  wire [                 9*`OJV_ELEM_W-1:0] ready_elem,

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
    output wire                       pass_done_valid,
    output wire [$clog2(NUM_OPS)-1:0] pass_done_ent,

    // Fills
    output wire                   fl_valid,
    input  wire                   fl_ready,
    output wire [ `OJV_TAG_W-1:0] fl_tag,
    output wire [`OJV_PREG_W-1:0] fl_reg,
    output wire [     VLEN/8-1:0] fl_bmask,

    output wire walk_busy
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
  localparam LINE_LO_W = `OJV_PAGE_OFF_W - LOGB;
  localparam HI_W = `OJV_VA_W - `OJV_PAGE_OFF_W;
  localparam ID_W = 3;

  integer                    i;
  integer                    j;

  // Walker op
  reg                        walk_valid_reg;
  reg                        walk_valid_next;
  reg     [       NLINE-1:0] walk_lines_reg;
  reg     [       NLINE-1:0] walk_lines_next;
  reg     [        NREG-1:0] walk_fill_pend_reg;
  reg     [        NREG-1:0] walk_fill_pend_next;
  reg     [       ENT_W-1:0] walk_ent_reg;
  reg     [       ENT_W-1:0] walk_ent_next;
  reg     [       TAG_W-1:0] walk_tag_reg;
  reg     [       TAG_W-1:0] walk_tag_next;
  reg     [        ID_W-1:0] walk_id_reg;
  reg     [        ID_W-1:0] walk_id_next;
  reg                        walk_store_reg;
  reg                        walk_store_next;
  reg                        walk_fof_reg;
  reg                        walk_fof_next;
  reg     [      PREG_W-1:0] walk_vd_reg;
  reg     [      PREG_W-1:0] walk_vd_next;
  reg     [        LOGB-1:0] walk_rot_reg;
  reg     [        LOGB-1:0] walk_rot_next;
  reg     [             1:0] walk_eew_reg;
  reg     [             1:0] walk_eew_next;
  reg     [   LINE_LO_W-1:0] walk_line_lo_reg;
  reg     [   LINE_LO_W-1:0] walk_line_lo_next;
  reg     [        HI_W-1:0] walk_hi_reg;
  reg     [        HI_W-1:0] walk_hi_next;
  reg     [        HI_W-1:0] walk_hi1_reg;
  reg     [        HI_W-1:0] walk_hi1_next;
  reg                        walk_start_carry_reg;
  reg                        walk_start_carry_next;
  reg     [       PPN_W-1:0] walk_ppn0_reg;
  reg     [       PPN_W-1:0] walk_ppn0_next;
  reg     [       PPN_W-1:0] walk_ppn1_reg;
  reg     [       PPN_W-1:0] walk_ppn1_next;
  reg                        walk_pre0_reg;
  reg                        walk_pre0_next;
  reg                        walk_pre1_reg;
  reg                        walk_pre1_next;
  reg     [             1:0] walk_status0_reg;
  reg     [             1:0] walk_status0_next;
  reg     [             1:0] walk_status1_reg;
  reg     [             1:0] walk_status1_next;
  reg     [       EXT_B-1:0] walk_line_reg;
  reg     [       EXT_B-1:0] walk_line_next;
  reg     [     GROUP_B-1:0] walk_fill_reg;
  reg     [     GROUP_B-1:0] walk_fill_next;
  reg     [NLINE*ELEM_W-1:0] walk_elem_reg;
  reg     [NLINE*ELEM_W-1:0] walk_elem_next;

  // Line item register
  reg                        out_valid_reg;
  reg                        out_valid_next;
  reg     [             1:0] out_kind_reg;
  reg     [             1:0] out_kind_next;
  reg                        out_last_reg;
  reg                        out_last_next;
  reg                        out_store_reg;
  reg                        out_store_next;
  reg     [       ENT_W-1:0] out_ent_reg;
  reg     [       ENT_W-1:0] out_ent_next;
  reg     [       TAG_W-1:0] out_tag_reg;
  reg     [       TAG_W-1:0] out_tag_next;
  reg                        out_fof_reg;
  reg                        out_fof_next;
  reg     [   `OJV_VA_W-1:0] out_va_reg;
  reg     [   `OJV_VA_W-1:0] out_va_next;
  reg     [       PPN_W-1:0] out_ppn_reg;
  reg     [       PPN_W-1:0] out_ppn_next;
  reg                        out_pre_reg;
  reg                        out_pre_next;
  reg     [             1:0] out_status_reg;
  reg     [             1:0] out_status_next;
  reg     [       VLENB-1:0] out_bmask_reg;
  reg     [       VLENB-1:0] out_bmask_next;
  reg     [      ELEM_W-1:0] out_elem_reg;
  reg     [      ELEM_W-1:0] out_elem_next;
  reg     [      PREG_W-1:0] out_reg_reg;
  reg     [      PREG_W-1:0] out_reg_next;
  reg     [             3:0] out_rel_reg;
  reg     [             3:0] out_rel_next;
  reg     [        LOGB-1:0] out_rot_reg;
  reg     [        LOGB-1:0] out_rot_next;
  reg     [             1:0] out_eew_reg;
  reg     [             1:0] out_eew_next;

  // Fill item register
  reg                        fill_valid_reg;
  reg                        fill_valid_next;
  reg     [       TAG_W-1:0] fill_tag_reg;
  reg     [       TAG_W-1:0] fill_tag_next;
  reg     [      PREG_W-1:0] fill_reg_reg;
  reg     [      PREG_W-1:0] fill_reg_next;
  reg     [       VLENB-1:0] fill_bmask_reg;
  reg     [       VLENB-1:0] fill_bmask_next;
  reg     [        ID_W-1:0] fill_id_reg;
  reg     [        ID_W-1:0] fill_id_next;

  // Kill
  wire                       walk_killed;
  wire                       out_killed;
  wire                       fill_killed;

  assign walk_killed = kill_valid & (walk_store_reg ? kill_ent[walk_ent_reg] : kill_mask[walk_tag_reg]);
  assign out_killed = kill_valid & (out_store_reg ? kill_ent[out_ent_reg] : kill_mask[out_tag_reg]);
  assign fill_killed = kill_valid & kill_mask[fill_tag_reg];

  // Line choice
  reg               abort_hit;
  reg [  NLINE-1:0] lines_left;
  reg [  NLINE-1:0] line_sel;
  reg [        3:0] line_idx;
  reg               line_is_last;
  reg [  VLENB-1:0] line_bmask;
  reg [ ELEM_W-1:0] line_elem;
  reg [LINE_LO_W:0] line_lo_sum;
  reg               line_page1;
  reg               fills_clear;
  reg               out_free;
  reg               emit_line;
  reg               emit_end;
  reg               walk_fin;
  reg               walk_load;

  // Fill choice
  reg               fill_free;
  reg               fill_from_walk;
  reg               fill_from_ready;
  reg               fill_emit;
  reg [   NREG-1:0] fill_pend;
  reg [   NREG-1:0] fill_sel;
  reg [        2:0] fill_idx;
  reg [   NREG-1:0] walk_clr;
  reg [   NREG-1:0] ready_clr;

  always @* begin
    // Fills of our op first, then of the op behind it
    fill_free = ~fill_valid_reg | fl_ready | fill_killed;
    fill_from_walk = walk_valid_reg & ~walk_killed & (|walk_fill_pend_reg);
    fill_from_ready = ~fill_from_walk & ready_valid & (|ready_fill_pend);
    fill_emit = fill_free & (fill_from_walk | fill_from_ready);
    fill_pend = fill_from_walk ? walk_fill_pend_reg : ready_fill_pend;
    fill_sel = fill_pend & (~fill_pend + 1'b1);
    fill_idx = 3'd0;
    for (i = NREG - 1; i >= 0; i = i - 1) begin
      if (fill_pend[i]) begin
        fill_idx = i[2:0];
      end
    end
    walk_clr = (fill_emit & fill_from_walk) ? fill_sel : {NREG{1'b0}};
    ready_clr = (fill_emit & fill_from_ready) ? fill_sel : {NREG{1'b0}};

    // The last item waits until every fill of its pass has been taken
    fills_clear = (walk_fill_pend_reg == {NREG{1'b0}}) &
        ~(fill_valid_reg & ~fl_ready & (fill_id_reg == walk_id_reg));

    // Lowest line left; an abort leaves only the end item
    abort_hit = abort_valid & walk_valid_reg & ~walk_store_reg & (walk_tag_reg == abort_tag);
    lines_left = abort_hit ? {NLINE{1'b0}} : walk_lines_reg;
    line_sel = lines_left & (~lines_left + 1'b1);
    line_idx = 4'd0;
    for (j = NLINE - 1; j >= 0; j = j - 1) begin
      if (lines_left[j]) begin
        line_idx = j[3:0];
      end
    end
    line_is_last = ((lines_left & ~line_sel) == {NLINE{1'b0}});
    line_bmask = {VLENB{1'b0}};
    line_elem = {ELEM_W{1'b0}};
    for (j = 0; j < NLINE; j = j + 1) begin
      line_bmask = line_bmask | (walk_line_reg[j*VLENB+:VLENB] & {VLENB{line_sel[j]}});
      line_elem  = line_elem | (walk_elem_reg[j*ELEM_W+:ELEM_W] & {ELEM_W{line_sel[j]}});
    end
    line_lo_sum = {1'b0, walk_line_lo_reg} + {{(LINE_LO_W - 3) {1'b0}}, line_idx};
    line_page1 = line_lo_sum[LINE_LO_W] & ~walk_start_carry_reg;

    out_free = ~out_valid_reg | lq_ready | out_killed;
    emit_line = out_free & walk_valid_reg & ~walk_killed & (lines_left != {NLINE{1'b0}}) &
        (~line_is_last | fills_clear);
    emit_end = out_free & walk_valid_reg & ~walk_killed & (lines_left == {NLINE{1'b0}}) & fills_clear;
    walk_fin = emit_end | (emit_line & line_is_last);
    walk_load = ~walk_valid_reg | walk_killed | walk_fin;
  end

  // Next state
  always @* begin
    if (walk_load) begin
      walk_valid_next       = ready_valid;
      walk_lines_next       = ready_lines;
      walk_fill_pend_next   = ready_fill_pend & ~ready_clr;
      walk_ent_next         = ready_ent;
      walk_tag_next         = ready_tag;
      walk_id_next          = ready_id;
      walk_store_next       = ready_store;
      walk_fof_next         = ready_fof;
      walk_vd_next          = ready_vd;
      walk_rot_next         = ready_rot;
      walk_eew_next         = ready_eew;
      walk_line_lo_next     = ready_line_lo;
      walk_hi_next          = ready_hi;
      walk_hi1_next         = ready_hi1;
      walk_start_carry_next = ready_start_carry;
      walk_ppn0_next        = ready_ppn0;
      walk_ppn1_next        = ready_ppn1;
      walk_pre0_next        = ready_pre0;
      walk_pre1_next        = ready_pre1;
      walk_status0_next     = ready_status0;
      walk_status1_next     = ready_status1;
      walk_line_next        = ready_line;
      walk_fill_next        = ready_fill;
      walk_elem_next        = ready_elem;
    end else begin
      walk_valid_next       = walk_valid_reg;
      walk_lines_next       = emit_line ? (lines_left & ~line_sel) : lines_left;
      walk_fill_pend_next   = walk_fill_pend_reg & ~walk_clr;
      walk_ent_next         = walk_ent_reg;
      walk_tag_next         = walk_tag_reg;
      walk_id_next          = walk_id_reg;
      walk_store_next       = walk_store_reg;
      walk_fof_next         = walk_fof_reg;
      walk_vd_next          = walk_vd_reg;
      walk_rot_next         = walk_rot_reg;
      walk_eew_next         = walk_eew_reg;
      walk_line_lo_next     = walk_line_lo_reg;
      walk_hi_next          = walk_hi_reg;
      walk_hi1_next         = walk_hi1_reg;
      walk_start_carry_next = walk_start_carry_reg;
      walk_ppn0_next        = walk_ppn0_reg;
      walk_ppn1_next        = walk_ppn1_reg;
      walk_pre0_next        = walk_pre0_reg;
      walk_pre1_next        = walk_pre1_reg;
      walk_status0_next     = walk_status0_reg;
      walk_status1_next     = walk_status1_reg;
      walk_line_next        = walk_line_reg;
      walk_fill_next        = walk_fill_reg;
      walk_elem_next        = walk_elem_reg;
    end

    // Line item
    out_valid_next = out_valid_reg & ~lq_ready & ~out_killed;
    out_kind_next  = out_kind_reg;
    out_last_next  = out_last_reg;
    out_store_next = out_store_reg;
    out_ent_next   = out_ent_reg;
    out_tag_next   = out_tag_reg;
    out_fof_next   = out_fof_reg;
    out_va_next    = out_va_reg;
    out_ppn_next   = out_ppn_reg;
    out_pre_next   = out_pre_reg;
    out_status_next = out_status_reg;
    out_bmask_next = out_bmask_reg;
    out_elem_next  = out_elem_reg;
    out_reg_next   = out_reg_reg;
    out_rel_next   = out_rel_reg;
    out_rot_next   = out_rot_reg;
    out_eew_next   = out_eew_reg;
    if (emit_line || emit_end) begin
      out_valid_next = 1'b1;
      out_last_next  = walk_fin;
      out_store_next = walk_store_reg;
      out_ent_next   = walk_ent_reg;
      out_tag_next   = walk_tag_reg;
      out_fof_next   = walk_fof_reg;
      out_rot_next   = walk_rot_reg;
      out_eew_next   = walk_eew_reg;
      if (emit_line) begin
        out_kind_next = walk_store_reg ? `OJV_ITEM_STORE : `OJV_ITEM_LOAD;
        out_va_next = {
          line_lo_sum[LINE_LO_W] ? walk_hi1_reg : walk_hi_reg,
          line_lo_sum[LINE_LO_W-1:0],
          {LOGB{1'b0}}
        };
        out_ppn_next = line_page1 ? walk_ppn1_reg : walk_ppn0_reg;
        out_pre_next = line_page1 ? walk_pre1_reg : walk_pre0_reg;
        out_status_next = line_page1 ? walk_status1_reg : walk_status0_reg;
        out_bmask_next = line_bmask;
        out_elem_next = line_elem;
        out_reg_next = walk_vd_reg + {{(PREG_W - 4) {1'b0}}, line_idx};
        out_rel_next = line_idx;
      end else begin
        out_kind_next  = walk_store_reg ? `OJV_ITEM_STORE_END : `OJV_ITEM_LOAD_END;
        out_va_next    = {walk_hi_reg, walk_line_lo_reg, {LOGB{1'b0}}};
        out_ppn_next   = walk_ppn0_reg;
        out_pre_next   = 1'b0;
        out_status_next = `OJV_TLB_OK;
        out_bmask_next = {VLENB{1'b0}};
        out_elem_next  = {ELEM_W{1'b0}};
        out_reg_next   = walk_vd_reg;
        out_rel_next   = 4'd0;
      end
    end

    // Fill item
    fill_valid_next = fill_valid_reg & ~fl_ready & ~fill_killed;
    fill_tag_next   = fill_tag_reg;
    fill_reg_next   = fill_reg_reg;
    fill_bmask_next = fill_bmask_reg;
    fill_id_next    = fill_id_reg;
    if (fill_emit) begin
      fill_valid_next = 1'b1;
      if (fill_from_walk) begin
        fill_tag_next   = walk_tag_reg;
        fill_reg_next   = walk_vd_reg + {{(PREG_W - 3) {1'b0}}, fill_idx};
        fill_bmask_next = walk_fill_reg[fill_idx*VLENB+:VLENB];
        fill_id_next    = walk_id_reg;
      end else begin
        fill_tag_next   = ready_tag;
        fill_reg_next   = ready_vd + {{(PREG_W - 3) {1'b0}}, fill_idx};
        fill_bmask_next = ready_fill[fill_idx*VLENB+:VLENB];
        fill_id_next    = ready_id;
      end
    end
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_valid_reg <= 1'b0;
      walk_lines_reg <= {NLINE{1'b0}};
      walk_fill_pend_reg <= {NREG{1'b0}};
      out_valid_reg <= 1'b0;
      fill_valid_reg <= 1'b0;
    end else begin
      walk_valid_reg <= walk_valid_next;
      walk_lines_reg <= walk_lines_next;
      walk_fill_pend_reg <= walk_fill_pend_next;
      out_valid_reg <= out_valid_next;
      fill_valid_reg <= fill_valid_next;
    end
  end

  // Datapath registers, not reset
  always @(posedge clk) begin
    walk_ent_reg         <= walk_ent_next;
    walk_tag_reg         <= walk_tag_next;
    walk_id_reg          <= walk_id_next;
    walk_store_reg       <= walk_store_next;
    walk_fof_reg         <= walk_fof_next;
    walk_vd_reg          <= walk_vd_next;
    walk_rot_reg         <= walk_rot_next;
    walk_eew_reg         <= walk_eew_next;
    walk_line_lo_reg     <= walk_line_lo_next;
    walk_hi_reg          <= walk_hi_next;
    walk_hi1_reg         <= walk_hi1_next;
    walk_start_carry_reg <= walk_start_carry_next;
    walk_ppn0_reg        <= walk_ppn0_next;
    walk_ppn1_reg        <= walk_ppn1_next;
    walk_pre0_reg        <= walk_pre0_next;
    walk_pre1_reg        <= walk_pre1_next;
    walk_status0_reg     <= walk_status0_next;
    walk_status1_reg     <= walk_status1_next;
    walk_line_reg        <= walk_line_next;
    walk_fill_reg        <= walk_fill_next;
    walk_elem_reg        <= walk_elem_next;
    out_kind_reg         <= out_kind_next;
    out_last_reg         <= out_last_next;
    out_store_reg        <= out_store_next;
    out_ent_reg          <= out_ent_next;
    out_tag_reg          <= out_tag_next;
    out_fof_reg          <= out_fof_next;
    out_va_reg           <= out_va_next;
    out_ppn_reg          <= out_ppn_next;
    out_pre_reg          <= out_pre_next;
    out_status_reg       <= out_status_next;
    out_bmask_reg        <= out_bmask_next;
    out_elem_reg         <= out_elem_next;
    out_reg_reg          <= out_reg_next;
    out_rel_reg          <= out_rel_next;
    out_rot_reg          <= out_rot_next;
    out_eew_reg          <= out_eew_next;
    fill_tag_reg         <= fill_tag_next;
    fill_reg_reg         <= fill_reg_next;
    fill_bmask_reg       <= fill_bmask_next;
    fill_id_reg          <= fill_id_next;
  end

  // Outputs
  assign ready_take       = walk_load;
  assign ready_fill_clear = ready_clr;
  assign walk_busy        = walk_valid_reg;

  assign lq_valid         = out_valid_reg;
  assign lq_kind          = out_kind_reg;
  assign lq_last          = out_last_reg;
  assign lq_ent           = out_ent_reg;
  assign lq_tag           = out_tag_reg;
  assign lq_fof           = out_fof_reg;
  assign lq_va            = out_va_reg;
  assign lq_pre           = out_store_reg | out_pre_reg;
  assign lq_ppn           = out_ppn_reg;
  assign lq_status        = out_status_reg;
  assign lq_bmask         = out_bmask_reg;
  assign lq_elem          = out_elem_reg;
  assign lq_reg           = out_reg_reg;
  assign lq_rel           = out_rel_reg;
  assign lq_rot           = out_rot_reg;
  assign lq_eew           = out_eew_reg;
  assign pass_done_valid  = out_valid_reg & lq_ready & out_last_reg & ~out_killed;
  assign pass_done_ent    = out_ent_reg;

  assign fl_valid         = fill_valid_reg;
  assign fl_tag           = fill_tag_reg;
  assign fl_reg           = fill_reg_reg;
  assign fl_bmask         = fill_bmask_reg;

endmodule
