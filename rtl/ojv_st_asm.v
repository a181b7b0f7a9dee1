// Store line assembly from the data slots
//
// Each store item reads at most one slot per cycle: the low part of a line
// (group register rel - 1) normally comes from the carry register, which holds
// the slot read for the previous line, so an in-order store reads one slot per
// line whether it is aligned or not. We rotate the two halves into line order
// in a stage of their own and queue finished lines for the write tracker.
// A list line reads each group register its pieces use, one per cycle, and
// merges the bytes of each read into an accumulator by a per-byte plan that
// the last covering piece decides. Reads are issued only when the queue has
// room, so nothing past the slot read ever stalls. Slot words are corrected
// in a decode stage after the read, and a bad-byte vector follows the data
// through the carry, the merge and the rotation; a line with a strobed bad
// byte leaves as an item without strobes and is reported.
`include "ojv_defs.vh"

module ojv_st_asm #(
    parameter VLEN      = 512,
    parameter NUM_OPS   = 8,
    parameter NUM_SLOTS = 32,
    parameter PA_W      = 48
) (
    input wire clk,
    input wire rst_n,

    input  wire                           sl_valid,
    output wire                           sl_ready,
    input  wire                           sl_end,
    input  wire [    $clog2(NUM_OPS)-1:0] sl_ent,
    input  wire [PA_W-$clog2(VLEN/8)-1:0] sl_line,
    input  wire [             VLEN/8-1:0] sl_bmask,
    input  wire [                    3:0] sl_rel,
    input  wire [     $clog2(VLEN/8)-1:0] sl_rot,
    input  wire                           sl_list,
    input  wire                           sl_ord,
    input  wire [         `OJV_PCS_W-1:0] sl_pieces,

    output wire [    $clog2(NUM_OPS)-1:0] lk_ent,
    input  wire [8*$clog2(NUM_SLOTS)-1:0] lk_row,

    output wire                         slot_rd_en,
    output wire [$clog2(NUM_SLOTS)-1:0] slot_rd_addr,
    input  wire [      VLEN+VLEN/8-1:0] slot_rd_data,

    output wire                       end_free_valid,
    output wire [$clog2(NUM_OPS)-1:0] end_free_ent,
    output wire                       rd_free_valid,
    output wire [$clog2(NUM_OPS)-1:0] rd_free_ent,

    output wire [                    3:0] ce_sd_count,
    output wire                           err_valid,
    output wire [PA_W-$clog2(VLEN/8)-1:0] err_line,

    output wire                           q_valid,
    input  wire                           q_ready,
    output wire                           q_is_line,
    output wire                           q_end,
    output wire                           q_ord,
    output wire [    $clog2(NUM_OPS)-1:0] q_ent,
    output wire [PA_W-$clog2(VLEN/8)-1:0] q_line,
    output wire [             VLEN/8-1:0] q_strb,
    output wire [               VLEN-1:0] q_data,

    output wire idle
);

  localparam VLENB = VLEN / 8;
  localparam ENT_W = $clog2(NUM_OPS);
  localparam SLOT_W = $clog2(NUM_SLOTS);
  localparam ROT_W = $clog2(VLENB);
  localparam LINE_W = PA_W - ROT_W;
  localparam REL_W = 4;
  localparam GRANS = VLEN / `OJV_GRAN_W;
  localparam Q_DEPTH = 5;
  localparam QCNT_W = $clog2(Q_DEPTH + 1);
  localparam Q_W = 2 + ENT_W + LINE_W + VLENB + VLEN;
  localparam MAX_REGS = 8;
  localparam RSEL_W = 3;
  localparam ROW_W = MAX_REGS * SLOT_W;

  // Item waiting for its slot reads
  reg                              in_valid_reg;
  reg                              in_valid_next;
  reg                              in_phase_reg;
  reg                              in_phase_next;
  reg                              in_end_reg;
  reg                              in_end_next;
  reg     [             ENT_W-1:0] in_ent_reg;
  reg     [             ENT_W-1:0] in_ent_next;
  reg     [            LINE_W-1:0] in_line_reg;
  reg     [            LINE_W-1:0] in_line_next;
  reg     [             VLENB-1:0] in_bmask_reg;
  reg     [             VLENB-1:0] in_bmask_next;
  reg     [             REL_W-1:0] in_rel_reg;
  reg     [             REL_W-1:0] in_rel_next;
  reg     [             ROT_W-1:0] in_rot_reg;
  reg     [             ROT_W-1:0] in_rot_next;
  reg                              in_need_lo_reg;
  reg                              in_need_lo_next;
  reg                              in_need_hi_reg;
  reg                              in_need_hi_next;
  reg     [             ROW_W-1:0] in_row_reg;
  reg     [             ROW_W-1:0] in_row_next;
  reg                              in_list_reg;
  reg                              in_list_next;
  reg                              in_ord_reg;
  reg                              in_ord_next;
  reg     [        `OJV_PCS_W-1:0] in_pieces_reg;
  reg     [        `OJV_PCS_W-1:0] in_pieces_next;
  reg     [          MAX_REGS-1:0] in_rels_reg;
  reg     [          MAX_REGS-1:0] in_rels_next;

  // What the carry register will hold once the reads issued so far land
  reg                              tag_valid_reg;
  reg                              tag_valid_next;
  reg     [             ENT_W-1:0] tag_ent_reg;
  reg     [             ENT_W-1:0] tag_ent_next;
  reg     [             REL_W-1:0] tag_rel_reg;
  reg     [             REL_W-1:0] tag_rel_next;

  // Slot read in flight
  reg                              rd_valid_reg;
  reg                              rd_valid_next;
  reg                              rd_read_reg;
  reg                              rd_read_next;
  reg                              rd_last_reg;
  reg                              rd_last_next;
  reg                              rd_lo_now_reg;
  reg                              rd_lo_now_next;
  reg                              rd_end_reg;
  reg                              rd_end_next;
  reg     [             ENT_W-1:0] rd_ent_reg;
  reg     [             ENT_W-1:0] rd_ent_next;
  reg     [            LINE_W-1:0] rd_line_reg;
  reg     [            LINE_W-1:0] rd_line_next;
  reg     [             VLENB-1:0] rd_bmask_reg;
  reg     [             VLENB-1:0] rd_bmask_next;
  reg     [             ROT_W-1:0] rd_rot_reg;
  reg     [             ROT_W-1:0] rd_rot_next;
  reg                              rd_list_reg;
  reg                              rd_list_next;
  reg                              rd_ord_reg;
  reg                              rd_ord_next;
  reg     [             VLENB-1:0] rd_take_reg;
  reg     [             VLENB-1:0] rd_take_next;
  reg     [       VLENB*ROT_W-1:0] rd_src_reg;
  reg     [       VLENB*ROT_W-1:0] rd_src_next;

  // Decode stage
  reg                              dc_valid_reg;
  reg                              dc_read_reg;
  reg                              dc_last_reg;
  reg                              dc_lo_now_reg;
  reg                              dc_end_reg;
  reg     [             ENT_W-1:0] dc_ent_reg;
  reg     [            LINE_W-1:0] dc_line_reg;
  reg     [             VLENB-1:0] dc_bmask_reg;
  reg     [             ROT_W-1:0] dc_rot_reg;
  reg                              dc_list_reg;
  reg                              dc_ord_reg;
  reg     [             VLENB-1:0] dc_take_reg;
  reg     [       VLENB*ROT_W-1:0] dc_src_reg;
  reg     [              VLEN-1:0] dc_data_reg;
  reg     [             VLENB-1:0] dc_bad_reg;
  reg     [             VLENB-1:0] dc_bad_next;
  reg     [                   3:0] ce_reg;
  reg     [                   3:0] ce_next;

  reg     [              VLEN-1:0] carry_reg;
  reg     [              VLEN-1:0] carry_next;
  reg     [             VLENB-1:0] carry_bad_reg;
  reg     [             VLENB-1:0] carry_bad_next;

  // List line being merged
  reg     [              VLEN-1:0] acc_reg;
  reg     [              VLEN-1:0] acc_next;
  reg     [             VLENB-1:0] acc_bad_reg;
  reg     [             VLENB-1:0] acc_bad_next;

  // Rotate stage
  reg                              sh_valid_reg;
  reg                              sh_valid_next;
  reg                              sh_end_reg;
  reg                              sh_end_next;
  reg     [             ENT_W-1:0] sh_ent_reg;
  reg     [             ENT_W-1:0] sh_ent_next;
  reg     [            LINE_W-1:0] sh_line_reg;
  reg     [            LINE_W-1:0] sh_line_next;
  reg     [             VLENB-1:0] sh_bmask_reg;
  reg     [             VLENB-1:0] sh_bmask_next;
  reg     [             ROT_W-1:0] sh_rot_reg;
  reg     [             ROT_W-1:0] sh_rot_next;
  reg                              sh_list_reg;
  reg                              sh_list_next;
  reg                              sh_ord_reg;
  reg                              sh_ord_next;
  reg     [              VLEN-1:0] sh_hi_reg;
  reg     [              VLEN-1:0] sh_hi_next;
  reg     [              VLEN-1:0] sh_lo_reg;
  reg     [              VLEN-1:0] sh_lo_next;
  reg     [             VLENB-1:0] sh_hi_bad_reg;
  reg     [             VLENB-1:0] sh_hi_bad_next;
  reg     [             VLENB-1:0] sh_lo_bad_reg;
  reg     [             VLENB-1:0] sh_lo_bad_next;

  // Suppressed line report
  reg                              err_valid_reg;
  reg     [            LINE_W-1:0] err_line_reg;

  reg                              carry_hit;
  reg                              read_lo;
  reg                              room;
  reg                              in_done;
  reg                              issue;
  reg     [            SLOT_W-1:0] issue_slot;
  reg     [             VLENB-1:0] low_bytes;
  reg     [            RSEL_W-1:0] rel_hi;
  reg     [            RSEL_W-1:0] rel_lo;
  reg     [          MAX_REGS-1:0] sl_rels;
  reg     [            RSEL_W-1:0] list_rel;
  reg     [          MAX_REGS-1:0] rels_left;

  // List merge plan
  reg     [ `OJV_PIECES*VLENB-1:0] piece_bytes;
  reg     [ `OJV_PIECES*ROT_W-1:0] delta;
  reg     [`OJV_PIECES*RSEL_W-1:0] piece_rel;
  reg     [             VLENB-1:0] plan_valid;
  reg     [      VLENB*RSEL_W-1:0] plan_rel;
  reg     [       VLENB*ROT_W-1:0] plan_src;
  reg     [             ROT_W-1:0] src_byte;
  // Assembly does not need the element index of a piece
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [         `OJV_PC_W-1:0] piece;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                          p;
  integer                          k;

  wire    [               ROT_W:0] back_bytes;
  wire    [            2*VLEN-1:0] pair;
  // Only the low half of the shifted pair is the line
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [            2*VLEN-1:0] pair_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  // Only the low half of the shifted bad pair is the line
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [           2*VLENB-1:0] bad_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [             VLENB-1:0] line_bad;
  wire                             suppress;
  wire    [              VLEN-1:0] slot_fixed;
  wire    [             GRANS-1:0] slot_corrected;
  wire    [             GRANS-1:0] slot_uncorrectable;
  wire    [               Q_W-1:0] q_in;
  wire    [               Q_W-1:0] q_out;
  // Always high by the room check; the bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire                             q_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [            QCNT_W-1:0] q_count;

  // Merge plan of the list line: the last piece that covers a byte supplies it
  always @* begin
    for (p = 0; p < `OJV_PIECES; p = p + 1) begin
      piece = in_pieces_reg[p*`OJV_PC_W+:`OJV_PC_W];
      piece_bytes[p*VLENB+:VLENB] = {VLENB{piece[`OJV_PC_VALID]}} &
          (~({VLENB{1'b1}} << ({1'b0, piece[`OJV_PC_LEN]} + 4'd1)) << piece[`OJV_PC_OFF]);
      delta[p*ROT_W+:ROT_W] = piece[`OJV_PC_RBY] - piece[`OJV_PC_OFF];
      piece_rel[p*RSEL_W+:RSEL_W] = piece[`OJV_PC_REL];
    end
    plan_valid = {VLENB{1'b0}};
    plan_rel   = {(VLENB * RSEL_W) {1'b0}};
    plan_src   = {(VLENB * ROT_W) {1'b0}};
    for (k = 0; k < VLENB; k = k + 1) begin
      for (p = 0; p < `OJV_PIECES; p = p + 1) begin
        if (piece_bytes[p*VLENB+k]) begin
          plan_valid[k] = 1'b1;
          plan_rel[k*RSEL_W+:RSEL_W] = piece_rel[p*RSEL_W+:RSEL_W];
          plan_src[k*ROT_W+:ROT_W] = k[ROT_W-1:0] + delta[p*ROT_W+:ROT_W];
        end
      end
    end

    // Group registers the incoming list line reads
    sl_rels = {MAX_REGS{1'b0}};
    for (p = 0; p < `OJV_PIECES; p = p + 1) begin
      piece = sl_pieces[p*`OJV_PC_W+:`OJV_PC_W];
      if (piece[`OJV_PC_VALID]) begin
        sl_rels[piece[`OJV_PC_REL]] = 1'b1;
      end
    end

    // Lowest register still to read
    list_rel = {RSEL_W{1'b0}};
    for (p = MAX_REGS - 1; p >= 0; p = p - 1) begin
      if (in_rels_reg[p]) begin
        list_rel = p[RSEL_W-1:0];
      end
    end
    rels_left = in_rels_reg & (in_rels_reg - 1'b1);
  end

  // Which halves of the incoming line carry strobed bytes
  always @* begin
    low_bytes = ~({VLENB{1'b1}} << sl_rot);
    in_valid_next = in_valid_reg;
    in_phase_next = in_phase_reg;
    in_end_next = in_end_reg;
    in_ent_next = in_ent_reg;
    in_line_next = in_line_reg;
    in_bmask_next = in_bmask_reg;
    in_rel_next = in_rel_reg;
    in_rot_next = in_rot_reg;
    in_need_lo_next = in_need_lo_reg;
    in_need_hi_next = in_need_hi_reg;
    in_row_next = in_row_reg;
    in_list_next = in_list_reg;
    in_ord_next = in_ord_reg;
    in_pieces_next = in_pieces_reg;
    in_rels_next = in_rels_reg;
    tag_valid_next = tag_valid_reg;
    tag_ent_next = tag_ent_reg;
    tag_rel_next = tag_rel_reg;

    // Read sequencing: low half first unless the carry has it
    carry_hit = tag_valid_reg && (tag_ent_reg == in_ent_reg) && (tag_rel_reg == in_rel_reg - 1'b1);
    read_lo = in_need_lo_reg & ~in_phase_reg & ~carry_hit;
    room = ({{(QCNT_W - 1) {1'b0}}, rd_valid_reg & rd_last_reg} +
            {{(QCNT_W - 1) {1'b0}}, dc_valid_reg & dc_last_reg} +
            {{(QCNT_W - 1) {1'b0}}, sh_valid_reg} + q_count) < Q_DEPTH[QCNT_W-1:0];

    // Register 8 of a group is only ever the low half of a line, so bit 3 drops out
    rel_hi = in_rel_reg[RSEL_W-1:0];
    rel_lo = in_rel_reg[RSEL_W-1:0] - 1'b1;
    issue = 1'b0;
    issue_slot = in_row_reg[rel_hi*SLOT_W+:SLOT_W];
    in_done = 1'b0;
    rd_valid_next = 1'b0;
    rd_read_next = 1'b0;
    rd_last_next = 1'b0;
    rd_lo_now_next = 1'b0;
    rd_end_next = in_end_reg;
    rd_ent_next = in_ent_reg;
    rd_line_next = in_line_reg;
    rd_bmask_next = in_bmask_reg;
    rd_rot_next = in_rot_reg;
    rd_list_next = in_list_reg;
    rd_ord_next = in_ord_reg;
    for (k = 0; k < VLENB; k = k + 1) begin
      rd_take_next[k] = plan_valid[k] & (plan_rel[k*RSEL_W+:RSEL_W] == list_rel);
    end
    rd_src_next = plan_src;
    if (in_valid_reg && room) begin
      rd_valid_next = 1'b1;
      if (in_list_reg && (in_rels_reg != {MAX_REGS{1'b0}})) begin
        // The carry register is overwritten, so it stops matching any line
        issue = 1'b1;
        issue_slot = in_row_reg[list_rel*SLOT_W+:SLOT_W];
        rd_read_next = 1'b1;
        rd_last_next = (rels_left == {MAX_REGS{1'b0}});
        in_done = (rels_left == {MAX_REGS{1'b0}});
        in_rels_next = rels_left;
        tag_valid_next = 1'b0;
      end else if (read_lo) begin
        issue = 1'b1;
        issue_slot = in_row_reg[rel_lo*SLOT_W+:SLOT_W];
        rd_read_next = 1'b1;
        rd_lo_now_next = ~in_need_hi_reg;
        rd_last_next = ~in_need_hi_reg;
        in_done = ~in_need_hi_reg;
        in_phase_next = 1'b1;
        tag_valid_next = 1'b1;
        tag_ent_next = in_ent_reg;
        tag_rel_next = in_rel_reg - 1'b1;
      end else if (in_need_hi_reg) begin
        issue = 1'b1;
        rd_read_next = 1'b1;
        rd_last_next = 1'b1;
        in_done = 1'b1;
        tag_valid_next = 1'b1;
        tag_ent_next = in_ent_reg;
        tag_rel_next = in_rel_reg;
      end else begin
        rd_last_next = 1'b1;
        in_done = 1'b1;
      end
    end
    if (in_done) begin
      in_valid_next = 1'b0;
      in_phase_next = 1'b0;
      if (in_end_reg) begin
        tag_valid_next = 1'b0;
      end
    end

    // Next item; its slots were mapped during capture and are stable here
    if (sl_valid && sl_ready) begin
      in_valid_next = 1'b1;
      in_phase_next = 1'b0;
      in_end_next = sl_end;
      in_ent_next = sl_ent;
      in_line_next = sl_line;
      in_bmask_next = sl_bmask;
      in_rel_next = sl_rel;
      in_rot_next = sl_rot;
      in_need_lo_next = ~sl_list & |(sl_bmask & low_bytes);
      in_need_hi_next = ~sl_list & |(sl_bmask & ~low_bytes);
      in_row_next = lk_row;
      in_list_next = sl_list;
      in_ord_next = sl_ord;
      in_pieces_next = sl_pieces;
      in_rels_next = sl_list ? sl_rels : {MAX_REGS{1'b0}};
    end
  end

  // Slot decode
  genvar gran;
  generate
    for (gran = 0; gran < GRANS; gran = gran + 1) begin : g_dec
      ojv_secded_dec u_dec (
          .data         (slot_rd_data[gran*`OJV_GRAN_W+:`OJV_GRAN_W]),
          .check        (slot_rd_data[VLEN+gran*`OJV_CHK_W+:`OJV_CHK_W]),
          .data_out     (slot_fixed[gran*`OJV_GRAN_W+:`OJV_GRAN_W]),
          .corrected    (slot_corrected[gran]),
          .uncorrectable(slot_uncorrectable[gran])
      );
    end
  endgenerate

  always @* begin
    ce_next = 4'd0;
    for (k = 0; k < GRANS; k = k + 1) begin
      ce_next = ce_next + {3'd0, rd_valid_reg & rd_read_reg & slot_corrected[k]};
      dc_bad_next[k*8+:8] = {8{slot_uncorrectable[k]}};
    end
  end

  // Slot data: halves of the line, the carry for the next one, list merge
  always @* begin
    carry_next = carry_reg;
    carry_bad_next = carry_bad_reg;
    if (dc_valid_reg && dc_read_reg) begin
      carry_next = dc_data_reg;
      carry_bad_next = dc_bad_reg;
    end
    acc_next = acc_reg;
    acc_bad_next = acc_bad_reg;
    src_byte = {ROT_W{1'b0}};
    if (dc_valid_reg && dc_read_reg && dc_list_reg) begin
      for (k = 0; k < VLENB; k = k + 1) begin
        src_byte = dc_src_reg[k*ROT_W+:ROT_W];
        if (dc_take_reg[k]) begin
          acc_next[k*8+:8] = dc_data_reg[{src_byte, 3'b000}+:8];
          acc_bad_next[k]  = dc_bad_reg[src_byte];
        end
      end
    end
    sh_valid_next  = dc_valid_reg & dc_last_reg;
    sh_end_next    = dc_end_reg;
    sh_ent_next    = dc_ent_reg;
    sh_line_next   = dc_line_reg;
    sh_bmask_next  = dc_bmask_reg;
    sh_rot_next    = dc_rot_reg;
    sh_list_next   = dc_list_reg;
    sh_ord_next    = dc_ord_reg;
    sh_hi_next     = dc_list_reg ? acc_next : dc_data_reg;
    sh_lo_next     = dc_lo_now_reg ? dc_data_reg : carry_reg;
    sh_hi_bad_next = dc_list_reg ? acc_bad_next : dc_bad_reg;
    sh_lo_bad_next = dc_lo_now_reg ? dc_bad_reg : carry_bad_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg  <= 1'b0;
      in_phase_reg  <= 1'b0;
      tag_valid_reg <= 1'b0;
      rd_valid_reg  <= 1'b0;
      dc_valid_reg  <= 1'b0;
      sh_valid_reg  <= 1'b0;
      ce_reg        <= 4'd0;
      err_valid_reg <= 1'b0;
    end else begin
      in_valid_reg  <= in_valid_next;
      in_phase_reg  <= in_phase_next;
      tag_valid_reg <= tag_valid_next;
      rd_valid_reg  <= rd_valid_next;
      dc_valid_reg  <= rd_valid_reg;
      sh_valid_reg  <= sh_valid_next;
      ce_reg        <= ce_next;
      err_valid_reg <= sh_valid_reg & suppress;
    end
  end

  // Payload registers, not reset
  always @(posedge clk) begin
    in_end_reg     <= in_end_next;
    in_ent_reg     <= in_ent_next;
    in_line_reg    <= in_line_next;
    in_bmask_reg   <= in_bmask_next;
    in_rel_reg     <= in_rel_next;
    in_rot_reg     <= in_rot_next;
    in_need_lo_reg <= in_need_lo_next;
    in_need_hi_reg <= in_need_hi_next;
    in_row_reg     <= in_row_next;
    in_list_reg    <= in_list_next;
    in_ord_reg     <= in_ord_next;
    in_pieces_reg  <= in_pieces_next;
    in_rels_reg    <= in_rels_next;
    tag_ent_reg    <= tag_ent_next;
    tag_rel_reg    <= tag_rel_next;
    rd_read_reg    <= rd_read_next;
    rd_last_reg    <= rd_last_next;
    rd_lo_now_reg  <= rd_lo_now_next;
    rd_end_reg     <= rd_end_next;
    rd_ent_reg     <= rd_ent_next;
    rd_line_reg    <= rd_line_next;
    rd_bmask_reg   <= rd_bmask_next;
    rd_rot_reg     <= rd_rot_next;
    rd_list_reg    <= rd_list_next;
    rd_ord_reg     <= rd_ord_next;
    rd_take_reg    <= rd_take_next;
    rd_src_reg     <= rd_src_next;
    dc_read_reg    <= rd_read_reg;
    dc_last_reg    <= rd_last_reg;
    dc_lo_now_reg  <= rd_lo_now_reg;
    dc_end_reg     <= rd_end_reg;
    dc_ent_reg     <= rd_ent_reg;
    dc_line_reg    <= rd_line_reg;
    dc_bmask_reg   <= rd_bmask_reg;
    dc_rot_reg     <= rd_rot_reg;
    dc_list_reg    <= rd_list_reg;
    dc_ord_reg     <= rd_ord_reg;
    dc_take_reg    <= rd_take_reg;
    dc_src_reg     <= rd_src_reg;
    dc_data_reg    <= slot_fixed;
    dc_bad_reg     <= dc_bad_next;
    carry_reg      <= carry_next;
    carry_bad_reg  <= carry_bad_next;
    acc_reg        <= acc_next;
    acc_bad_reg    <= acc_bad_next;
    sh_end_reg     <= sh_end_next;
    sh_ent_reg     <= sh_ent_next;
    sh_line_reg    <= sh_line_next;
    sh_bmask_reg   <= sh_bmask_next;
    sh_rot_reg     <= sh_rot_next;
    sh_list_reg    <= sh_list_next;
    sh_ord_reg     <= sh_ord_next;
    sh_hi_reg      <= sh_hi_next;
    sh_lo_reg      <= sh_lo_next;
    sh_hi_bad_reg  <= sh_hi_bad_next;
    sh_lo_bad_reg  <= sh_lo_bad_next;
    err_line_reg   <= sh_line_reg;
  end

  // Line byte k is hi byte k - rot for k >= rot, else lo byte 64 - rot + k
  assign back_bytes = VLENB[ROT_W:0] - {1'b0, sh_rot_reg};
  assign pair = {sh_hi_reg, sh_lo_reg};
  assign pair_shifted = pair >> {back_bytes, 3'b000};

  // A line with a strobed bad byte loses its strobes, so the tracker only counts it off
  assign bad_shifted = {sh_hi_bad_reg, sh_lo_bad_reg} >> back_bytes;
  assign line_bad = sh_list_reg ? sh_hi_bad_reg : bad_shifted[VLENB-1:0];
  assign suppress = |(line_bad & sh_bmask_reg);

  assign q_in = {
    sh_end_reg,
    sh_ord_reg,
    sh_ent_reg,
    sh_line_reg,
    suppress ? {VLENB{1'b0}} : sh_bmask_reg,
    sh_list_reg ? sh_hi_reg : pair_shifted[VLEN-1:0]
  };

  // Room is checked before the read, so the queue never refuses a push
  ojv_fifo #(
      .WIDTH(Q_W),
      .DEPTH(Q_DEPTH)
  ) u_line_q (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(sh_valid_reg),
      .s_ready(q_in_ready),
      .s_data (q_in),
      .m_valid(q_valid),
      .m_ready(q_ready),
      .m_data (q_out),
      .count  (q_count)
  );

  assign {q_end, q_ord, q_ent, q_line, q_strb, q_data} = q_out;
  assign q_is_line = |q_strb;

  assign sl_ready = rst_n & (~in_valid_reg | in_done);
  assign lk_ent = sl_ent;
  assign slot_rd_en = issue;
  assign slot_rd_addr = issue_slot;
  assign end_free_valid = in_done & in_end_reg;
  assign end_free_ent = in_ent_reg;
  assign rd_free_valid = issue;
  assign rd_free_ent = in_ent_reg;

  assign ce_sd_count = ce_reg;
  assign err_valid = err_valid_reg;
  assign err_line = err_line_reg;

  assign idle = ~in_valid_reg & ~rd_valid_reg & ~dc_valid_reg & ~sh_valid_reg & ~q_valid & ~err_valid_reg;

endmodule
