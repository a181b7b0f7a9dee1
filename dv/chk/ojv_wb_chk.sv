// Bound checker for ojv_wb
`include "ojv_defs.vh"

module ojv_wb_chk #(
    parameter VLEN     = 512,
    parameter NUM_RIDS = 64
) (
    input wire clk,
    input wire rst_n,

    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    input wire                        rb_valid,
    input wire                        rb_ready,
    input wire [$clog2(NUM_RIDS)-1:0] rb_id,
    input wire [                 1:0] rb_resp,
    input wire                        rb_rd_en,
    input wire [$clog2(NUM_RIDS)-1:0] rb_rd_id,
    input wire                        rid_free_valid,
    input wire [$clog2(NUM_RIDS)-1:0] rid_free_id,

    input wire                   fl_valid,
    input wire                   fl_ready,
    input wire [ `OJV_TAG_W-1:0] fl_tag,
    input wire [`OJV_PREG_W-1:0] fl_reg,
    input wire [     VLEN/8-1:0] fl_bmask,

    input wire                  wbe_issue_valid,
    input wire [`OJV_TAG_W-1:0] wbe_issue_tag,
    input wire                  wbe_end_valid,
    input wire [`OJV_TAG_W-1:0] wbe_end_tag,

    input wire                   m_vrfw_valid,
    input wire [`OJV_PREG_W-1:0] m_vrfw_reg,
    input wire [     VLEN/8-1:0] m_vrfw_be,

    input wire                    cpl_valid,
    input wire                    cpl_ready,
    input wire [  `OJV_TAG_W-1:0] cpl_tag,
    input wire                    cpl_trap,
    input wire [`OJV_CAUSE_W-1:0] cpl_cause,
    input wire [ `OJV_ELEM_W-1:0] cpl_vstart,
    input wire                    cpl_vl_valid,
    input wire [ `OJV_ELEM_W-1:0] cpl_vl,
    input wire                    idle,

    // Internal
    input wire [       `OJV_NUM_TAGS*10-1:0] count_reg,
    input wire [          `OJV_NUM_TAGS-1:0] ended_reg,
    input wire [          `OJV_NUM_TAGS-1:0] pend_reg,
    input wire [          `OJV_NUM_TAGS-1:0] queued_reg,
    input wire                               carry_valid_reg,
    input wire [             `OJV_TAG_W-1:0] carry_tag_reg,
    input wire [                 VLEN/8-1:0] carry_be_reg,
    input wire                               line_used,
    input wire [             `OJV_TAG_W-1:0] s2_tag_reg,
    input wire                               push_w,
    input wire                               push_e,
    input wire                               qw_in_ready,
    input wire                               qe_in_ready,
    input wire [$clog2(`OJV_NUM_TAGS+1)-1:0] qw_count,
    input wire [$clog2(`OJV_NUM_TAGS+1)-1:0] qe_count,
    input wire                               pop_go,
    input wire                               head_sel_e,
    input wire                               qw_valid,
    input wire                               qe_valid,
    input wire                               s1_valid_reg,
    input wire [       $clog2(NUM_RIDS)-1:0] s1_id_reg
);

  localparam NTAGS = `OJV_NUM_TAGS;
  localparam CNT_W = 10;

  // Shadow: tags whose pass end was seen and not yet completed or killed
  logic [NTAGS-1:0] end_seen;
  wire              taken = cpl_valid && cpl_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_seen <= '0;
    end else begin
      for (int t = 0; t < NTAGS; t++) begin
        if (kill_valid && kill_mask[t]) end_seen[t] <= 1'b0;
        else if (wbe_end_valid && int'(wbe_end_tag) == t) end_seen[t] <= 1'b1;
        else if (taken && int'(cpl_tag) == t) end_seen[t] <= 1'b0;
      end
    end
  end

  // Handshakes
  a_rb_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_rd_en == (rb_valid && rb_ready) && (!rb_rd_en || rb_rd_id == rb_id));

  a_rb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_valid && !rb_ready |=> rb_valid && $stable(
      {rb_id, rb_resp}
  ));

  a_fl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_valid && !fl_ready && !(kill_valid && kill_mask[fl_tag]) |=>
      (kill_valid && kill_mask[$past(
      fl_tag
  )]) || (fl_valid && $stable(
      {fl_tag, fl_reg, fl_bmask}
  )));

  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=>
      (kill_valid && kill_mask[$past(
      cpl_tag
  )]) || (cpl_valid && $stable(
      {cpl_tag, cpl_trap, cpl_cause, cpl_vstart, cpl_vl_valid, cpl_vl}
  )));

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !rb_ready && !fl_ready);

  // Valid outputs are low from the second reset edge on
  logic reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;

  a_valid_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !cpl_valid && !m_vrfw_valid);

  // IDs go back in pop order, one per popped line
  a_free_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rid_free_valid |-> s1_valid_reg && rid_free_id == s1_id_reg);

  // Completions
  a_cpl_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid && kill_mask[cpl_tag] |-> !cpl_valid);

  a_cpl_ready_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> end_seen[cpl_tag] && ended_reg[cpl_tag] && pend_reg[cpl_tag] &&
      count_reg[cpl_tag*CNT_W+:CNT_W] == '0 && !(carry_valid_reg && carry_tag_reg == cpl_tag));

  a_cpl_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid |-> !(cpl_trap && cpl_vl_valid) && (cpl_trap || cpl_vstart == '0) &&
      (!cpl_vl_valid || cpl_vl != '0));

  a_pend_ended :
  assert property (@(posedge clk) disable iff (!rst_n) (pend_reg & ~ended_reg) == '0);

  // Ledger
  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbe_end_valid && !(kill_valid && kill_mask[wbe_end_tag]) |-> !ended_reg[wbe_end_tag]);

  a_issue_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbe_issue_valid && !(kill_valid && kill_mask[wbe_issue_tag]) |-> !ended_reg[wbe_issue_tag]);

  a_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_used |-> count_reg[s2_tag_reg*CNT_W+:CNT_W] != '0 ||
      (wbe_issue_valid && wbe_issue_tag == s2_tag_reg));

  // VRF writes
  a_vrfw_be :
  assert property (@(posedge clk) disable iff (!rst_n) m_vrfw_valid |-> m_vrfw_be != '0);

  a_carry_be :
  assert property (@(posedge clk) disable iff (!rst_n) carry_valid_reg |-> carry_be_reg != '0);

  // Completion queues: one entry per tag at most, so they never overflow
  a_qw_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_w |-> qw_in_ready);

  a_qe_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_e |-> qe_in_ready);

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_go |-> (head_sel_e ? qe_valid : qw_valid));

  a_queued_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      queued_reg
  ) == qw_count + qe_count);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> count_reg == '0 && ended_reg == '0 && !carry_valid_reg && !cpl_valid);

endmodule

bind ojv_wb ojv_wb_chk #(
    .VLEN    (VLEN),
    .NUM_RIDS(NUM_RIDS)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .kill_valid     (kill_valid),
    .kill_mask      (kill_mask),
    .rb_valid       (rb_valid),
    .rb_ready       (rb_ready),
    .rb_id          (rb_id),
    .rb_resp        (rb_resp),
    .rb_rd_en       (rb_rd_en),
    .rb_rd_id       (rb_rd_id),
    .rid_free_valid (rid_free_valid),
    .rid_free_id    (rid_free_id),
    .fl_valid       (fl_valid),
    .fl_ready       (fl_ready),
    .fl_tag         (fl_tag),
    .fl_reg         (fl_reg),
    .fl_bmask       (fl_bmask),
    .wbe_issue_valid(wbe_issue_valid),
    .wbe_issue_tag  (wbe_issue_tag),
    .wbe_end_valid  (wbe_end_valid),
    .wbe_end_tag    (wbe_end_tag),
    .m_vrfw_valid   (m_vrfw_valid),
    .m_vrfw_reg     (m_vrfw_reg),
    .m_vrfw_be      (m_vrfw_be),
    .cpl_valid      (cpl_valid),
    .cpl_ready      (cpl_ready),
    .cpl_tag        (cpl_tag),
    .cpl_trap       (cpl_trap),
    .cpl_cause      (cpl_cause),
    .cpl_vstart     (cpl_vstart),
    .cpl_vl_valid   (cpl_vl_valid),
    .cpl_vl         (cpl_vl),
    .idle           (idle),
    .count_reg      (count_reg),
    .ended_reg      (ended_reg),
    .pend_reg       (pend_reg),
    .queued_reg     (queued_reg),
    .carry_valid_reg(carry_valid_reg),
    .carry_tag_reg  (carry_tag_reg),
    .carry_be_reg   (carry_be_reg),
    .line_used      (line_used),
    .s2_tag_reg     (s2_tag_reg),
    .push_w         (push_w),
    .push_e         (push_e),
    .qw_in_ready    (qw_in_ready),
    .qe_in_ready    (qe_in_ready),
    .qw_count       (qw_count),
    .qe_count       (qe_count),
    .pop_go         (pop_go),
    .head_sel_e     (head_sel_e),
    .qw_valid       (qw_valid),
    .qe_valid       (qe_valid),
    .s1_valid_reg   (s1_valid_reg),
    .s1_id_reg      (s1_id_reg)
);
