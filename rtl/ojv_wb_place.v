// Load writeback placement: rotated line stage, write slot, carry and VRF write
//
// We rotate the corrected line into register byte order and give the one VRF
// write slot to fills first, then to a carry whose tag waits only for it,
// then to the line. The part of a misaligned line that belongs to its own
// register waits in the carry register, so the next line of the same op can
// complete that register in one write.
`include "ojv_defs.vh"

module ojv_wb_place #(
    parameter VLEN = 512
) (
    input wire clk,
    input wire rst_n,

    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    // Corrected line from the decode stage
    input  wire                      d_valid,
    output wire                      d_adv,
    input  wire                      d_live,
    input  wire                      d_err,
    input  wire                      d_dbe,
    input  wire [   `OJV_ELEM_W-1:0] d_dbe_elem,
    input  wire [    `OJV_TAG_W-1:0] d_tag,
    input  wire [          VLEN-1:0] d_data,
    input  wire [        VLEN/8-1:0] d_bmask,
    input  wire [   `OJV_ELEM_W-1:0] d_elem,
    input  wire [   `OJV_PREG_W-1:0] d_reg,
    input  wire [$clog2(VLEN/8)-1:0] d_rot,
    input  wire                      d_list,
    input  wire [    `OJV_PCS_W-1:0] d_pieces,

    input  wire                   fl_valid,
    output wire                   fl_ready,
    input  wire [ `OJV_TAG_W-1:0] fl_tag,
    input  wire [`OJV_PREG_W-1:0] fl_reg,
    input  wire [     VLEN/8-1:0] fl_bmask,
    input  wire                   fl_restore,
    input  wire [       VLEN-1:0] fl_data,

    // Restore fills are counted by the completion side
    output wire restore_valid,
    input  wire restore_match,

    // Line counted off, with its error
    output wire                    used_valid,
    output wire [  `OJV_TAG_W-1:0] used_tag,
    output wire                    used_err,
    output wire                    used_dbe,
    output wire [ `OJV_ELEM_W-1:0] used_elem,
    output wire [`OJV_CAUSE_W-1:0] used_cause,

    output wire                  touch_valid,
    output wire [`OJV_TAG_W-1:0] touch_tag,

    output wire                  carry_valid,
    output wire [`OJV_TAG_W-1:0] carry_tag,
    input  wire                  carry_done,

    output wire                   m_vrfw_valid,
    output wire [`OJV_PREG_W-1:0] m_vrfw_reg,
    output wire [       VLEN-1:0] m_vrfw_data,
    output wire [     VLEN/8-1:0] m_vrfw_be,

    output wire idle
);

  localparam VLENB = VLEN / 8;
  localparam ROT_W = $clog2(VLENB);
  localparam TAG_W = `OJV_TAG_W;
  localparam ELEM_W = `OJV_ELEM_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam CAUSE_W = `OJV_CAUSE_W;

  // Rotated line
  reg                   s2_valid_reg;
  reg                   s2_valid_next;
  reg                   s2_live_reg;
  reg                   s2_live_next;
  reg                   s2_err_reg;
  reg                   s2_err_next;
  reg                   s2_dbe_reg;
  reg                   s2_dbe_next;
  reg  [    ELEM_W-1:0] s2_err_elem_reg;
  reg  [    ELEM_W-1:0] s2_err_elem_next;
  reg  [   CAUSE_W-1:0] s2_err_cause_reg;
  reg  [   CAUSE_W-1:0] s2_err_cause_next;
  reg                   s2_aligned_reg;
  reg                   s2_aligned_next;
  reg  [     TAG_W-1:0] s2_tag_reg;
  reg  [     TAG_W-1:0] s2_tag_next;
  reg  [    PREG_W-1:0] s2_reg_reg;
  reg  [    PREG_W-1:0] s2_reg_next;
  reg  [    PREG_W-1:0] s2_lo_reg_reg;
  reg  [    PREG_W-1:0] s2_lo_reg_next;
  reg  [      VLEN-1:0] s2_data_reg;
  reg  [      VLEN-1:0] s2_data_next;
  reg  [     VLENB-1:0] s2_hi_be_reg;
  reg  [     VLENB-1:0] s2_hi_be_next;
  reg  [     VLENB-1:0] s2_lo_be_reg;
  reg  [     VLENB-1:0] s2_lo_be_next;
  reg                   s2_list_reg;
  reg                   s2_list_next;
  reg  [`OJV_PCS_W-1:0] s2_pieces_reg;
  reg  [`OJV_PCS_W-1:0] s2_pieces_next;

  // Carry register
  reg                   carry_valid_reg;
  reg                   carry_valid_next;
  reg  [     TAG_W-1:0] carry_tag_reg;
  reg  [     TAG_W-1:0] carry_tag_next;
  reg  [    PREG_W-1:0] carry_reg_reg;
  reg  [    PREG_W-1:0] carry_reg_next;
  reg  [      VLEN-1:0] carry_data_reg;
  reg  [      VLEN-1:0] carry_data_next;
  reg  [     VLENB-1:0] carry_be_reg;
  reg  [     VLENB-1:0] carry_be_next;

  // VRF write register
  reg                   vrfw_valid_reg;
  reg                   vrfw_valid_next;
  reg  [     TAG_W-1:0] vrfw_tag_reg;
  reg  [     TAG_W-1:0] vrfw_tag_next;
  reg  [    PREG_W-1:0] vrfw_reg_reg;
  reg  [    PREG_W-1:0] vrfw_reg_next;
  reg  [      VLEN-1:0] vrfw_data_reg;
  reg  [      VLEN-1:0] vrfw_data_next;
  reg  [     VLENB-1:0] vrfw_be_reg;
  reg  [     VLENB-1:0] vrfw_be_next;

  // Write slot decision
  reg                   w_valid;
  reg  [     TAG_W-1:0] w_tag;
  reg  [    PREG_W-1:0] w_reg;
  reg  [      VLEN-1:0] w_data;
  reg  [     VLENB-1:0] w_be;
  reg                   s2_adv;
  reg                   line_used;
  reg                   chkw_event;
  reg  [     TAG_W-1:0] chkw_event_tag;
  reg                   list_step;

  wire                  s2_open;
  wire [    2*VLEN-1:0] rot_data;
  wire [   2*VLENB-1:0] rot_bmask;
  wire [     VLENB-1:0] lo_sel;

  wire                  fill_killed;
  wire                  fill_go;
  wire                  fill_any;
  wire                  restore_go;
  wire                  list_start;
  wire                  list_any;
  wire [           2:0] list_rel;
  wire [      VLEN-1:0] list_data;
  wire [     VLENB-1:0] list_be;
  wire                  list_last;
  wire                  carry_killed;
  wire                  carry_live;
  wire                  carry_urgent;
  wire                  s2_killed;
  wire                  s2_dead;
  wire                  lo_any;
  wire                  hi_any;
  wire                  merge;
  wire [      VLEN-1:0] merge_data;
  wire                  vrfw_killed;

  // Rotate into register byte order
  assign s2_open = !s2_valid_reg || s2_adv;
  assign d_adv = d_valid && s2_open;

  assign rot_data = {d_data, d_data} >> {d_rot, 3'b000};
  assign rot_bmask = {d_bmask, d_bmask} >> d_rot;
  assign lo_sel = ~({VLENB{1'b1}} >> d_rot);

  always @* begin
    s2_valid_next     = d_adv || (s2_valid_reg && !s2_adv);
    s2_live_next      = s2_live_reg && !s2_killed;
    s2_err_next       = s2_err_reg;
    s2_dbe_next       = s2_dbe_reg;
    s2_err_elem_next  = s2_err_elem_reg;
    s2_err_cause_next = s2_err_cause_reg;
    s2_aligned_next   = s2_aligned_reg;
    s2_tag_next       = s2_tag_reg;
    s2_reg_next       = s2_reg_reg;
    s2_lo_reg_next    = s2_lo_reg_reg;
    s2_data_next      = s2_data_reg;
    s2_hi_be_next     = s2_hi_be_reg;
    s2_lo_be_next     = s2_lo_be_reg;
    s2_list_next      = s2_list_reg;
    s2_pieces_next    = s2_pieces_reg;
    if (d_adv) begin
      s2_live_next      = d_live;
      s2_err_next       = d_err;
      s2_dbe_next       = d_dbe;
      s2_err_elem_next  = d_dbe ? d_dbe_elem : d_elem;
      s2_err_cause_next = d_dbe ? `OJV_CAUSE_HW_ERROR : `OJV_CAUSE_LOAD_ACCESS;
      s2_aligned_next   = (d_rot == {ROT_W{1'b0}});
      s2_tag_next       = d_tag;
      s2_reg_next       = d_reg;
      s2_lo_reg_next    = d_reg - 1'b1;
      s2_data_next      = d_list ? d_data : rot_data[VLEN-1:0];
      s2_hi_be_next     = rot_bmask[VLENB-1:0] & ~lo_sel;
      s2_lo_be_next     = rot_bmask[VLENB-1:0] & lo_sel;
      s2_list_next      = d_list;
      s2_pieces_next    = d_pieces;
    end
  end

  // List lines stay in S2 until their last piece is written
  assign list_start = d_adv && d_list;

  ojv_wb_list #(
      .VLEN(VLEN)
  ) u_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (list_start),
      .step     (list_step),
      .line_data(s2_data_reg),
      .pieces   (s2_pieces_reg),
      .w_any    (list_any),
      .w_rel    (list_rel),
      .w_data   (list_data),
      .w_be     (list_be),
      .last     (list_last)
  );

  // Write slot: fills first, then a carry whose tag waits only for it, then
  // the line in S2, then an idle carry flush. A restore fill that matches no
  // restore in progress is dropped.
  assign fill_killed = kill_valid && kill_mask[fl_tag];
  assign fl_ready = rst_n;
  assign restore_go = fl_valid && fl_ready && fl_restore && !fill_killed;
  assign fill_go = fl_valid && fl_ready && !fill_killed && (!fl_restore || restore_match);
  assign fill_any = |fl_bmask;

  assign carry_killed = kill_valid && kill_mask[carry_tag_reg];
  assign carry_live = carry_valid_reg && !carry_killed;
  assign carry_urgent = carry_live && carry_done;

  assign s2_killed = kill_valid && kill_mask[s2_tag_reg];
  assign s2_dead = !s2_live_reg || s2_killed;
  assign lo_any = |s2_lo_be_reg;
  assign hi_any = |s2_hi_be_reg;
  assign merge = carry_live && (carry_tag_reg == s2_tag_reg) && (carry_reg_reg == s2_lo_reg_reg);

  genvar b;
  generate
    for (b = 0; b < VLENB; b = b + 1) begin : g_merge
      assign merge_data[8*b+:8] = s2_lo_be_reg[b] ? s2_data_reg[8*b+:8] : carry_data_reg[8*b+:8];
    end
  endgenerate

  always @* begin
    w_valid          = 1'b0;
    w_tag            = s2_tag_reg;
    w_reg            = s2_reg_reg;
    w_data           = s2_data_reg;
    w_be             = s2_hi_be_reg;
    s2_adv           = 1'b0;
    line_used        = 1'b0;
    chkw_event       = 1'b0;
    chkw_event_tag   = s2_tag_reg;
    list_step        = 1'b0;
    carry_valid_next = carry_live;
    carry_tag_next   = carry_tag_reg;
    carry_reg_next   = carry_reg_reg;
    carry_data_next  = carry_data_reg;
    carry_be_next    = carry_be_reg;

    if (fill_go) begin
      w_valid = fill_any;
      w_tag   = fl_tag;
      w_reg   = fl_reg;
      w_data  = fl_data;
      w_be    = fl_bmask;
      // Lines that need no write slot still move
      if (s2_valid_reg && (s2_dead || s2_err_reg)) begin
        s2_adv     = 1'b1;
        line_used  = !s2_dead;
        chkw_event = !s2_dead;
      end
    end else if (carry_urgent) begin
      w_valid          = 1'b1;
      w_tag            = carry_tag_reg;
      w_reg            = carry_reg_reg;
      w_data           = carry_data_reg;
      w_be             = carry_be_reg;
      carry_valid_next = 1'b0;
      chkw_event       = 1'b1;
      chkw_event_tag   = carry_tag_reg;
      if (s2_valid_reg && s2_dead) begin
        s2_adv = 1'b1;
      end
    end else if (s2_valid_reg && s2_dead) begin
      s2_adv = 1'b1;
      if (carry_live) begin
        w_valid          = 1'b1;
        w_tag            = carry_tag_reg;
        w_reg            = carry_reg_reg;
        w_data           = carry_data_reg;
        w_be             = carry_be_reg;
        carry_valid_next = 1'b0;
        chkw_event       = 1'b1;
        chkw_event_tag   = carry_tag_reg;
      end
    end else if (s2_valid_reg && s2_err_reg) begin
      s2_adv     = 1'b1;
      line_used  = 1'b1;
      chkw_event = 1'b1;
    end else if (s2_valid_reg && s2_list_reg) begin
      w_valid    = list_any;
      w_reg      = s2_reg_reg + {{(PREG_W - 3) {1'b0}}, list_rel};
      w_data     = list_data;
      w_be       = list_be;
      list_step  = 1'b1;
      s2_adv     = list_last;
      line_used  = list_last;
      chkw_event = list_last;
    end else if (s2_valid_reg && (s2_aligned_reg || !(lo_any || hi_any))) begin
      // A line cut short by a bad granule may have nothing left to write. It
      // leaves here, ahead of a carry of another tag, so that its own tag is
      // checked for completion.
      w_valid    = hi_any;
      s2_adv     = 1'b1;
      line_used  = 1'b1;
      chkw_event = 1'b1;
    end else if (s2_valid_reg && merge) begin
      w_valid          = 1'b1;
      w_reg            = carry_reg_reg;
      w_data           = merge_data;
      w_be             = carry_be_reg | s2_lo_be_reg;
      s2_adv           = 1'b1;
      line_used        = 1'b1;
      chkw_event       = 1'b1;
      carry_valid_next = hi_any;
      carry_reg_next   = s2_reg_reg;
      carry_data_next  = s2_data_reg;
      carry_be_next    = s2_hi_be_reg;
    end else if (s2_valid_reg && carry_live) begin
      // The carry belongs elsewhere: it goes out first
      w_valid          = 1'b1;
      w_tag            = carry_tag_reg;
      w_reg            = carry_reg_reg;
      w_data           = carry_data_reg;
      w_be             = carry_be_reg;
      carry_valid_next = 1'b0;
      chkw_event       = 1'b1;
      chkw_event_tag   = carry_tag_reg;
      if (!lo_any) begin
        s2_adv           = 1'b1;
        line_used        = 1'b1;
        carry_valid_next = hi_any;
        carry_tag_next   = s2_tag_reg;
        carry_reg_next   = s2_reg_reg;
        carry_data_next  = s2_data_reg;
        carry_be_next    = s2_hi_be_reg;
      end
    end else if (s2_valid_reg) begin
      w_valid          = lo_any;
      w_reg            = s2_lo_reg_reg;
      w_be             = s2_lo_be_reg;
      s2_adv           = 1'b1;
      line_used        = 1'b1;
      chkw_event       = 1'b1;
      carry_valid_next = hi_any;
      carry_tag_next   = s2_tag_reg;
      carry_reg_next   = s2_reg_reg;
      carry_data_next  = s2_data_reg;
      carry_be_next    = s2_hi_be_reg;
    end else if (carry_live) begin
      w_valid          = 1'b1;
      w_tag            = carry_tag_reg;
      w_reg            = carry_reg_reg;
      w_data           = carry_data_reg;
      w_be             = carry_be_reg;
      carry_valid_next = 1'b0;
      chkw_event       = 1'b1;
      chkw_event_tag   = carry_tag_reg;
    end
  end

  // VRF write register
  always @* begin
    vrfw_valid_next = w_valid;
    vrfw_tag_next   = vrfw_tag_reg;
    vrfw_reg_next   = vrfw_reg_reg;
    vrfw_data_next  = vrfw_data_reg;
    vrfw_be_next    = vrfw_be_reg;
    if (w_valid) begin
      vrfw_tag_next  = w_tag;
      vrfw_reg_next  = w_reg;
      vrfw_data_next = w_data;
      vrfw_be_next   = w_be;
    end
  end

  assign vrfw_killed = kill_valid && kill_mask[vrfw_tag_reg];
  assign m_vrfw_valid = rst_n && vrfw_valid_reg && !vrfw_killed;
  assign m_vrfw_reg = vrfw_reg_reg;
  assign m_vrfw_data = vrfw_data_reg;
  assign m_vrfw_be = vrfw_be_reg;

  // Completion side
  assign restore_valid = restore_go;
  assign used_valid = line_used;
  assign used_tag = s2_tag_reg;
  assign used_err = s2_err_reg;
  assign used_dbe = s2_dbe_reg;
  assign used_elem = s2_err_elem_reg;
  assign used_cause = s2_err_cause_reg;
  assign touch_valid = chkw_event;
  assign touch_tag = chkw_event_tag;
  assign carry_valid = carry_valid_reg;
  assign carry_tag = carry_tag_reg;

  assign idle = !s2_valid_reg && !carry_valid_reg && !vrfw_valid_reg;

  // The upper halves of the rotators only feed the lower ones
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok;
  assign unused_ok = (|rot_data[2*VLEN-1:VLEN]) ^ (|rot_bmask[2*VLENB-1:VLENB]);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg    <= 1'b0;
      carry_valid_reg <= 1'b0;
      vrfw_valid_reg  <= 1'b0;
      s2_live_reg     <= 1'b0;
      s2_err_reg      <= 1'b0;
      s2_aligned_reg  <= 1'b0;
      s2_list_reg     <= 1'b0;
      s2_dbe_reg      <= 1'b0;
    end else begin
      s2_valid_reg    <= s2_valid_next;
      carry_valid_reg <= carry_valid_next;
      vrfw_valid_reg  <= vrfw_valid_next;
      s2_live_reg     <= s2_live_next;
      s2_err_reg      <= s2_err_next;
      s2_aligned_reg  <= s2_aligned_next;
      s2_list_reg     <= s2_list_next;
      s2_dbe_reg      <= s2_dbe_next;
    end

    // Payload, qualified by the valid bits
    s2_err_elem_reg  <= s2_err_elem_next;
    s2_err_cause_reg <= s2_err_cause_next;
    s2_tag_reg       <= s2_tag_next;
    s2_reg_reg       <= s2_reg_next;
    s2_lo_reg_reg    <= s2_lo_reg_next;
    s2_data_reg      <= s2_data_next;
    s2_hi_be_reg     <= s2_hi_be_next;
    s2_lo_be_reg     <= s2_lo_be_next;
    s2_pieces_reg    <= s2_pieces_next;
    carry_tag_reg    <= carry_tag_next;
    carry_reg_reg    <= carry_reg_next;
    carry_data_reg   <= carry_data_next;
    carry_be_reg     <= carry_be_next;
    vrfw_tag_reg     <= vrfw_tag_next;
    vrfw_reg_reg     <= vrfw_reg_next;
    vrfw_data_reg    <= vrfw_data_next;
    vrfw_be_reg      <= vrfw_be_next;
  end

endmodule
