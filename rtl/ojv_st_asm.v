// Store line assembly from the data slots
//
// Each store item reads at most one slot per cycle: the low part of a line
// (group register rel - 1) normally comes from the carry register, which holds
// the slot read for the previous line, so an in-order store reads one slot per
// line whether it is aligned or not. We rotate the two halves into line order
// in a stage of their own and queue finished lines for the write tracker.
// Reads are issued only when the queue has room, so nothing past the slot read
// ever stalls.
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

    output wire [  $clog2(NUM_OPS)-1:0] lk_ent,
    output wire [                  3:0] lk_rel,
    input  wire [$clog2(NUM_SLOTS)-1:0] lk_slot_lo,
    input  wire [$clog2(NUM_SLOTS)-1:0] lk_slot_hi,

    output wire                         slot_rd_en,
    output wire [$clog2(NUM_SLOTS)-1:0] slot_rd_addr,
    input  wire [             VLEN-1:0] slot_rd_data,

    output wire                       end_free_valid,
    output wire [$clog2(NUM_OPS)-1:0] end_free_ent,
    output wire                       rd_free_valid,
    output wire [$clog2(NUM_OPS)-1:0] rd_free_ent,

    output wire                           q_valid,
    input  wire                           q_ready,
    output wire                           q_is_line,
    output wire                           q_end,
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
  localparam Q_DEPTH = 4;
  localparam QCNT_W = $clog2(Q_DEPTH + 1);
  localparam Q_W = 1 + ENT_W + LINE_W + VLENB + VLEN;

  // Item waiting for its slot reads
  reg               in_valid_reg;
  reg               in_valid_next;
  reg               in_phase_reg;
  reg               in_phase_next;
  reg               in_end_reg;
  reg               in_end_next;
  reg  [ ENT_W-1:0] in_ent_reg;
  reg  [ ENT_W-1:0] in_ent_next;
  reg  [LINE_W-1:0] in_line_reg;
  reg  [LINE_W-1:0] in_line_next;
  reg  [ VLENB-1:0] in_bmask_reg;
  reg  [ VLENB-1:0] in_bmask_next;
  reg  [ REL_W-1:0] in_rel_reg;
  reg  [ REL_W-1:0] in_rel_next;
  reg  [ ROT_W-1:0] in_rot_reg;
  reg  [ ROT_W-1:0] in_rot_next;
  reg               in_need_lo_reg;
  reg               in_need_lo_next;
  reg               in_need_hi_reg;
  reg               in_need_hi_next;
  reg  [SLOT_W-1:0] in_slot_lo_reg;
  reg  [SLOT_W-1:0] in_slot_lo_next;
  reg  [SLOT_W-1:0] in_slot_hi_reg;
  reg  [SLOT_W-1:0] in_slot_hi_next;

  // What the carry register will hold once the reads issued so far land
  reg               tag_valid_reg;
  reg               tag_valid_next;
  reg  [ ENT_W-1:0] tag_ent_reg;
  reg  [ ENT_W-1:0] tag_ent_next;
  reg  [ REL_W-1:0] tag_rel_reg;
  reg  [ REL_W-1:0] tag_rel_next;

  // Slot read in flight
  reg               rd_valid_reg;
  reg               rd_valid_next;
  reg               rd_read_reg;
  reg               rd_read_next;
  reg               rd_last_reg;
  reg               rd_last_next;
  reg               rd_lo_now_reg;
  reg               rd_lo_now_next;
  reg               rd_end_reg;
  reg               rd_end_next;
  reg  [ ENT_W-1:0] rd_ent_reg;
  reg  [ ENT_W-1:0] rd_ent_next;
  reg  [LINE_W-1:0] rd_line_reg;
  reg  [LINE_W-1:0] rd_line_next;
  reg  [ VLENB-1:0] rd_bmask_reg;
  reg  [ VLENB-1:0] rd_bmask_next;
  reg  [ ROT_W-1:0] rd_rot_reg;
  reg  [ ROT_W-1:0] rd_rot_next;

  reg  [  VLEN-1:0] carry_reg;
  reg  [  VLEN-1:0] carry_next;

  // Rotate stage
  reg               sh_valid_reg;
  reg               sh_valid_next;
  reg               sh_end_reg;
  reg               sh_end_next;
  reg  [ ENT_W-1:0] sh_ent_reg;
  reg  [ ENT_W-1:0] sh_ent_next;
  reg  [LINE_W-1:0] sh_line_reg;
  reg  [LINE_W-1:0] sh_line_next;
  reg  [ VLENB-1:0] sh_bmask_reg;
  reg  [ VLENB-1:0] sh_bmask_next;
  reg  [ ROT_W-1:0] sh_rot_reg;
  reg  [ ROT_W-1:0] sh_rot_next;
  reg  [  VLEN-1:0] sh_hi_reg;
  reg  [  VLEN-1:0] sh_hi_next;
  reg  [  VLEN-1:0] sh_lo_reg;
  reg  [  VLEN-1:0] sh_lo_next;

  reg               carry_hit;
  reg               read_lo;
  reg               room;
  reg               in_done;
  reg               issue;
  reg  [SLOT_W-1:0] issue_slot;
  reg  [ VLENB-1:0] low_bytes;

  wire [   ROT_W:0] back_bytes;
  wire [2*VLEN-1:0] pair;
  // Only the low half of the shifted pair is the line
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*VLEN-1:0] pair_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   Q_W-1:0] q_in;
  wire [   Q_W-1:0] q_out;
  // Always high by the room check; the bound checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire              q_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QCNT_W-1:0] q_count;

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
    in_slot_lo_next = in_slot_lo_reg;
    in_slot_hi_next = in_slot_hi_reg;
    tag_valid_next = tag_valid_reg;
    tag_ent_next = tag_ent_reg;
    tag_rel_next = tag_rel_reg;

    // Read sequencing: low half first unless the carry has it
    carry_hit = tag_valid_reg && (tag_ent_reg == in_ent_reg) && (tag_rel_reg == in_rel_reg - 1'b1);
    read_lo = in_need_lo_reg & ~in_phase_reg & ~carry_hit;
    room = ({{(QCNT_W - 1) {1'b0}}, rd_valid_reg & rd_last_reg} +
            {{(QCNT_W - 1) {1'b0}}, sh_valid_reg} + q_count) < Q_DEPTH[QCNT_W-1:0];
    issue = 1'b0;
    issue_slot = in_slot_hi_reg;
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
    if (in_valid_reg && room) begin
      rd_valid_next = 1'b1;
      if (read_lo) begin
        issue = 1'b1;
        issue_slot = in_slot_lo_reg;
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
      in_need_lo_next = |(sl_bmask & low_bytes);
      in_need_hi_next = |(sl_bmask & ~low_bytes);
      in_slot_lo_next = lk_slot_lo;
      in_slot_hi_next = lk_slot_hi;
    end
  end

  // Slot data: halves of the line, and the carry for the next one
  always @* begin
    carry_next = carry_reg;
    if (rd_valid_reg && rd_read_reg) begin
      carry_next = slot_rd_data;
    end
    sh_valid_next = rd_valid_reg & rd_last_reg;
    sh_end_next   = rd_end_reg;
    sh_ent_next   = rd_ent_reg;
    sh_line_next  = rd_line_reg;
    sh_bmask_next = rd_bmask_reg;
    sh_rot_next   = rd_rot_reg;
    sh_hi_next    = slot_rd_data;
    sh_lo_next    = rd_lo_now_reg ? slot_rd_data : carry_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg  <= 1'b0;
      in_phase_reg  <= 1'b0;
      tag_valid_reg <= 1'b0;
      rd_valid_reg  <= 1'b0;
      sh_valid_reg  <= 1'b0;
    end else begin
      in_valid_reg  <= in_valid_next;
      in_phase_reg  <= in_phase_next;
      tag_valid_reg <= tag_valid_next;
      rd_valid_reg  <= rd_valid_next;
      sh_valid_reg  <= sh_valid_next;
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
    in_slot_lo_reg <= in_slot_lo_next;
    in_slot_hi_reg <= in_slot_hi_next;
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
    carry_reg      <= carry_next;
    sh_end_reg     <= sh_end_next;
    sh_ent_reg     <= sh_ent_next;
    sh_line_reg    <= sh_line_next;
    sh_bmask_reg   <= sh_bmask_next;
    sh_rot_reg     <= sh_rot_next;
    sh_hi_reg      <= sh_hi_next;
    sh_lo_reg      <= sh_lo_next;
  end

  // Line byte k is hi byte k - rot for k >= rot, else lo byte 64 - rot + k
  assign back_bytes = VLENB[ROT_W:0] - {1'b0, sh_rot_reg};
  assign pair = {sh_hi_reg, sh_lo_reg};
  assign pair_shifted = pair >> {back_bytes, 3'b000};

  assign q_in = {sh_end_reg, sh_ent_reg, sh_line_reg, sh_bmask_reg, pair_shifted[VLEN-1:0]};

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

  assign {q_end, q_ent, q_line, q_strb, q_data} = q_out;
  assign q_is_line = |q_strb;

  assign sl_ready = rst_n & (~in_valid_reg | in_done);
  assign lk_ent = sl_ent;
  assign lk_rel = sl_rel;
  assign slot_rd_en = issue;
  assign slot_rd_addr = issue_slot;
  assign end_free_valid = in_done & in_end_reg;
  assign end_free_ent = in_ent_reg;
  assign rd_free_valid = issue;
  assign rd_free_ent = in_ent_reg;

  assign idle = ~in_valid_reg & ~rd_valid_reg & ~sh_valid_reg & ~q_valid;

endmodule
