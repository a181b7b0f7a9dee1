// Bound checker for ojv_rtrk
`include "ojv_defs.vh"

module ojv_rtrk_chk #(
    parameter VLEN     = 512,
    parameter NUM_RIDS = 64,
    parameter PA_W     = 48,
    parameter AXI_ID_W = 6
) (
    input wire clk,
    input wire rst_n,

    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    input wire                           ld_valid,
    input wire                           ld_ready,
    input wire [         `OJV_TAG_W-1:0] ld_tag,
    input wire [PA_W-$clog2(VLEN/8)-1:0] ld_line,
    input wire [             VLEN/8-1:0] ld_bmask,
    input wire [        `OJV_ELEM_W-1:0] ld_elem,
    input wire [        `OJV_PREG_W-1:0] ld_reg,
    input wire [     $clog2(VLEN/8)-1:0] ld_rot,
    input wire                           ld_list,
    input wire                           ld_ord,
    input wire [         `OJV_PCS_W-1:0] ld_pieces,

    input wire                m_axi_arvalid,
    input wire                m_axi_arready,
    input wire [AXI_ID_W-1:0] m_axi_arid,
    input wire [    PA_W-1:0] m_axi_araddr,
    input wire [         7:0] m_axi_arlen,
    input wire [         2:0] m_axi_arsize,
    input wire [         1:0] m_axi_arburst,
    input wire                m_axi_rvalid,
    input wire                m_axi_rready,
    input wire [AXI_ID_W-1:0] m_axi_rid,
    input wire                m_axi_rlast,

    input wire                        rb_valid,
    input wire                        rb_ready,
    input wire [$clog2(NUM_RIDS)-1:0] rb_id,
    input wire [                 1:0] rb_resp,
    input wire                        rb_timeout,
    input wire                        rb_free,

    input wire [        NUM_RIDS-1:0] rid_discard,
    input wire [        NUM_RIDS-1:0] rid_killed,
    input wire [                15:0] rd_wdog_limit,
    input wire                        rid_free_valid,
    input wire [$clog2(NUM_RIDS)-1:0] rid_free_id,
    input wire                        idle,

    // Internal
    input wire                        alloc_go,
    input wire [$clog2(NUM_RIDS)-1:0] alloc_id,
    input wire [      `OJV_TAG_W-1:0] in0_tag,
    input wire [        NUM_RIDS-1:0] alloc_reg,
    input wire [  $clog2(NUM_RIDS):0] fresh_reg,
    input wire [  $clog2(NUM_RIDS):0] free_count,
    input wire [$clog2(NUM_RIDS)+1:0] rbq_count,
    input wire                        beat_ok,
    input wire                        free_pop,
    input wire                        in0_ord,
    input wire [        NUM_RIDS-1:0] timeout_hit,
    input wire                        rbq_push,
    input wire                        rbq_in_ready,
    input wire [$clog2(NUM_RIDS)+3:0] rbq_in,
    input wire [        NUM_RIDS-1:0] tq_pend_reg
);

  localparam RID_W = $clog2(NUM_RIDS);
  localparam OFF_W = $clog2(VLEN / 8);
  localparam TAG_W = `OJV_TAG_W;

  // Shadow state: tag per ID, AR sent and beat not back, beat back and ID
  // not yet freed
  logic   [   TAG_W-1:0] shadow_tag                               [NUM_RIDS];
  logic   [NUM_RIDS-1:0] out_bits;
  logic   [NUM_RIDS-1:0] got_bits;
  logic   [NUM_RIDS-1:0] ord_bits;

  // Watchdog shadow: timed out since the AR, timeout entry not yet popped by
  // wb, cycle and limit of the AR handshake
  logic   [NUM_RIDS-1:0] timed_bits;
  logic   [NUM_RIDS-1:0] tentry_bits;
  longint                cycle;
  longint                ar_at                                    [NUM_RIDS];
  logic   [        15:0] ar_limit                                 [NUM_RIDS];

  wire                   ar_fire = m_axi_arvalid && m_axi_arready;
  wire                   beat = m_axi_rvalid && m_axi_rready;
  wire    [   RID_W-1:0] ar_idx = m_axi_arid[RID_W-1:0];
  wire    [   RID_W-1:0] r_idx = m_axi_rid[RID_W-1:0];

  wire                   rbq_in_timeout = rbq_in[1];
  wire                   rbq_in_free = rbq_in[0];
  wire    [   RID_W-1:0] rbq_in_id = rbq_in[RID_W+3:4];
  wire                   rb_pop = rb_valid && rb_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_bits    <= '0;
      got_bits    <= '0;
      ord_bits    <= '0;
      timed_bits  <= '0;
      tentry_bits <= '0;
      cycle       <= 0;
    end else begin
      cycle <= cycle + 1;
      if (ar_fire) begin
        ar_at[ar_idx]    <= cycle;
        ar_limit[ar_idx] <= rd_wdog_limit;
      end
      timed_bits <= timed_bits | timeout_hit;
      if (rbq_push && rbq_in_timeout) tentry_bits[rbq_in_id] <= 1'b1;
      if (rb_pop && rb_timeout) tentry_bits[rb_id] <= 1'b0;
      if (rid_free_valid) timed_bits[rid_free_id] <= 1'b0;
      if (alloc_go) shadow_tag[alloc_id] <= in0_tag;
      if (alloc_go) ord_bits[alloc_id] <= in0_ord;
      if (beat && out_bits[r_idx]) ord_bits[r_idx] <= 1'b0;
      if (ar_fire) out_bits[ar_idx] <= 1'b1;
      if (beat && out_bits[r_idx]) begin
        out_bits[r_idx] <= 1'b0;
        got_bits[r_idx] <= 1'b1;
      end
      if (rid_free_valid) got_bits[rid_free_id] <= 1'b0;
    end
  end

  // Handshakes
  a_ld_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_valid && !ld_ready && !(kill_valid && kill_mask[ld_tag]) |=>
      (kill_valid && kill_mask[$past(
      ld_tag
  )]) || (ld_valid && $stable(
      {ld_tag, ld_line, ld_bmask, ld_elem, ld_reg, ld_rot, ld_list, ld_ord, ld_pieces}
  )));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  a_rb_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rb_valid && !rb_ready |=> rb_valid && $stable(
      {rb_id, rb_resp, rb_timeout, rb_free}
  ));

  // AR format
  a_ar_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 8'd0 && m_axi_arsize == OFF_W[2:0] &&
      m_axi_arburst == 2'b01 && m_axi_araddr[OFF_W-1:0] == '0 &&
      int'(m_axi_arid) < NUM_RIDS);

  // Reset behaviour
  a_rready_reset :
  assert property (@(posedge clk) m_axi_rready == rst_n);

  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !ld_ready);

  // Valid outputs are low from the second reset edge on
  logic reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;

  a_valid_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !m_axi_arvalid && !rb_valid);

  // AXI read protocol: one beat per AR, single beat, known ID
  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !out_bits[ar_idx] &&
                   !got_bits[ar_idx]);

  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat |-> int'(m_axi_rid) < NUM_RIDS && out_bits[r_idx] && m_axi_rlast);

  // ID lifecycle
  a_alloc_free_id :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_go |-> !alloc_reg[alloc_id]);

  a_alloc_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_go |-> !(kill_valid && kill_mask[in0_tag]));

  a_free_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      rid_free_valid |-> alloc_reg[rid_free_id] && got_bits[rid_free_id]);

  a_discard_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (rid_discard & ~alloc_reg) == '0);

  a_ids_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      alloc_reg
  ) + free_count + (NUM_RIDS - fresh_reg) == NUM_RIDS);

  // Ordered reads: an ordered line gets its ID, and so its AR, only when
  // every earlier ordered read has had its beat
  a_ord_one_out :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_go && in0_ord |-> ord_bits == '0);

  a_ord_at_most_one :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(ord_bits) <= 1);

  a_beat_queued :
  assert property (@(posedge clk) disable iff (!rst_n) beat && out_bits[r_idx] |-> beat_ok);

  // FIFOs
  a_rbq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rbq_push |-> rbq_in_ready);

  // Watchdog: at most one timeout per AR, never for a read whose beat is
  // back or in this cycle, and within the limit's bound when the limit did
  // not change
  a_timeout_once :
  assert property (@(posedge clk) disable iff (!rst_n) (timeout_hit & timed_bits) == '0);

  a_timeout_out :
  assert property (@(posedge clk) disable iff (!rst_n) (timeout_hit & ~out_bits) == '0);

  a_timeout_not_beat :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> !timeout_hit[r_idx]);

  // A timed-out ID is freed only by its late beat, after wb has taken its
  // timeout entry, and never twice
  a_timed_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rid_free_valid |-> !tentry_bits[rid_free_id] && !tq_pend_reg[rid_free_id] &&
      !(rb_pop && rb_timeout && !rb_free && rb_id == rid_free_id));

  a_timed_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) (timed_bits & alloc_reg & ~rid_discard) == '0);

  a_killed_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) (rid_killed & ~rid_discard) == '0);

  a_timeout_entry_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbq_push && rbq_in_timeout |-> !tentry_bits[rbq_in_id] && timed_bits[rbq_in_id]);

  a_tq_pend_timed :
  assert property (@(posedge clk) disable iff (!rst_n) (tq_pend_reg & ~timed_bits) == '0);

  a_free_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) free_pop |-> free_count != 0);

  a_free_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rid_free_valid |-> free_count < NUM_RIDS);

  // Kill marks every read of a killed tag until the ID is freed
  genvar g;
  generate
    for (g = 0; g < NUM_RIDS; g = g + 1) begin : g_id
      a_kill_marks :
      assert property (@(posedge clk) disable iff (!rst_n)
          alloc_reg[g] && kill_valid && kill_mask[shadow_tag[g]] &&
          !(rid_free_valid && rid_free_id == g) |=> rid_discard[g]);

      a_timeout_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          timeout_hit[g] && rd_wdog_limit == ar_limit[g] |->
          cycle - ar_at[g] >= longint'(ar_limit[g]) &&
          cycle - ar_at[g] <= longint'(ar_limit[g]) + longint'(ar_limit[g][15:2]) + 8);

      a_discard_holds :
      assert property (@(posedge clk) disable iff (!rst_n)
          rid_discard[g] && !(rid_free_valid && rid_free_id == g) |=> rid_discard[g]);
    end
  endgenerate

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> (alloc_reg & ~timed_bits) == '0 && !m_axi_arvalid && !rb_valid && tq_pend_reg == '0);

endmodule

bind ojv_rtrk ojv_rtrk_chk #(
    .VLEN    (VLEN),
    .NUM_RIDS(NUM_RIDS),
    .PA_W    (PA_W),
    .AXI_ID_W(AXI_ID_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .kill_valid    (kill_valid),
    .kill_mask     (kill_mask),
    .ld_valid      (ld_valid),
    .ld_ready      (ld_ready),
    .ld_tag        (ld_tag),
    .ld_line       (ld_line),
    .ld_bmask      (ld_bmask),
    .ld_elem       (ld_elem),
    .ld_reg        (ld_reg),
    .ld_rot        (ld_rot),
    .ld_list       (ld_list),
    .ld_ord        (ld_ord),
    .ld_pieces     (ld_pieces),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rlast   (m_axi_rlast),
    .rb_valid      (rb_valid),
    .rb_ready      (rb_ready),
    .rb_id         (rb_id),
    .rb_resp       (rb_resp),
    .rb_timeout    (rb_timeout),
    .rb_free       (rb_free),
    .rid_discard   (rid_discard),
    .rid_killed    (rid_killed),
    .rd_wdog_limit (rd_wdog_limit),
    .rid_free_valid(rid_free_valid),
    .rid_free_id   (rid_free_id),
    .idle          (idle),
    .alloc_go      (alloc_go),
    .alloc_id      (alloc_id),
    .in0_tag       (in0_tag),
    .alloc_reg     (alloc_reg),
    .fresh_reg     (fresh_reg),
    .free_count    (free_count),
    .rbq_count     (rbq_count),
    .beat_ok       (beat_ok),
    .free_pop      (free_pop),
    .in0_ord       (in0_ord),
    .timeout_hit   (timeout_hit),
    .rbq_push      (rbq_push),
    .rbq_in_ready  (rbq_in_ready),
    .rbq_in        (rbq_in),
    .tq_pend_reg   (tq_pend_reg)
);
