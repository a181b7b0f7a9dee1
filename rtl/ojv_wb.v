// Load writeback: line placement, VRF write and per-tag completion
//
// We pop read IDs in arrival order, read the slot and descriptor, correct the
// line with SECDED in a stage of its own, rotate it into register byte order
// and write it with byte enables. The part of a
// misaligned line that belongs to its own register waits in a carry register
// so the next line of the same op can complete that register in one write.
// Element-list lines are placed piece by piece instead (ojv_wb_list). Per-tag
// counters track lines and pass end, and a tag is queued for completion on
// the event that makes it ready, never found by a search over all tags. A
// trapping indexed load has its destination restored first (ojv_wb_rest).
`include "ojv_defs.vh"

module ojv_wb #(
    parameter VLEN     = 512,
    parameter NUM_RIDS = 64,
    parameter PA_W     = 48
) (
    input wire clk,
    input wire rst_n,

    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    input  wire                        rb_valid,
    output wire                        rb_ready,
    input  wire [$clog2(NUM_RIDS)-1:0] rb_id,
    input  wire [                 1:0] rb_resp,
    input  wire                        rb_timeout,
    input  wire                        rb_free,

    output wire                           rb_rd_en,
    output wire [   $clog2(NUM_RIDS)-1:0] rb_rd_id,
    input  wire [               VLEN-1:0] rb_rd_data,
    input  wire [             VLEN/8-1:0] rb_rd_check,
    input  wire [         `OJV_TAG_W-1:0] rb_rd_tag,
    input  wire [             VLEN/8-1:0] rb_rd_bmask,
    input  wire [        `OJV_ELEM_W-1:0] rb_rd_elem,
    input  wire [        `OJV_PREG_W-1:0] rb_rd_reg,
    input  wire [     $clog2(VLEN/8)-1:0] rb_rd_rot,
    input  wire [                    1:0] rb_rd_eew,
    input  wire [PA_W-$clog2(VLEN/8)-1:0] rb_rd_line,
    input  wire                           rb_rd_list,
    input  wire [         `OJV_PCS_W-1:0] rb_rd_pieces,

    input  wire [        NUM_RIDS-1:0] rid_discard,
    input  wire [        NUM_RIDS-1:0] rid_killed,
    output wire                        rid_free_valid,
    output wire [$clog2(NUM_RIDS)-1:0] rid_free_id,

    input  wire                   fl_valid,
    output wire                   fl_ready,
    input  wire [ `OJV_TAG_W-1:0] fl_tag,
    input  wire [`OJV_PREG_W-1:0] fl_reg,
    input  wire [     VLEN/8-1:0] fl_bmask,
    input  wire                   fl_restore,
    input  wire [       VLEN-1:0] fl_data,

    input wire                   ri_valid,
    input wire [ `OJV_TAG_W-1:0] ri_tag,
    input wire [`OJV_PREG_W-1:0] ri_vd,
    input wire [`OJV_PREG_W-1:0] ri_vdold,
    input wire [            1:0] ri_eew,
    input wire [            1:0] ri_demul,
    input wire [            3:0] ri_nregs,

    output wire                   rs_req_valid,
    input  wire                   rs_req_ready,
    output wire [ `OJV_TAG_W-1:0] rs_req_tag,
    output wire [`OJV_ELEM_W-1:0] rs_req_elem,
    output wire [`OJV_PREG_W-1:0] rs_req_vd,
    output wire [`OJV_PREG_W-1:0] rs_req_vdold,
    output wire [            1:0] rs_req_eew,
    output wire [            1:0] rs_req_demul,
    output wire [            3:0] rs_req_nregs,

    input wire                    wbe_issue_valid,
    input wire [  `OJV_TAG_W-1:0] wbe_issue_tag,
    input wire                    wbe_end_valid,
    input wire [  `OJV_TAG_W-1:0] wbe_end_tag,
    input wire                    wbe_end_fof,
    input wire                    wbe_end_err,
    input wire [ `OJV_ELEM_W-1:0] wbe_end_elem,
    input wire [`OJV_CAUSE_W-1:0] wbe_end_cause,

    output wire                   m_vrfw_valid,
    output wire [`OJV_PREG_W-1:0] m_vrfw_reg,
    output wire [       VLEN-1:0] m_vrfw_data,
    output wire [     VLEN/8-1:0] m_vrfw_be,

    output wire                    cpl_valid,
    input  wire                    cpl_ready,
    output wire [  `OJV_TAG_W-1:0] cpl_tag,
    output wire                    cpl_trap,
    output wire [`OJV_CAUSE_W-1:0] cpl_cause,
    output wire [ `OJV_ELEM_W-1:0] cpl_vstart,
    output wire                    cpl_vl_valid,
    output wire [ `OJV_ELEM_W-1:0] cpl_vl,

    output wire                           wb_err_valid,
    output wire [         `OJV_LOG_W-1:0] wb_err_cause,
    output wire [PA_W-$clog2(VLEN/8)-1:0] wb_err_line,
    output wire                           wb_err_id_valid,
    output wire [                    5:0] wb_err_id,
    output wire [                    3:0] ce_rb_count,

    output wire idle
);

  localparam VLENB = VLEN / 8;
  localparam ROT_W = $clog2(VLENB);
  localparam RID_W = $clog2(NUM_RIDS);
  localparam TAG_W = `OJV_TAG_W;
  localparam NTAGS = `OJV_NUM_TAGS;
  localparam ELEM_W = `OJV_ELEM_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam CAUSE_W = `OJV_CAUSE_W;
  localparam LINE_W = PA_W - ROT_W;
  localparam GRANS = VLEN / `OJV_GRAN_W;
  // Lines plus fills outstanding per tag; room for the 512-line passes to come
  localparam CNT_W = 10;
  localparam QCNT_W = $clog2(NTAGS + 1);
  localparam [NTAGS-1:0] ONE_HOT0 = 1;

  // Line pipeline: S1 holds the popped ID while the RAMs answer, D the
  // corrected line, S2 the rotated line
  reg                         s1_valid_reg;
  reg                         s1_valid_next;
  reg     [        RID_W-1:0] s1_id_reg;
  reg     [        RID_W-1:0] s1_id_next;
  reg                         s1_err_reg;
  reg                         s1_err_next;
  reg                         s1_timeout_reg;
  reg                         s1_timeout_next;
  reg                         s1_free_reg;
  reg                         s1_free_next;

  reg                         d_valid_reg;
  reg                         d_valid_next;
  reg                         d_live_reg;
  reg                         d_live_next;
  reg                         d_err_reg;
  reg                         d_err_next;
  reg     [        RID_W-1:0] d_id_reg;
  reg     [        RID_W-1:0] d_id_next;
  reg     [        TAG_W-1:0] d_tag_reg;
  reg     [        TAG_W-1:0] d_tag_next;
  reg     [         VLEN-1:0] d_data_reg;
  reg     [         VLEN-1:0] d_data_next;
  reg     [        GRANS-1:0] d_bad_reg;
  reg     [        GRANS-1:0] d_bad_next;
  reg     [        VLENB-1:0] d_bmask_reg;
  reg     [        VLENB-1:0] d_bmask_next;
  reg     [       ELEM_W-1:0] d_elem_reg;
  reg     [       ELEM_W-1:0] d_elem_next;
  reg     [       PREG_W-1:0] d_reg_reg;
  reg     [       PREG_W-1:0] d_reg_next;
  reg     [        ROT_W-1:0] d_rot_reg;
  reg     [        ROT_W-1:0] d_rot_next;
  reg     [              1:0] d_eew_reg;
  reg     [              1:0] d_eew_next;
  reg     [       LINE_W-1:0] d_line_reg;
  reg     [       LINE_W-1:0] d_line_next;
  reg                         d_list_reg;
  reg                         d_list_next;
  reg     [   `OJV_PCS_W-1:0] d_pieces_reg;
  reg     [   `OJV_PCS_W-1:0] d_pieces_next;

  reg                         s2_valid_reg;
  reg                         s2_valid_next;
  reg                         s2_live_reg;
  reg                         s2_live_next;
  reg                         s2_err_reg;
  reg                         s2_err_next;
  reg                         s2_dbe_reg;
  reg                         s2_dbe_next;
  reg     [       ELEM_W-1:0] s2_err_elem_reg;
  reg     [       ELEM_W-1:0] s2_err_elem_next;
  reg     [      CAUSE_W-1:0] s2_err_cause_reg;
  reg     [      CAUSE_W-1:0] s2_err_cause_next;
  reg                         s2_aligned_reg;
  reg                         s2_aligned_next;
  reg     [        TAG_W-1:0] s2_tag_reg;
  reg     [        TAG_W-1:0] s2_tag_next;
  reg     [       PREG_W-1:0] s2_reg_reg;
  reg     [       PREG_W-1:0] s2_reg_next;
  reg     [       PREG_W-1:0] s2_lo_reg_reg;
  reg     [       PREG_W-1:0] s2_lo_reg_next;
  reg     [         VLEN-1:0] s2_data_reg;
  reg     [         VLEN-1:0] s2_data_next;
  reg     [        VLENB-1:0] s2_hi_be_reg;
  reg     [        VLENB-1:0] s2_hi_be_next;
  reg     [        VLENB-1:0] s2_lo_be_reg;
  reg     [        VLENB-1:0] s2_lo_be_next;
  reg                         s2_list_reg;
  reg                         s2_list_next;
  reg     [   `OJV_PCS_W-1:0] s2_pieces_reg;
  reg     [   `OJV_PCS_W-1:0] s2_pieces_next;

  // Error report and corrected-granule count
  reg                         rep_valid_reg;
  reg                         rep_valid_next;
  reg     [       LINE_W-1:0] rep_line_reg;
  reg     [       LINE_W-1:0] rep_line_next;
  reg     [        RID_W-1:0] rep_id_reg;
  reg     [        RID_W-1:0] rep_id_next;
  reg     [              3:0] ce_count_reg;
  reg     [              3:0] ce_count_next;

  // Carry register
  reg                         carry_valid_reg;
  reg                         carry_valid_next;
  reg     [        TAG_W-1:0] carry_tag_reg;
  reg     [        TAG_W-1:0] carry_tag_next;
  reg     [       PREG_W-1:0] carry_reg_reg;
  reg     [       PREG_W-1:0] carry_reg_next;
  reg     [         VLEN-1:0] carry_data_reg;
  reg     [         VLEN-1:0] carry_data_next;
  reg     [        VLENB-1:0] carry_be_reg;
  reg     [        VLENB-1:0] carry_be_next;

  // VRF write register
  reg                         vrfw_valid_reg;
  reg                         vrfw_valid_next;
  reg     [        TAG_W-1:0] vrfw_tag_reg;
  reg     [        TAG_W-1:0] vrfw_tag_next;
  reg     [       PREG_W-1:0] vrfw_reg_reg;
  reg     [       PREG_W-1:0] vrfw_reg_next;
  reg     [         VLEN-1:0] vrfw_data_reg;
  reg     [         VLEN-1:0] vrfw_data_next;
  reg     [        VLENB-1:0] vrfw_be_reg;
  reg     [        VLENB-1:0] vrfw_be_next;

  // Per-tag state
  reg     [  NTAGS*CNT_W-1:0] count_reg;
  reg     [  NTAGS*CNT_W-1:0] count_next;
  reg     [        NTAGS-1:0] ended_reg;
  reg     [        NTAGS-1:0] ended_next;
  reg     [        NTAGS-1:0] fof_reg;
  reg     [        NTAGS-1:0] fof_next;
  reg     [        NTAGS-1:0] err_valid_reg;
  reg     [        NTAGS-1:0] err_valid_next;
  reg     [ NTAGS*ELEM_W-1:0] err_elem_reg;
  reg     [ NTAGS*ELEM_W-1:0] err_elem_next;
  reg     [NTAGS*CAUSE_W-1:0] err_cause_reg;
  reg     [NTAGS*CAUSE_W-1:0] err_cause_next;
  reg     [        NTAGS-1:0] pend_reg;
  reg     [        NTAGS-1:0] pend_next;
  reg     [        NTAGS-1:0] queued_reg;
  reg     [        NTAGS-1:0] queued_next;

  // Readiness checks, one cycle after the event
  reg                         chkw_valid_reg;
  reg                         chkw_valid_next;
  reg     [        TAG_W-1:0] chkw_tag_reg;
  reg     [        TAG_W-1:0] chkw_tag_next;
  reg                         chke_valid_reg;
  reg                         chke_valid_next;
  reg     [        TAG_W-1:0] chke_tag_reg;
  reg     [        TAG_W-1:0] chke_tag_next;

  // Completion output register
  reg                         out_valid_reg;
  reg                         out_valid_next;
  reg     [        TAG_W-1:0] out_tag_reg;
  reg     [        TAG_W-1:0] out_tag_next;
  reg                         out_trap_reg;
  reg                         out_trap_next;
  reg     [      CAUSE_W-1:0] out_cause_reg;
  reg     [      CAUSE_W-1:0] out_cause_next;
  reg     [       ELEM_W-1:0] out_vstart_reg;
  reg     [       ELEM_W-1:0] out_vstart_next;
  reg                         out_vl_valid_reg;
  reg                         out_vl_valid_next;
  reg     [       ELEM_W-1:0] out_vl_reg;
  reg     [       ELEM_W-1:0] out_vl_next;
  reg                         rr_reg;
  reg                         rr_next;

  // Write slot decision
  reg                         w_valid;
  reg     [        TAG_W-1:0] w_tag;
  reg     [       PREG_W-1:0] w_reg;
  reg     [         VLEN-1:0] w_data;
  reg     [        VLENB-1:0] w_be;
  reg                         s2_adv;
  reg                         line_used;
  reg                         chkw_event;
  reg     [        TAG_W-1:0] chkw_event_tag;
  reg                         list_step;

  wire                        pop;
  wire                        s1_open;
  wire                        s1_adv;
  wire                        s1_live;
  wire                        s1_decode;
  wire                        d_open;
  wire                        d_adv;
  wire                        d_killed;
  wire                        d_live;
  wire    [         VLEN-1:0] dec_data;
  wire    [        GRANS-1:0] dec_corrected;
  wire    [        GRANS-1:0] dec_bad;
  wire                        dbe_hit;
  wire    [       ELEM_W-1:0] dbe_elem;
  wire    [        VLENB-1:0] keep_bmask;
  wire    [   `OJV_PCS_W-1:0] keep_pieces;
  wire                        s2_open;
  wire    [       2*VLEN-1:0] rot_data;
  wire    [      2*VLENB-1:0] rot_bmask;
  wire    [        VLENB-1:0] lo_sel;

  wire                        fill_killed;
  wire                        fill_go;
  wire                        fill_any;
  wire                        restore_go;
  wire                        restore_match;
  wire                        list_start;
  wire                        list_any;
  wire    [              2:0] list_rel;
  wire    [         VLEN-1:0] list_data;
  wire    [        VLENB-1:0] list_be;
  wire                        list_last;
  wire                        carry_killed;
  wire                        carry_live;
  wire                        carry_urgent;
  wire                        s2_killed;
  wire                        s2_dead;
  wire                        lo_any;
  wire                        hi_any;
  wire                        merge;
  wire    [         VLEN-1:0] merge_data;
  wire                        vrfw_killed;

  wire    [        NTAGS-1:0] kill_hit;
  wire    [        NTAGS-1:0] issue_hit;
  wire    [        NTAGS-1:0] dec_hit;
  wire    [        NTAGS-1:0] end_hit;
  wire    [        NTAGS-1:0] taken_hit;
  wire    [        NTAGS-1:0] errw_hit;
  wire    [        NTAGS-1:0] erre_hit;
  wire                        line_err_event;
  wire                        end_err_event;
  wire                        same_err_tag;
  wire    [       ELEM_W-1:0] errw_elem;
  wire    [      CAUSE_W-1:0] errw_cause;
  wire                        errw_from_end;
  wire    [       ELEM_W-1:0] errw_stored;
  wire                        errw_take;
  wire                        erre_take;

  wire                        ready_w;
  wire                        ready_e;
  wire                        push_w;
  wire                        push_e;
  wire    [        NTAGS-1:0] pend_set;
  wire    [        NTAGS-1:0] push_w_hit;
  wire    [        NTAGS-1:0] push_e_hit;

  wire                        qw_in_ready;
  wire                        qw_valid;
  wire    [        TAG_W-1:0] qw_tag;
  wire    [       QCNT_W-1:0] qw_count;
  wire                        qe_in_ready;
  wire                        qe_valid;
  wire    [        TAG_W-1:0] qe_tag;
  wire    [       QCNT_W-1:0] qe_count;
  wire                        head_sel_e;
  wire                        head_valid;
  wire    [        TAG_W-1:0] head_tag;
  wire                        out_killed;
  wire                        out_open;
  wire                        pop_go;
  wire                        head_ok;
  wire    [        NTAGS-1:0] pop_hit;
  wire                        taken;
  wire                        head_err;
  wire    [       ELEM_W-1:0] head_elem;
  wire                        head_trim;
  wire                        count_busy;
  wire                        head_indexed;
  wire                        head_restore;
  wire                        rs_busy;
  wire                        rs_finish;
  wire                        rs_take;
  wire                        rs_start;
  wire    [        TAG_W-1:0] rs_tag;
  wire    [       ELEM_W-1:0] rs_elem;
  wire    [      CAUSE_W-1:0] rs_cause;
  wire                        rest_idle;

  integer                     t;

  // Pop and slot read
  assign s1_open = !s1_valid_reg || s1_adv;
  assign rb_ready = rst_n && s1_open;
  assign pop = rb_valid && rb_ready;
  assign rb_rd_en = pop;
  assign rb_rd_id = rb_id;

  always @* begin
    s1_valid_next   = pop || (s1_valid_reg && !s1_adv);
    s1_id_next      = s1_id_reg;
    s1_err_next     = s1_err_reg;
    s1_timeout_next = s1_timeout_reg;
    s1_free_next    = s1_free_reg;
    if (pop) begin
      s1_id_next      = rb_id;
      s1_err_next     = rb_resp[1];
      s1_timeout_next = rb_timeout;
      s1_free_next    = rb_free;
    end
  end

  // Decode; the ID goes back as the line moves on, except after a timeout
  // entry, whose late beat still has to come. A timed-out ID is discarded, so
  // its own entry only looks at the kill.
  assign d_open = !d_valid_reg || d_adv;
  assign s1_adv = s1_valid_reg && d_open;
  assign rid_free_valid = s1_adv && s1_free_reg;
  assign rid_free_id = s1_id_reg;
  assign s1_live = !(s1_timeout_reg ? rid_killed[s1_id_reg] : rid_discard[s1_id_reg]) &&
      !(kill_valid && kill_mask[rb_rd_tag]);

  genvar gran;
  generate
    for (gran = 0; gran < GRANS; gran = gran + 1) begin : g_dec
      ojv_secded_dec u_dec (
          .data         (rb_rd_data[gran*`OJV_GRAN_W+:`OJV_GRAN_W]),
          .check        (rb_rd_check[gran*`OJV_CHK_W+:`OJV_CHK_W]),
          .data_out     (dec_data[gran*`OJV_GRAN_W+:`OJV_GRAN_W]),
          .corrected    (dec_corrected[gran]),
          .uncorrectable(dec_bad[gran])
      );
    end
  endgenerate

  // Only a decoded slot counts: an OKAY beat that is not discarded
  assign s1_decode = s1_adv && s1_live && !s1_err_reg;

  always @* begin
    ce_count_next = 4'd0;
    for (t = 0; t < GRANS; t = t + 1) begin
      ce_count_next = ce_count_next + {3'b000, s1_decode && dec_corrected[t]};
    end
  end

  always @* begin
    d_valid_next  = s1_adv || (d_valid_reg && !d_adv);
    d_live_next   = d_live_reg && !d_killed;
    d_err_next    = d_err_reg;
    d_id_next     = d_id_reg;
    d_tag_next    = d_tag_reg;
    d_data_next   = d_data_reg;
    d_bad_next    = d_bad_reg;
    d_bmask_next  = d_bmask_reg;
    d_elem_next   = d_elem_reg;
    d_reg_next    = d_reg_reg;
    d_rot_next    = d_rot_reg;
    d_eew_next    = d_eew_reg;
    d_line_next   = d_line_reg;
    d_list_next   = d_list_reg;
    d_pieces_next = d_pieces_reg;
    if (s1_adv) begin
      d_live_next   = s1_live;
      d_err_next    = s1_err_reg;
      d_id_next     = s1_id_reg;
      d_tag_next    = rb_rd_tag;
      d_data_next   = dec_data;
      d_bad_next    = s1_err_reg ? {GRANS{1'b0}} : dec_bad;
      d_bmask_next  = rb_rd_bmask;
      d_elem_next   = rb_rd_elem;
      d_reg_next    = rb_rd_reg;
      d_rot_next    = rb_rd_rot;
      d_eew_next    = rb_rd_eew;
      d_line_next   = rb_rd_line;
      d_list_next   = rb_rd_list;
      d_pieces_next = rb_rd_pieces;
    end
  end

  // Bad bytes of an uncorrectable granule: the lowest active element that
  // has one traps, and no byte at or above that element is written
  ojv_wb_dbe #(
      .VLEN(VLEN)
  ) u_dbe (
      .bad        (d_bad_reg),
      .bmask      (d_bmask_reg),
      .rot        (d_rot_reg),
      .eew        (d_eew_reg),
      .elem       (d_elem_reg),
      .list       (d_list_reg),
      .pieces     (d_pieces_reg),
      .dbe        (dbe_hit),
      .dbe_elem   (dbe_elem),
      .keep_bmask (keep_bmask),
      .keep_pieces(keep_pieces)
  );

  // Rotate into register byte order
  assign s2_open = !s2_valid_reg || s2_adv;
  assign d_adv = d_valid_reg && s2_open;
  assign d_killed = kill_valid && kill_mask[d_tag_reg];
  assign d_live = d_live_reg && !d_killed;

  assign rot_data = {d_data_reg, d_data_reg} >> {d_rot_reg, 3'b000};
  assign rot_bmask = {keep_bmask, keep_bmask} >> d_rot_reg;
  assign lo_sel = ~({VLENB{1'b1}} >> d_rot_reg);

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
      s2_err_next       = d_err_reg;
      s2_dbe_next       = dbe_hit;
      s2_err_elem_next  = dbe_hit ? dbe_elem : d_elem_reg;
      s2_err_cause_next = dbe_hit ? `OJV_CAUSE_HW_ERROR : `OJV_CAUSE_LOAD_ACCESS;
      s2_aligned_next   = (d_rot_reg == {ROT_W{1'b0}});
      s2_tag_next       = d_tag_reg;
      s2_reg_next       = d_reg_reg;
      s2_lo_reg_next    = d_reg_reg - 1'b1;
      s2_data_next      = d_list_reg ? d_data_reg : rot_data[VLEN-1:0];
      s2_hi_be_next     = rot_bmask[VLENB-1:0] & ~lo_sel;
      s2_lo_be_next     = rot_bmask[VLENB-1:0] & lo_sel;
      s2_list_next      = d_list_reg;
      s2_pieces_next    = keep_pieces;
    end
  end

  // Error report, once per live line with a used bad granule
  always @* begin
    rep_valid_next = d_adv && d_live && dbe_hit;
    rep_line_next  = rep_line_reg;
    rep_id_next    = rep_id_reg;
    if (d_adv) begin
      rep_line_next = d_line_reg;
      rep_id_next   = d_id_reg;
    end
  end

  assign wb_err_valid = rep_valid_reg;
  assign wb_err_cause = `OJV_LOG_LOAD_DBE;
  assign wb_err_line = rep_line_reg;
  assign wb_err_id_valid = 1'b1;
  assign wb_err_id = {{(6 - RID_W) {1'b0}}, rep_id_reg};
  assign ce_rb_count = ce_count_reg;

  // List lines stay in S2 until their last piece is written
  assign list_start = d_adv && d_list_reg;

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
  assign carry_urgent = carry_live && ended_reg[carry_tag_reg] &&
      (count_reg[carry_tag_reg*CNT_W+:CNT_W] == {CNT_W{1'b0}});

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
    end else if (s2_valid_reg && s2_aligned_reg) begin
      // A line cut short by a bad granule may have nothing left to write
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

  // Ledger events
  // Fills are written in the cycle they are accepted, so their +1 and -1
  // cancel and the count does not see them.
  assign kill_hit = kill_valid ? kill_mask : {NTAGS{1'b0}};
  assign issue_hit = wbe_issue_valid ? (ONE_HOT0 << wbe_issue_tag) : {NTAGS{1'b0}};
  assign dec_hit = line_used ? (ONE_HOT0 << s2_tag_reg) : {NTAGS{1'b0}};
  assign end_hit = wbe_end_valid ? (ONE_HOT0 << wbe_end_tag) : {NTAGS{1'b0}};
  assign taken_hit = taken ? (ONE_HOT0 << out_tag_reg) : {NTAGS{1'b0}};

  // Lowest error: a line error and an end error of one tag meet here first.
  // On equal elements the translation fault wins, so the cause does not
  // depend on when the beat comes back.
  assign line_err_event = line_used && (s2_err_reg || s2_dbe_reg);
  assign end_err_event = wbe_end_valid && wbe_end_err;
  assign same_err_tag = line_err_event && end_err_event && (s2_tag_reg == wbe_end_tag);
  assign errw_from_end = same_err_tag && (wbe_end_elem <= s2_err_elem_reg);
  assign errw_elem = errw_from_end ? wbe_end_elem : s2_err_elem_reg;
  assign errw_cause = errw_from_end ? wbe_end_cause : s2_err_cause_reg;
  assign errw_stored = err_elem_reg[s2_tag_reg*ELEM_W+:ELEM_W];
  assign errw_take = !err_valid_reg[s2_tag_reg] || (errw_elem < errw_stored) ||
      (errw_from_end && (errw_elem == errw_stored));
  assign erre_take = !err_valid_reg[wbe_end_tag] ||
      (wbe_end_elem <= err_elem_reg[wbe_end_tag*ELEM_W+:ELEM_W]);
  assign errw_hit = (line_err_event && errw_take) ? (ONE_HOT0 << s2_tag_reg) : {NTAGS{1'b0}};
  assign erre_hit = (end_err_event && !same_err_tag && erre_take) ?
      (ONE_HOT0 << wbe_end_tag) : {NTAGS{1'b0}};

  always @* begin
    count_next     = count_reg;
    ended_next     = ended_reg;
    fof_next       = fof_reg;
    err_valid_next = err_valid_reg;
    err_elem_next  = err_elem_reg;
    err_cause_next = err_cause_reg;
    pend_next      = pend_reg | pend_set;
    for (t = 0; t < NTAGS; t = t + 1) begin
      count_next[t*CNT_W+:CNT_W] = count_reg[t*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}}, issue_hit[t]}
          - {{(CNT_W - 1) {1'b0}}, dec_hit[t]};
      if (end_hit[t]) begin
        ended_next[t] = 1'b1;
        fof_next[t]   = wbe_end_fof;
      end
      if (errw_hit[t]) begin
        err_valid_next[t]                  = 1'b1;
        err_elem_next[t*ELEM_W+:ELEM_W]    = errw_elem;
        err_cause_next[t*CAUSE_W+:CAUSE_W] = errw_cause;
      end
      if (erre_hit[t]) begin
        err_valid_next[t]                  = 1'b1;
        err_elem_next[t*ELEM_W+:ELEM_W]    = wbe_end_elem;
        err_cause_next[t*CAUSE_W+:CAUSE_W] = wbe_end_cause;
      end
      if (taken_hit[t]) begin
        ended_next[t]     = 1'b0;
        fof_next[t]       = 1'b0;
        err_valid_next[t] = 1'b0;
        pend_next[t]      = 1'b0;
      end
      if (kill_hit[t]) begin
        count_next[t*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        ended_next[t]              = 1'b0;
        fof_next[t]                = 1'b0;
        err_valid_next[t]          = 1'b0;
        pend_next[t]               = 1'b0;
      end
    end
  end

  // Readiness checks on the tags the last cycle touched
  always @* begin
    chkw_valid_next = chkw_event;
    chkw_tag_next   = chkw_event_tag;
    chke_valid_next = wbe_end_valid;
    chke_tag_next   = wbe_end_tag;
  end

  assign ready_w = chkw_valid_reg && ended_reg[chkw_tag_reg] && !pend_reg[chkw_tag_reg] &&
      (count_reg[chkw_tag_reg*CNT_W+:CNT_W] == {CNT_W{1'b0}}) &&
      !(carry_valid_reg && (carry_tag_reg == chkw_tag_reg)) &&
      !(kill_valid && kill_mask[chkw_tag_reg]);
  assign ready_e = chke_valid_reg && ended_reg[chke_tag_reg] && !pend_reg[chke_tag_reg] &&
      (count_reg[chke_tag_reg*CNT_W+:CNT_W] == {CNT_W{1'b0}}) &&
      !(carry_valid_reg && (carry_tag_reg == chke_tag_reg)) &&
      !(kill_valid && kill_mask[chke_tag_reg]);

  // A tag already in a queue (a stale entry left by a kill) is not queued
  // again; its entry serves the new completion when it reaches the head.
  assign push_e = ready_e && (!queued_reg[chke_tag_reg] || pop_hit[chke_tag_reg]);
  assign push_w = ready_w && !(ready_e && (chke_tag_reg == chkw_tag_reg)) &&
      (!queued_reg[chkw_tag_reg] || pop_hit[chkw_tag_reg]);
  assign pend_set = (ready_w ? (ONE_HOT0 << chkw_tag_reg) : {NTAGS{1'b0}}) |
      (ready_e ? (ONE_HOT0 << chke_tag_reg) : {NTAGS{1'b0}});
  assign push_w_hit = push_w ? (ONE_HOT0 << chkw_tag_reg) : {NTAGS{1'b0}};
  assign push_e_hit = push_e ? (ONE_HOT0 << chke_tag_reg) : {NTAGS{1'b0}};

  always @* begin
    queued_next = (queued_reg & ~pop_hit) | push_w_hit | push_e_hit;
  end

  // Completion queues, one per event source, each tag in at most one
  ojv_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(NTAGS)
  ) u_cplq_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_w),
      .s_ready(qw_in_ready),
      .s_data (chkw_tag_reg),
      .m_valid(qw_valid),
      .m_ready(pop_go && !head_sel_e),
      .m_data (qw_tag),
      .count  (qw_count)
  );

  ojv_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(NTAGS)
  ) u_cplq_e (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_e),
      .s_ready(qe_in_ready),
      .s_data (chke_tag_reg),
      .m_valid(qe_valid),
      .m_ready(pop_go && head_sel_e),
      .m_data (qe_tag),
      .count  (qe_count)
  );

  // Completion output; a head whose tag is no longer pending is dropped
  assign head_sel_e = qe_valid && (!qw_valid || rr_reg);
  assign head_valid = qw_valid || qe_valid;
  assign head_tag = head_sel_e ? qe_tag : qw_tag;
  assign out_killed = kill_valid && kill_mask[out_tag_reg];
  assign taken = cpl_valid && cpl_ready;
  assign out_open = !out_valid_reg || taken || out_killed;
  assign pop_hit = pop_go ? (ONE_HOT0 << head_tag) : {NTAGS{1'b0}};
  assign head_ok = pend_reg[head_tag] && !(kill_valid && kill_mask[head_tag]);
  assign head_err = err_valid_reg[head_tag];
  assign head_elem = err_elem_reg[head_tag*ELEM_W+:ELEM_W];
  assign head_trim = head_err && fof_reg[head_tag] && (head_elem != {ELEM_W{1'b0}});

  // A trapping indexed load goes to the restore slot instead of the output,
  // and its trap leaves from there once the restore fills are written. A
  // second one waits at the head while the slot is busy.
  assign head_restore = head_ok && head_err && !head_trim && head_indexed;
  assign rs_take = rs_finish && out_open;
  assign pop_go = head_valid && out_open && !rs_finish && !(head_restore && rs_busy);
  assign rs_start = pop_go && head_restore;

  ojv_wb_rest u_rest (
      .clk         (clk),
      .rst_n       (rst_n),
      .kill_valid  (kill_valid),
      .kill_mask   (kill_mask),
      .ri_valid    (ri_valid),
      .ri_tag      (ri_tag),
      .ri_vd       (ri_vd),
      .ri_vdold    (ri_vdold),
      .ri_eew      (ri_eew),
      .ri_demul    (ri_demul),
      .ri_nregs    (ri_nregs),
      .head_tag    (head_tag),
      .head_indexed(head_indexed),
      .clear_valid (taken),
      .clear_tag   (out_tag_reg),
      .start_valid (rs_start),
      .start_tag   (head_tag),
      .start_elem  (head_elem),
      .start_cause (err_cause_reg[head_tag*CAUSE_W+:CAUSE_W]),
      .rs_req_valid(rs_req_valid),
      .rs_req_ready(rs_req_ready),
      .rs_req_tag  (rs_req_tag),
      .rs_req_elem (rs_req_elem),
      .rs_req_vd   (rs_req_vd),
      .rs_req_vdold(rs_req_vdold),
      .rs_req_eew  (rs_req_eew),
      .rs_req_demul(rs_req_demul),
      .rs_req_nregs(rs_req_nregs),
      .fill_valid  (restore_go),
      .fill_tag    (fl_tag),
      .fill_match  (restore_match),
      .busy        (rs_busy),
      .finish      (rs_finish),
      .finish_take (rs_take),
      .finish_tag  (rs_tag),
      .finish_elem (rs_elem),
      .finish_cause(rs_cause),
      .idle        (rest_idle)
  );

  always @* begin
    out_valid_next    = out_valid_reg && !taken && !out_killed;
    out_tag_next      = out_tag_reg;
    out_trap_next     = out_trap_reg;
    out_cause_next    = out_cause_reg;
    out_vstart_next   = out_vstart_reg;
    out_vl_valid_next = out_vl_valid_reg;
    out_vl_next       = out_vl_reg;
    rr_next           = rr_reg;
    if (pop_go) begin
      rr_next = !head_sel_e;
    end
    if (pop_go && head_ok && !head_restore) begin
      out_valid_next = 1'b1;
      out_tag_next = head_tag;
      out_trap_next = head_err && !head_trim;
      out_cause_next    = (head_err && !head_trim) ? err_cause_reg[head_tag*CAUSE_W+:CAUSE_W] :
          {CAUSE_W{1'b0}};
      out_vstart_next = (head_err && !head_trim) ? head_elem : {ELEM_W{1'b0}};
      out_vl_valid_next = head_trim;
      out_vl_next = head_trim ? head_elem : {ELEM_W{1'b0}};
    end
    if (rs_take) begin
      out_valid_next    = 1'b1;
      out_tag_next      = rs_tag;
      out_trap_next     = 1'b1;
      out_cause_next    = rs_cause;
      out_vstart_next   = rs_elem;
      out_vl_valid_next = 1'b0;
      out_vl_next       = {ELEM_W{1'b0}};
    end
  end

  assign cpl_valid = out_valid_reg && !out_killed;
  assign cpl_tag = out_tag_reg;
  assign cpl_trap = out_trap_reg;
  assign cpl_cause = out_cause_reg;
  assign cpl_vstart = out_vstart_reg;
  assign cpl_vl_valid = out_vl_valid_reg;
  assign cpl_vl = out_vl_reg;

  assign count_busy = |count_reg;
  assign idle = !count_busy && !(|ended_reg) && !(|err_valid_reg) && !(|pend_reg) &&
      !qw_valid && !qe_valid && !out_valid_reg && !s1_valid_reg && !d_valid_reg && !s2_valid_reg &&
      !carry_valid_reg && !vrfw_valid_reg && !chkw_valid_reg && !chke_valid_reg && rest_idle;

  // Queue levels are checked by the bound checker, RRESP bit 0 (EXOKAY) is no
  // error and the upper halves of the rotators only feed the lower ones
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok;
  assign unused_ok = qw_in_ready ^ qe_in_ready ^ (|qw_count) ^ (|qe_count) ^ rb_resp[0] ^
      (|rot_data[2*VLEN-1:VLEN]) ^ (|rot_bmask[2*VLENB-1:VLENB]);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg    <= 1'b0;
      s2_valid_reg    <= 1'b0;
      carry_valid_reg <= 1'b0;
      vrfw_valid_reg  <= 1'b0;
      count_reg       <= {NTAGS * CNT_W{1'b0}};
      ended_reg       <= {NTAGS{1'b0}};
      fof_reg         <= {NTAGS{1'b0}};
      err_valid_reg   <= {NTAGS{1'b0}};
      pend_reg        <= {NTAGS{1'b0}};
      queued_reg      <= {NTAGS{1'b0}};
      chkw_valid_reg  <= 1'b0;
      chke_valid_reg  <= 1'b0;
      out_valid_reg   <= 1'b0;
      rr_reg          <= 1'b0;
      s2_live_reg     <= 1'b0;
      s2_err_reg      <= 1'b0;
      s2_aligned_reg  <= 1'b0;
      s2_list_reg     <= 1'b0;
      s1_err_reg      <= 1'b0;
      s1_timeout_reg  <= 1'b0;
      s1_free_reg     <= 1'b0;
      d_valid_reg     <= 1'b0;
      d_live_reg      <= 1'b0;
      d_err_reg       <= 1'b0;
      s2_dbe_reg      <= 1'b0;
      rep_valid_reg   <= 1'b0;
      ce_count_reg    <= 4'd0;
    end else begin
      s1_valid_reg    <= s1_valid_next;
      s2_valid_reg    <= s2_valid_next;
      carry_valid_reg <= carry_valid_next;
      vrfw_valid_reg  <= vrfw_valid_next;
      count_reg       <= count_next;
      ended_reg       <= ended_next;
      fof_reg         <= fof_next;
      err_valid_reg   <= err_valid_next;
      pend_reg        <= pend_next;
      queued_reg      <= queued_next;
      chkw_valid_reg  <= chkw_valid_next;
      chke_valid_reg  <= chke_valid_next;
      out_valid_reg   <= out_valid_next;
      rr_reg          <= rr_next;
      s2_live_reg     <= s2_live_next;
      s2_err_reg      <= s2_err_next;
      s2_aligned_reg  <= s2_aligned_next;
      s2_list_reg     <= s2_list_next;
      s1_err_reg      <= s1_err_next;
      s1_timeout_reg  <= s1_timeout_next;
      s1_free_reg     <= s1_free_next;
      d_valid_reg     <= d_valid_next;
      d_live_reg      <= d_live_next;
      d_err_reg       <= d_err_next;
      s2_dbe_reg      <= s2_dbe_next;
      rep_valid_reg   <= rep_valid_next;
      ce_count_reg    <= ce_count_next;
    end

    // Payload, qualified by the valid and allocated bits
    s1_id_reg        <= s1_id_next;
    d_id_reg         <= d_id_next;
    d_tag_reg        <= d_tag_next;
    d_data_reg       <= d_data_next;
    d_bad_reg        <= d_bad_next;
    d_bmask_reg      <= d_bmask_next;
    d_elem_reg       <= d_elem_next;
    d_reg_reg        <= d_reg_next;
    d_rot_reg        <= d_rot_next;
    d_eew_reg        <= d_eew_next;
    d_line_reg       <= d_line_next;
    d_list_reg       <= d_list_next;
    d_pieces_reg     <= d_pieces_next;
    s2_err_elem_reg  <= s2_err_elem_next;
    s2_err_cause_reg <= s2_err_cause_next;
    rep_line_reg     <= rep_line_next;
    rep_id_reg       <= rep_id_next;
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
    err_elem_reg     <= err_elem_next;
    err_cause_reg    <= err_cause_next;
    chkw_tag_reg     <= chkw_tag_next;
    chke_tag_reg     <= chke_tag_next;
    out_tag_reg      <= out_tag_next;
    out_trap_reg     <= out_trap_next;
    out_cause_reg    <= out_cause_next;
    out_vstart_reg   <= out_vstart_next;
    out_vl_valid_reg <= out_vl_valid_next;
    out_vl_reg       <= out_vl_next;
  end

endmodule
