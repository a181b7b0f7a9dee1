// Bound checker of ojv_st
`include "ojv_defs.vh"

module ojv_st_chk #(
    parameter VLEN      = 512,
    parameter NUM_OPS   = 8,
    parameter NUM_SLOTS = 32,
    parameter NUM_IMGS  = 16,
    parameter NUM_WIDS  = 32,
    parameter PA_W      = 48,
    parameter AXI_ID_W  = 6
) (
    input wire clk,
    input wire rst_n,

    input wire               kill_valid,
    input wire [NUM_OPS-1:0] kill_ent,

    input wire [$clog2(NUM_SLOTS):0] st_free_slots,
    input wire [ $clog2(NUM_IMGS):0] st_free_imgs,

    input wire                       st_alloc_valid,
    input wire [$clog2(NUM_OPS)-1:0] st_alloc_ent,
    input wire [      `OJV_OP_W-1:0] st_alloc_rec,

    input wire                       cap_done_valid,
    input wire [$clog2(NUM_OPS)-1:0] cap_done_ent,
    input wire                       cap_lo_valid,
    input wire [    `OJV_ELEM_W-1:0] cap_lo,
    input wire                       cap_hi_valid,
    input wire [    `OJV_ELEM_W-1:0] cap_hi,

    input wire                   m_vrfb_valid,
    input wire                   pa_st_req_valid,
    input wire                   pa_st_req_ready,
    input wire [`OJV_PREG_W-1:0] pa_st_req_reg,
    input wire                   pa_st_rsp_valid,

    input wire                       img_rd_valid,
    input wire [$clog2(NUM_OPS)-1:0] img_rd_ent,

    input wire                           sl_valid,
    input wire                           sl_ready,
    input wire                           sl_end,
    input wire [    $clog2(NUM_OPS)-1:0] sl_ent,
    input wire [PA_W-$clog2(VLEN/8)-1:0] sl_line,
    input wire [             VLEN/8-1:0] sl_bmask,
    input wire [                    3:0] sl_rel,
    input wire [     $clog2(VLEN/8)-1:0] sl_rot,
    input wire                           sl_list,
    input wire                           sl_ord,
    input wire [         `OJV_PCS_W-1:0] sl_pieces,

    input wire                m_axi_awvalid,
    input wire                m_axi_awready,
    input wire [AXI_ID_W-1:0] m_axi_awid,
    input wire [    PA_W-1:0] m_axi_awaddr,
    input wire [         7:0] m_axi_awlen,
    input wire [         2:0] m_axi_awsize,
    input wire [         1:0] m_axi_awburst,
    input wire                m_axi_wvalid,
    input wire                m_axi_wready,
    input wire [    VLEN-1:0] m_axi_wdata,
    input wire [  VLEN/8-1:0] m_axi_wstrb,
    input wire                m_axi_wlast,
    input wire                m_axi_bvalid,
    input wire                m_axi_bready,
    input wire [AXI_ID_W-1:0] m_axi_bid,
    input wire [         1:0] m_axi_bresp,

    input wire                       st_done_valid,
    input wire [$clog2(NUM_OPS)-1:0] st_done_ent,
    input wire                       wtrk_err_valid,
    input wire [     `OJV_LOG_W-1:0] wtrk_err_cause,
    input wire                       wtrk_err_id_valid,
    input wire [       AXI_ID_W-1:0] wtrk_err_id,
    input wire                       asm_err_valid,
    input wire [     `OJV_LOG_W-1:0] asm_err_cause,
    input wire                       asm_err_id_valid,
    input wire                       idle,

    // Internal state passed in by the bind
    input wire                                      line_q_push,
    input wire                                      line_q_push_ready,
    input wire [               $clog2(NUM_OPS)-1:0] pa_ent,
    input wire [                               2:0] pq_count,
    input wire [                     NUM_SLOTS-1:0] free_slots_map,
    input wire [             NUM_OPS*NUM_SLOTS-1:0] own_slots,
    input wire [                     NUM_OPS*4-1:0] resv_slots,
    input wire [                      NUM_IMGS-1:0] free_imgs_map,
    input wire [              NUM_OPS*NUM_IMGS-1:0] own_imgs,
    input wire [                     NUM_OPS*4-1:0] resv_imgs,
    input wire [                      NUM_WIDS-1:0] trk_valid,
    input wire [NUM_WIDS*(PA_W-$clog2(VLEN/8))-1:0] trk_line,
    input wire [               NUM_WIDS*VLEN/8-1:0] trk_strb,
    input wire [  NUM_OPS*($clog2(NUM_WIDS)+1)-1:0] wcount,
    input wire                                      line_held,
    input wire [                      NUM_WIDS-1:0] trk_ord,
    input wire                                      ord_held,
    input wire [                             8-1:0] list_rels,
    input wire                                      list_issue,
    input wire                                      push_suppress,
    input wire [                        VLEN/8-1:0] push_strb,
    input wire [                      NUM_WIDS-1:0] trk_timeout,
    input wire [                      NUM_WIDS-1:0] trk_report,
    input wire                                      held_by_timeout,
    input wire [               $clog2(NUM_OPS)-1:0] push_ent,
    input wire [           PA_W-$clog2(VLEN/8)-1:0] push_line,
    input wire [                        VLEN/8-1:0] push_bmask,
    input wire [             3*$clog2(NUM_OPS)-1:0] pb_ent,
    input wire                                      slot_wr_en,
    input wire [             $clog2(NUM_SLOTS)-1:0] slot_wr_addr,
    input wire [              $clog2(NUM_IMGS)-1:0] pa_img,
    input wire                                      img_wr_en,
    input wire [              $clog2(NUM_IMGS)-1:0] img_wr_addr,
    input wire [              $clog2(NUM_IMGS)-1:0] img_rd_addr,
    input wire                                      slot_rd_en,
    input wire [             $clog2(NUM_SLOTS)-1:0] slot_rd_addr,
    input wire [               $clog2(NUM_OPS)-1:0] asm_ent,
    input wire [                        VLEN/8-1:0] asm_bmask
);

  localparam VLENB = VLEN / 8;
  localparam LINE_W = PA_W - $clog2(VLENB);
  localparam WCNT_W = $clog2(NUM_WIDS) + 1;
  localparam WID_W = $clog2(NUM_WIDS);
  localparam ENT_W = $clog2(NUM_OPS);
  localparam IMG_W = $clog2(NUM_IMGS);
  localparam GEN_W = 32;

  wire [NUM_WIDS-1:0] b_mask = m_axi_bvalid ? (NUM_WIDS'(1) << m_axi_bid[WID_W-1:0]) : '0;
  wire b_late = m_axi_bvalid && trk_timeout[m_axi_bid[WID_W-1:0]];
  wire b_error = m_axi_bvalid && !b_late && m_axi_bresp[1];

  // Bookkeeping sums
  function automatic int slot_owned_total();
    int n = 0;
    for (int i = 0; i < NUM_OPS * NUM_SLOTS; i++) n += own_slots[i];
    for (int i = 0; i < NUM_SLOTS; i++) n += free_slots_map[i];
    return n;
  endfunction

  function automatic int img_owned_total();
    int n = 0;
    for (int i = 0; i < NUM_OPS * NUM_IMGS; i++) n += own_imgs[i];
    for (int i = 0; i < NUM_IMGS; i++) n += free_imgs_map[i];
    return n;
  endfunction

  function automatic bit slots_exclusive();
    logic [NUM_SLOTS-1:0] seen = free_slots_map;
    for (int e = 0; e < NUM_OPS; e++) begin
      if ((seen & own_slots[e*NUM_SLOTS+:NUM_SLOTS]) != '0) return 1'b0;
      seen |= own_slots[e*NUM_SLOTS+:NUM_SLOTS];
    end
    return 1'b1;
  endfunction

  function automatic bit imgs_exclusive();
    logic [NUM_IMGS-1:0] seen = free_imgs_map;
    for (int e = 0; e < NUM_OPS; e++) begin
      if ((seen & own_imgs[e*NUM_IMGS+:NUM_IMGS]) != '0) return 1'b0;
      seen |= own_imgs[e*NUM_IMGS+:NUM_IMGS];
    end
    return 1'b1;
  endfunction

  function automatic int resv_slots_total();
    int n = 0;
    for (int e = 0; e < NUM_OPS; e++) n += int'(resv_slots[e*4+:4]);
    return n;
  endfunction

  function automatic int resv_imgs_total();
    int n = 0;
    for (int e = 0; e < NUM_OPS; e++) n += int'(resv_imgs[e*4+:4]);
    return n;
  endfunction

  function automatic bit tracker_disjoint();
    for (int i = 0; i < NUM_WIDS; i++) begin
      for (int j = i + 1; j < NUM_WIDS; j++) begin
        if (trk_valid[i] && trk_valid[j] && trk_line[i*LINE_W+:LINE_W] == trk_line[j*LINE_W+:LINE_W]
            && (trk_strb[i*VLENB+:VLENB] & trk_strb[j*VLENB+:VLENB]) != '0)
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Bytes covered by the valid pieces of a list line, and piece bounds
  function automatic logic [VLENB-1:0] pieces_bytes(logic [`OJV_PCS_W-1:0] pcs);
    logic [VLENB-1:0] m = '0;
    for (int p = 0; p < `OJV_PIECES; p++) begin
      logic [`OJV_PC_W-1:0] pc = pcs[p*`OJV_PC_W+:`OJV_PC_W];
      if (pc[`OJV_PC_VALID])
        for (int b = 0; b <= int'(pc[`OJV_PC_LEN]); b++) m[int'(pc[`OJV_PC_OFF])+b] = 1'b1;
    end
    return m;
  endfunction

  function automatic bit pieces_well_formed(logic [`OJV_PCS_W-1:0] pcs);
    bit seen_unused = 1'b0;
    for (int p = 0; p < `OJV_PIECES; p++) begin
      logic [`OJV_PC_W-1:0] pc = pcs[p*`OJV_PC_W+:`OJV_PC_W];
      if (pc[`OJV_PC_VALID]) begin
        if (seen_unused) return 1'b0;
        if (int'(pc[`OJV_PC_OFF]) + int'(pc[`OJV_PC_LEN]) >= VLENB) return 1'b0;
        if (int'(pc[`OJV_PC_RBY]) + int'(pc[`OJV_PC_LEN]) >= VLENB) return 1'b0;
      end else begin
        if (pc != '0) return 1'b0;
        seen_unused = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  function automatic int wcount_total();
    int n = 0;
    for (int e = 0; e < NUM_OPS; e++) n += int'(wcount[e*WCNT_W+:WCNT_W]);
    return n;
  endfunction

  // Handshakes
  a_pa_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    pa_st_req_valid && !pa_st_req_ready && !(kill_valid && kill_ent[pa_ent])
    |=> pa_st_req_valid && $stable(
      pa_st_req_reg
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready
    |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready
    |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_sl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sl_valid && !sl_ready
    |=> sl_valid && $stable(
      {sl_end, sl_ent, sl_line, sl_bmask, sl_rel, sl_rot, sl_list, sl_ord, sl_pieces}
  ));

  // List lines: the strobes are the pieces' bytes, valid pieces come first
  a_sl_list_bmask :
  assert property (@(posedge clk) disable iff (!rst_n) sl_valid && sl_list |-> pieces_bytes(
      sl_pieces
  ) == sl_bmask && pieces_well_formed(
      sl_pieces
  ));
  a_sl_ord_list :
  assert property (@(posedge clk) disable iff (!rst_n) sl_valid && sl_ord |-> sl_list);

  // AXI fields and reset
  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen == 8'd0 && m_axi_awsize == 3'($clog2(
      VLENB
  )) && m_axi_awburst == 2'b01 && m_axi_awaddr[$clog2(
      VLENB
  )-1:0] == '0 && m_axi_awid < NUM_WIDS && trk_valid[m_axi_awid[$clog2(
      NUM_WIDS
  )-1:0]]);
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast);
  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bready);
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid |-> m_axi_bid < NUM_WIDS && trk_valid[m_axi_bid[$clog2(
      NUM_WIDS
  )-1:0]]);
  // Outputs are registered, so they are checked from the second cycle of reset on
  logic reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen
    |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_vrfb_valid && !pa_st_req_valid &&
        !sl_ready && !cap_done_valid && !st_done_valid && !wtrk_err_valid && !asm_err_valid);

  // Queues
  a_line_q_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) line_q_push |-> line_q_push_ready);
  a_pa_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) pa_st_rsp_valid |-> pq_count != 3'd0);
  a_pa_q_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    pa_st_req_valid && pa_st_req_ready && !pa_st_rsp_valid |-> pq_count < 3'd4);

  // Slots and images: each is free or owned by one store, and counts add up
  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_owned_total() == NUM_SLOTS && slots_exclusive());
  a_imgs_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    img_owned_total() == NUM_IMGS && imgs_exclusive());
  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(st_free_slots) + resv_slots_total() == NUM_SLOTS);
  a_img_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(st_free_imgs) + resv_imgs_total() == NUM_IMGS);
  a_alloc_fits :
  assert property (@(posedge clk) disable iff (!rst_n) st_alloc_valid |-> st_free_slots >= ($clog2(
      NUM_SLOTS
  ) + 1)'(st_alloc_rec[`OJV_OP_NREGS]) && st_free_imgs >= ($clog2(
      NUM_IMGS
  ) + 1)'(st_alloc_rec[`OJV_OP_NIMG]));

  // Write tracker
  a_tracker_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) tracker_disjoint());
  // A timed-out write stops counting for its store once its report has gone out
  a_tracker_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      (trk_valid & ~trk_timeout) | trk_report
  ) == wcount_total());
  a_ord_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(trk_valid & trk_ord) <= 1);
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> ((trk_valid & ~trk_timeout) | trk_report) == '0);

  // Write watchdog: an entry leaves only at its own B, a timed-out one keeps
  // its line and strobes, and an entry waiting to report is not reused
  a_freed_by_b :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ($past(
      trk_valid & ~b_mask
  ) & ~trk_valid) == '0);
  a_report_not_reused :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (trk_valid & ~$past(
      trk_valid
  ) & $past(
      trk_report
  )) == '0);
  a_timeout_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (trk_report & ~trk_timeout) == '0);
  for (genvar w = 0; w < NUM_WIDS; w++) begin : g_wdog
    a_timeout_keeps_line :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk_valid[w] && trk_timeout[w] && !b_mask[w]
      |=> trk_valid[w] && $stable(
        trk_line[w*LINE_W+:LINE_W]
    ) && $stable(
        trk_strb[w*VLENB+:VLENB]
    ));
  end

  // Error reports: one per cycle per source, none lost, none from a late B
  a_b_error_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_error |=> wtrk_err_valid && wtrk_err_id == $past(
      m_axi_bid
  ) && wtrk_err_cause == ($past(
      m_axi_bresp[0]
  ) ? `OJV_LOG_BRESP_DECERR : `OJV_LOG_BRESP_SLVERR));
  a_late_b_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_late |=> !wtrk_err_valid || wtrk_err_cause == `OJV_LOG_WR_TIMEOUT);
  a_timeout_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_report != '0 && !b_error |=> wtrk_err_valid && wtrk_err_cause == `OJV_LOG_WR_TIMEOUT &&
        ($past(
      trk_report
  ) & ~trk_report) == (NUM_WIDS'(1) << wtrk_err_id[WID_W-1:0]));
  a_wtrk_err_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    wtrk_err_valid |-> wtrk_err_id_valid && wtrk_err_id < NUM_WIDS &&
        (wtrk_err_cause == `OJV_LOG_BRESP_SLVERR || wtrk_err_cause == `OJV_LOG_BRESP_DECERR ||
         wtrk_err_cause == `OJV_LOG_WR_TIMEOUT));

  // A line with a bad slot byte leaves without strobes, so it never shows AW
  a_suppressed_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) line_q_push && push_suppress |-> push_strb == '0);
  a_suppressed_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_q_push && push_suppress |=> asm_err_valid && asm_err_cause == `OJV_LOG_SLOT_DBE &&
        !asm_err_id_valid);
  a_asm_err_only_suppressed :
  assert property (@(posedge clk) disable iff (!rst_n) asm_err_valid |-> $past(
      line_q_push && push_suppress
  ));
  a_wstrb_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb != '0);

  // Kill: killed stores report nothing, perform items are never killed
  a_cap_done_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    cap_done_valid |-> !(kill_valid && kill_ent[cap_done_ent]));
  a_st_done_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_done_valid |-> !(kill_valid && kill_ent[st_done_ent]));
  a_sl_not_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    sl_valid |-> !(kill_valid && kill_ent[sl_ent]));
  a_cap_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cap_done_valid && cap_lo_valid && cap_hi_valid |-> cap_lo <= cap_hi);

  // Write IDs in flight from AW to B, stores by entry and generation, and
  // the line items from their acceptance to the queue push and from there to AW
  typedef struct packed {
    logic [ENT_W-1:0]  ent;
    logic [GEN_W-1:0]  gen;
    logic [LINE_W-1:0] line;
    logic [VLENB-1:0]  bmask;
  } item_t;

  // Port-A reads of operand images from the request to the response
  typedef struct packed {
    logic [ENT_W-1:0] ent;
    logic [GEN_W-1:0] gen;
    logic [IMG_W-1:0] img;
  } image_read_t;

  item_t                       accepted_q       [        $];
  item_t                       sent_q           [        $];
  image_read_t                 image_q          [        $];

  logic        [ NUM_WIDS-1:0] id_busy_reg;
  int                          in_flight_reg;
  logic                        aw_hold_reg;
  logic                        w_hold_reg;
  logic        [    WID_W-1:0] aw_idx;

  // Each entry's current store: the generation counts its allocations
  logic        [    GEN_W-1:0] gen_reg          [  NUM_OPS];
  logic        [  NUM_OPS-1:0] ent_live_reg;
  logic        [  NUM_OPS-1:0] ent_captured_reg;
  logic        [  NUM_OPS-1:0] ent_items_reg;
  logic        [  NUM_OPS-1:0] ent_ended_reg;
  logic        [  NUM_OPS-1:0] ent_killed_reg;
  logic        [  NUM_OPS-1:0] kill_now;

  // Store and generation whose capture last wrote each slot and image
  logic        [NUM_SLOTS-1:0] slot_written_reg;
  logic        [    ENT_W-1:0] slot_ent_reg     [NUM_SLOTS];
  logic        [    GEN_W-1:0] slot_gen_reg     [NUM_SLOTS];
  logic        [ NUM_IMGS-1:0] img_written_reg;
  logic        [    ENT_W-1:0] img_ent_reg      [ NUM_IMGS];
  logic        [    GEN_W-1:0] img_gen_reg      [ NUM_IMGS];
  logic        [    GEN_W-1:0] pb_gen_reg       [      1:2];

  logic                        aw_new;
  logic                        w_new;
  logic                        line_push;
  logic                        push_matches;
  logic                        aw_matches;
  logic                        aw_store_ok;
  logic                        sl_store_ok;
  logic        [    ENT_W-1:0] slot_wr_ent;
  logic                        slot_write_ok;
  logic                        img_write_ok;
  logic                        slot_read_ok;
  logic                        img_read_ok;
  logic                        done_drained;

  assign aw_idx      = m_axi_awid[WID_W-1:0];
  assign aw_new      = m_axi_awvalid && !aw_hold_reg;
  assign w_new       = m_axi_wvalid && !w_hold_reg;
  assign line_push   = line_q_push && push_bmask != '0;
  assign kill_now    = kill_valid ? kill_ent : '0;
  assign slot_wr_ent = pb_ent[2*ENT_W+:ENT_W];

  // The store of this generation is still in its entry and not killed
  function automatic bit current(logic [ENT_W-1:0] ent, logic [GEN_W-1:0] gen);
    return gen == gen_reg[ent] && ent_live_reg[ent] && !ent_killed_reg[ent] && !kill_now[ent];
  endfunction

  always_comb begin
    push_matches = accepted_q.size() != 0 && accepted_q[0].ent == push_ent &&
        accepted_q[0].line == push_line && accepted_q[0].bmask == push_bmask;
    aw_matches = sent_q.size() != 0 && m_axi_wvalid &&
        sent_q[0].line == m_axi_awaddr[PA_W-1:$clog2(VLENB)] && sent_q[0].bmask == m_axi_wstrb;
    aw_store_ok = sent_q.size() != 0 && current(sent_q[0].ent, sent_q[0].gen) &&
        ent_captured_reg[sent_q[0].ent] && ent_items_reg[sent_q[0].ent];
    sl_store_ok = ent_live_reg[sl_ent] && ent_captured_reg[sl_ent] && !ent_killed_reg[sl_ent] &&
        !ent_ended_reg[sl_ent];
    slot_write_ok = current(slot_wr_ent, pb_gen_reg[2]) &&
        own_slots[int'(slot_wr_ent)*NUM_SLOTS+int'(slot_wr_addr)];
    img_write_ok = image_q.size() != 0 && image_q[0].img == img_wr_addr &&
        current(image_q[0].ent, image_q[0].gen) &&
        own_imgs[int'(image_q[0].ent)*NUM_IMGS+int'(img_wr_addr)];
    slot_read_ok = slot_written_reg[slot_rd_addr] && slot_ent_reg[slot_rd_addr] == asm_ent &&
        slot_gen_reg[slot_rd_addr] == gen_reg[asm_ent] &&
        own_slots[int'(asm_ent)*NUM_SLOTS+int'(slot_rd_addr)];
    img_read_ok = img_written_reg[img_rd_addr] && img_ent_reg[img_rd_addr] == img_rd_ent &&
        img_gen_reg[img_rd_addr] == gen_reg[img_rd_ent];
    done_drained = 1'b1;
    foreach (accepted_q[i]) if (accepted_q[i].ent == st_done_ent) done_drained = 1'b0;
    foreach (sent_q[i]) if (sent_q[i].ent == st_done_ent) done_drained = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_q.delete();
      sent_q.delete();
      image_q.delete();
      id_busy_reg      <= '0;
      in_flight_reg    <= 0;
      aw_hold_reg      <= 1'b0;
      w_hold_reg       <= 1'b0;
      ent_live_reg     <= '0;
      ent_captured_reg <= '0;
      ent_items_reg    <= '0;
      ent_ended_reg    <= '0;
      ent_killed_reg   <= '0;
      slot_written_reg <= '0;
      img_written_reg  <= '0;
      for (int e = 0; e < NUM_OPS; e++) gen_reg[e] <= '0;
    end else begin
      aw_hold_reg   <= m_axi_awvalid && !m_axi_awready;
      w_hold_reg    <= m_axi_wvalid && !m_axi_wready;
      in_flight_reg <= in_flight_reg + int'(aw_new) - int'(m_axi_bvalid);
      for (int w = 0; w < NUM_WIDS; w++) begin
        if (m_axi_bvalid && m_axi_bid[WID_W-1:0] == WID_W'(w)) id_busy_reg[w] <= 1'b0;
        if (aw_new && aw_idx == WID_W'(w)) id_busy_reg[w] <= 1'b1;
      end

      for (int e = 0; e < NUM_OPS; e++) begin
        if (kill_now[e]) ent_killed_reg[e] <= 1'b1;
        if (cap_done_valid && cap_done_ent == ENT_W'(e)) ent_captured_reg[e] <= 1'b1;
        if (sl_valid && sl_ready && sl_ent == ENT_W'(e)) begin
          ent_items_reg[e] <= 1'b1;
          if (sl_end) ent_ended_reg[e] <= 1'b1;
        end
        if (st_done_valid && st_done_ent == ENT_W'(e)) ent_live_reg[e] <= 1'b0;
        if (st_alloc_valid && st_alloc_ent == ENT_W'(e)) begin
          gen_reg[e]          <= gen_reg[e] + 1'b1;
          ent_live_reg[e]     <= 1'b1;
          ent_captured_reg[e] <= 1'b0;
          ent_items_reg[e]    <= 1'b0;
          ent_ended_reg[e]    <= 1'b0;
          ent_killed_reg[e]   <= kill_now[e];
        end
      end

      // Capture writes carry the generation that issued their read
      pb_gen_reg[1] <= gen_reg[pb_ent[0+:ENT_W]];
      pb_gen_reg[2] <= pb_gen_reg[1];
      if (slot_wr_en) begin
        slot_written_reg[slot_wr_addr] <= 1'b1;
        slot_ent_reg[slot_wr_addr]     <= slot_wr_ent;
        slot_gen_reg[slot_wr_addr]     <= pb_gen_reg[2];
      end
      if (pa_st_req_valid && pa_st_req_ready) image_q.push_back('{pa_ent, gen_reg[pa_ent], pa_img});
      if (img_wr_en && image_q.size() != 0) begin
        img_written_reg[img_wr_addr] <= 1'b1;
        img_ent_reg[img_wr_addr]     <= image_q[0].ent;
        img_gen_reg[img_wr_addr]     <= image_q[0].gen;
      end
      if (pa_st_rsp_valid && image_q.size() != 0) void'(image_q.pop_front());

      if (sl_valid && sl_ready && sl_bmask != '0)
        accepted_q.push_back('{sl_ent, gen_reg[sl_ent], sl_line, sl_bmask});
      if (line_push && accepted_q.size() != 0) begin
        if (!push_suppress) sent_q.push_back(accepted_q[0]);
        void'(accepted_q.pop_front());
      end
      if (aw_new && sent_q.size() != 0) void'(sent_q.pop_front());
    end
  end

  // Store writes after commit: an item is taken only for the store that now
  // holds its entry, once that store has completed and before its end item,
  // and a write goes out only while that same generation is live and never
  // killed. A kill never names a store whose perform items have started.
  a_sl_store_live :
  assert property (@(posedge clk) disable iff (!rst_n) sl_valid && sl_ready |-> sl_store_ok)
  else $error("st: item of entry %0d taken outside its store's perform pass", sl_ent);
  a_aw_store_live :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> aw_store_ok)
  else
    $error(
        "st: AW of entry %0d generation %0d, entry at generation %0d",
        sent_q[0].ent,
        sent_q[0].gen,
        gen_reg[sent_q[0].ent]
    );
  a_kill_not_performing :
  assert property (@(posedge clk) disable iff (!rst_n)
    kill_valid |-> (kill_ent & ent_items_reg & ent_live_reg) == '0);
  a_aw_with_w :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new == w_new);

  // The bytes of a write come from slots that its own store captured: a
  // capture write lands only for a live store of the generation that issued
  // its read, in a slot or image that store owns, and the assembly and the
  // AGU read only what the entry's current store wrote. A read or response
  // left over from a killed store therefore fails here, before any AW. Image
  // reads are held to the writer only, since a released image still holds its
  // store's data until another store writes it.
  a_slot_write_live :
  assert property (@(posedge clk) disable iff (!rst_n) slot_wr_en |-> slot_write_ok)
  else
    $error(
        "st: slot %0d written for entry %0d generation %0d, entry at generation %0d",
        slot_wr_addr,
        slot_wr_ent,
        pb_gen_reg[2],
        gen_reg[slot_wr_ent]
    );
  a_img_write_live :
  assert property (@(posedge clk) disable iff (!rst_n) img_wr_en |-> img_write_ok)
  else
    $error(
        "st: image %0d written for entry %0d generation %0d, entry at generation %0d",
        img_wr_addr,
        image_q[0].ent,
        image_q[0].gen,
        gen_reg[image_q[0].ent]
    );
  a_slot_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) slot_rd_en && asm_bmask != '0 |-> slot_read_ok)
  else $error("st: slot %0d read for entry %0d, not captured by its store", slot_rd_addr, asm_ent);
  a_img_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) img_rd_valid |-> img_read_ok)
  else
    $error("st: image %0d read for entry %0d, not captured by its store", img_rd_addr, img_rd_ent);

  // Write IDs: no AWID again before its B, never more writes than entries
  a_aw_id_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_new |-> m_axi_awid < NUM_WIDS && !id_busy_reg[aw_idx]);
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight_reg <= NUM_WIDS);

  // Every line item leaves assembly once, in order, and then goes out once
  // with its own strobes, unless its strobes were cleared for a bad byte
  a_push_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) line_push |-> push_matches);
  a_aw_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) aw_new |-> aw_matches);
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n) st_done_valid |-> done_drained);

  // Coverage
  c_line_held :
  cover property (@(posedge clk) disable iff (!rst_n) line_held);
  c_kill_in_capture :
  cover property (@(posedge clk) disable iff (!rst_n) kill_valid && pa_st_req_valid);
  c_kill_mask_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) kill_valid && pq_count != 3'd0);
  c_ord_held :
  cover property (@(posedge clk) disable iff (!rst_n) ord_held);
  c_list_multi_slot :
  cover property (@(posedge clk) disable iff (!rst_n) list_issue && $countones(list_rels) > 1);
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) wtrk_err_valid && wtrk_err_cause == `OJV_LOG_WR_TIMEOUT);
  c_late_b :
  cover property (@(posedge clk) disable iff (!rst_n) b_late);
  c_held_by_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) held_by_timeout);
  c_suppressed :
  cover property (@(posedge clk) disable iff (!rst_n) line_q_push && push_suppress);
  c_end_item :
  cover property (@(posedge clk) disable iff (!rst_n) sl_valid && sl_ready && sl_end && sl_bmask == '0);

endmodule

bind ojv_st ojv_st_chk #(
    .VLEN     (VLEN),
    .NUM_OPS  (NUM_OPS),
    .NUM_SLOTS(NUM_SLOTS),
    .NUM_IMGS (NUM_IMGS),
    .NUM_WIDS (NUM_WIDS),
    .PA_W     (PA_W),
    .AXI_ID_W (AXI_ID_W)
) u_ojv_st_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .kill_valid       (kill_valid),
    .kill_ent         (kill_ent),
    .st_free_slots    (st_free_slots),
    .st_free_imgs     (st_free_imgs),
    .st_alloc_valid   (st_alloc_valid),
    .st_alloc_ent     (st_alloc_ent),
    .st_alloc_rec     (st_alloc_rec),
    .cap_done_valid   (cap_done_valid),
    .cap_done_ent     (cap_done_ent),
    .cap_lo_valid     (cap_lo_valid),
    .cap_lo           (cap_lo),
    .cap_hi_valid     (cap_hi_valid),
    .cap_hi           (cap_hi),
    .m_vrfb_valid     (m_vrfb_valid),
    .pa_st_req_valid  (pa_st_req_valid),
    .pa_st_req_ready  (pa_st_req_ready),
    .pa_st_req_reg    (pa_st_req_reg),
    .pa_st_rsp_valid  (pa_st_rsp_valid),
    .img_rd_valid     (img_rd_valid),
    .img_rd_ent       (img_rd_ent),
    .sl_valid         (sl_valid),
    .sl_ready         (sl_ready),
    .sl_end           (sl_end),
    .sl_ent           (sl_ent),
    .sl_line          (sl_line),
    .sl_bmask         (sl_bmask),
    .sl_rel           (sl_rel),
    .sl_rot           (sl_rot),
    .sl_list          (sl_list),
    .sl_ord           (sl_ord),
    .sl_pieces        (sl_pieces),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_awid       (m_axi_awid),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awsize     (m_axi_awsize),
    .m_axi_awburst    (m_axi_awburst),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .m_axi_bid        (m_axi_bid),
    .m_axi_bresp      (m_axi_bresp),
    .st_done_valid    (st_done_valid),
    .st_done_ent      (st_done_ent),
    .wtrk_err_valid   (wtrk_err_valid),
    .wtrk_err_cause   (wtrk_err_cause),
    .wtrk_err_id_valid(wtrk_err_id_valid),
    .wtrk_err_id      (wtrk_err_id),
    .asm_err_valid    (asm_err_valid),
    .asm_err_cause    (asm_err_cause),
    .asm_err_id_valid (asm_err_id_valid),
    .idle             (idle),
    .line_q_push      (u_asm.sh_valid_reg),
    .line_q_push_ready(u_asm.q_in_ready),
    .pa_ent           (u_cap.u_img.pa_ent_reg),
    .pq_count         (u_cap.u_img.pq_count_reg),
    .free_slots_map   (u_cap.u_data.free_slots_reg),
    .own_slots        (u_cap.u_data.own_slots_reg),
    .resv_slots       (u_cap.u_data.resv_slots_reg),
    .free_imgs_map    (u_cap.u_img.free_imgs_reg),
    .own_imgs         (u_cap.u_img.own_imgs_reg),
    .resv_imgs        (u_cap.u_img.resv_imgs_reg),
    .trk_valid        (u_wtrk.trk_valid_reg),
    .trk_line         (u_wtrk.trk_line_reg),
    .trk_strb         (u_wtrk.trk_strb_reg),
    .wcount           (u_wtrk.wcount_reg),
    .line_held        (u_wtrk.q_valid & u_wtrk.q_is_line & u_wtrk.conflict),
    .trk_ord          (u_wtrk.trk_ord_reg),
    .ord_held         (u_wtrk.q_valid & u_wtrk.q_is_line & u_wtrk.q_ord & u_wtrk.ord_busy),
    .list_rels        (u_asm.in_rels_reg),
    .list_issue       (u_asm.issue & u_asm.in_list_reg),
    .push_suppress    (u_asm.suppress),
    .push_strb        (u_asm.q_in[VLEN+:VLEN/8]),
    .trk_timeout      (u_wtrk.timeout_reg),
    .trk_report       (u_wtrk.report_reg),
    .held_by_timeout  (u_wtrk.q_valid & u_wtrk.q_is_line & |(u_wtrk.overlap & u_wtrk.timeout_reg)),
    .push_ent         (u_asm.sh_ent_reg),
    .push_line        (u_asm.sh_line_reg),
    .push_bmask       (u_asm.sh_bmask_reg),
    .pb_ent           (u_cap.u_data.pb_ent_reg),
    .slot_wr_en       (slot_wr_en),
    .slot_wr_addr     (slot_wr_addr),
    .pa_img           (u_cap.u_img.pa_img_reg),
    .img_wr_en        (img_wr_en),
    .img_wr_addr      (img_wr_addr),
    .img_rd_addr      (img_ram_rd_addr),
    .slot_rd_en       (slot_rd_en),
    .slot_rd_addr     (slot_rd_addr),
    .asm_ent          (u_asm.in_ent_reg),
    .asm_bmask        (u_asm.in_bmask_reg)
);

// st sees no commit, so the link from a store item to ord's committed entry
// is checked where both are visible
module ojv_st_commit_chk #(
    parameter NUM_OPS = 8
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       sl_valid,
    input wire                       sl_ready,
    input wire [$clog2(NUM_OPS)-1:0] sl_ent,
    input wire [        NUM_OPS-1:0] ord_valid,
    input wire [        NUM_OPS-1:0] ord_committed,
    input wire [        NUM_OPS-1:0] ord_started
);

  // An item st takes belongs to a committed store whose perform pass has started
  a_sl_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
    sl_valid && sl_ready |-> ord_valid[sl_ent] && ord_committed[sl_ent] && ord_started[sl_ent])
  else
    $error(
        "st: item of entry %0d taken while ord holds no committed, performing store there", sl_ent
    );

endmodule

bind ojv_lsu ojv_st_commit_chk #(
    .NUM_OPS(NUM_OPS)
) u_ojv_st_commit_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sl_valid     (sl_valid),
    .sl_ready     (sl_ready),
    .sl_ent       (sl_ent),
    .ord_valid    (u_ord.valid_reg),
    .ord_committed(u_ord.committed_reg),
    .ord_started  (u_ord.started_reg)
);
