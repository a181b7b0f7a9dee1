// Translation unit: page cache lookup, TLB misses and in-order release
//
// Line items from the AGU and page checks from ord each land in an input
// register, and one of them per cycle is looked up in the page cache and the
// miss table. Line items then wait in an in-order queue, and checks in their
// own queue, until their translation is known, so several misses can be out
// while the head waits. We release lines in arrival order to rtrk and st, and
// the first translation fault of a load pass drops its later lines, aborts the
// AGU pass and is reported with the pass end to wb.
`include "ojv_defs.vh"

module ojv_xlat #(
    parameter VLEN        = 512,
    parameter NUM_OPS     = 8,
    parameter PC_ENTRIES  = 8,
    parameter TLB_CREDITS = 4,
    parameter PA_W        = 48
) (
    input wire clk,
    input wire rst_n,

    // Kill and fence
    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,
    input wire [      NUM_OPS-1:0] kill_ent,
    input wire                     fence_fire,

    // Line stream from the AGU
    input  wire                       lq_valid,
    output wire                       lq_ready,
    input  wire [                1:0] lq_kind,
    input  wire                       lq_last,
    input  wire [$clog2(NUM_OPS)-1:0] lq_ent,
    input  wire [     `OJV_TAG_W-1:0] lq_tag,
    input  wire                       lq_fof,
    // Line offset bits of the address are zero and not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `OJV_VA_W-1:0] lq_va,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       lq_pre,
    input  wire [     `OJV_PPN_W-1:0] lq_ppn,
    input  wire [         VLEN/8-1:0] lq_bmask,
    input  wire [    `OJV_ELEM_W-1:0] lq_elem,
    input  wire [    `OJV_PREG_W-1:0] lq_reg,
    input  wire [                3:0] lq_rel,
    input  wire [ $clog2(VLEN/8)-1:0] lq_rot,
    input  wire                       lq_list,
    input  wire                       lq_ord,
    input  wire [     `OJV_PCS_W-1:0] lq_pieces,
    output wire                       abort_valid,
    output wire [     `OJV_TAG_W-1:0] abort_tag,

    // Page checks from ord
    input  wire                       chk_req_valid,
    output wire                       chk_req_ready,
    input  wire [$clog2(NUM_OPS)-1:0] chk_req_ent,
    input  wire                       chk_req_page,
    input  wire [     `OJV_VPN_W-1:0] chk_req_vpn,
    input  wire                       chk_req_store,
    output wire                       chk_rsp_valid,
    output wire [$clog2(NUM_OPS)-1:0] chk_rsp_ent,
    output wire                       chk_rsp_page,
    output wire [                1:0] chk_rsp_status,
    output wire [     `OJV_PPN_W-1:0] chk_rsp_ppn,

    // TLB
    output wire                  m_tlb_valid,
    output wire [`OJV_VPN_W-1:0] m_tlb_vpn,
    output wire                  m_tlb_store,
    input  wire                  s_tlb_valid,
    input  wire [           1:0] s_tlb_status,
    input  wire [`OJV_PPN_W-1:0] s_tlb_ppn,

    // Load lines to rtrk
    output wire                           ld_valid,
    input  wire                           ld_ready,
    output wire [         `OJV_TAG_W-1:0] ld_tag,
    output wire [PA_W-$clog2(VLEN/8)-1:0] ld_line,
    output wire [             VLEN/8-1:0] ld_bmask,
    output wire [        `OJV_ELEM_W-1:0] ld_elem,
    output wire [        `OJV_PREG_W-1:0] ld_reg,
    output wire [     $clog2(VLEN/8)-1:0] ld_rot,
    output wire                           ld_list,
    output wire                           ld_ord,
    output wire [         `OJV_PCS_W-1:0] ld_pieces,

    // Line ledger to wb
    output wire                    wbe_issue_valid,
    output wire [  `OJV_TAG_W-1:0] wbe_issue_tag,
    output wire                    wbe_end_valid,
    output wire [  `OJV_TAG_W-1:0] wbe_end_tag,
    output wire                    wbe_end_fof,
    output wire                    wbe_end_err,
    output wire [ `OJV_ELEM_W-1:0] wbe_end_elem,
    output wire [`OJV_CAUSE_W-1:0] wbe_end_cause,

    // Store lines to st
    output wire                           sl_valid,
    input  wire                           sl_ready,
    output wire                           sl_end,
    output wire [    $clog2(NUM_OPS)-1:0] sl_ent,
    output wire [PA_W-$clog2(VLEN/8)-1:0] sl_line,
    output wire [             VLEN/8-1:0] sl_bmask,
    output wire [                    3:0] sl_rel,
    output wire [     $clog2(VLEN/8)-1:0] sl_rot,
    output wire                           sl_list,
    output wire                           sl_ord,
    output wire [         `OJV_PCS_W-1:0] sl_pieces,

    output wire idle
);

  localparam VLENB = VLEN / 8;
  localparam ROT_W = $clog2(VLENB);
  localparam LINE_W = PA_W - ROT_W;
  localparam ENT_W = $clog2(NUM_OPS);
  localparam REL_W = 4;
  localparam LIDX_W = `OJV_PAGE_OFF_W - ROT_W;
  localparam LINE_FULL_W = `OJV_PPN_W + LIDX_W;

  // In-order line queue, check queue and miss table sizes
  localparam LINE_DEPTH = 8;
  localparam LQ_PTR_W = $clog2(LINE_DEPTH);
  localparam LQ_CNT_W = $clog2(LINE_DEPTH + 1);
  localparam CHK_DEPTH = 4;
  localparam CQ_PTR_W = $clog2(CHK_DEPTH);
  localparam CQ_CNT_W = $clog2(CHK_DEPTH + 1);
  localparam MISS_ENTRIES = 8;
  localparam MISS_W = $clog2(MISS_ENTRIES);

  // Line input register
  reg                        in_line_valid_reg;
  reg                        in_line_valid_next;
  reg     [             1:0] in_line_kind_reg;
  reg     [             1:0] in_line_kind_next;
  reg                        in_line_last_reg;
  reg                        in_line_last_next;
  reg     [       ENT_W-1:0] in_line_ent_reg;
  reg     [       ENT_W-1:0] in_line_ent_next;
  reg     [  `OJV_TAG_W-1:0] in_line_tag_reg;
  reg     [  `OJV_TAG_W-1:0] in_line_tag_next;
  reg                        in_line_fof_reg;
  reg                        in_line_fof_next;
  reg     [  `OJV_VPN_W-1:0] in_line_vpn_reg;
  reg     [  `OJV_VPN_W-1:0] in_line_vpn_next;
  reg     [      LIDX_W-1:0] in_line_lidx_reg;
  reg     [      LIDX_W-1:0] in_line_lidx_next;
  reg                        in_line_pre_reg;
  reg                        in_line_pre_next;
  reg     [  `OJV_PPN_W-1:0] in_line_ppn_reg;
  reg     [  `OJV_PPN_W-1:0] in_line_ppn_next;
  reg     [       VLENB-1:0] in_line_bmask_reg;
  reg     [       VLENB-1:0] in_line_bmask_next;
  reg     [ `OJV_ELEM_W-1:0] in_line_elem_reg;
  reg     [ `OJV_ELEM_W-1:0] in_line_elem_next;
  reg     [ `OJV_PREG_W-1:0] in_line_reg_reg;
  reg     [ `OJV_PREG_W-1:0] in_line_reg_next;
  reg     [       REL_W-1:0] in_line_rel_reg;
  reg     [       REL_W-1:0] in_line_rel_next;
  reg     [       ROT_W-1:0] in_line_rot_reg;
  reg     [       ROT_W-1:0] in_line_rot_next;
  reg                        in_line_list_reg;
  reg                        in_line_list_next;
  reg                        in_line_ord_reg;
  reg                        in_line_ord_next;
  reg     [  `OJV_PCS_W-1:0] in_line_pieces_reg;
  reg     [  `OJV_PCS_W-1:0] in_line_pieces_next;

  // Check input register
  reg                        in_chk_valid_reg;
  reg                        in_chk_valid_next;
  reg     [       ENT_W-1:0] in_chk_ent_reg;
  reg     [       ENT_W-1:0] in_chk_ent_next;
  reg                        in_chk_page_reg;
  reg                        in_chk_page_next;
  reg     [  `OJV_VPN_W-1:0] in_chk_vpn_reg;
  reg     [  `OJV_VPN_W-1:0] in_chk_vpn_next;
  reg                        in_chk_store_reg;
  reg                        in_chk_store_next;

  // Lookup arbitration: check has priority in the next contest when set
  reg                        turn_reg;
  reg                        turn_next;

  // Line queue: pointers and translation state
  reg     [    LQ_PTR_W-1:0] line_head_reg;
  reg     [    LQ_PTR_W-1:0] line_head_next;
  reg     [    LQ_PTR_W-1:0] line_tail_reg;
  reg     [    LQ_PTR_W-1:0] line_tail_next;
  reg     [    LQ_CNT_W-1:0] line_count_reg;
  reg     [    LQ_CNT_W-1:0] line_count_next;
  reg     [  LINE_DEPTH-1:0] line_live_reg;
  reg     [  LINE_DEPTH-1:0] line_live_next;
  reg     [  LINE_DEPTH-1:0] line_wait_reg;
  reg     [  LINE_DEPTH-1:0] line_wait_next;
  reg     [      MISS_W-1:0] line_idx_reg        [0:LINE_DEPTH-1];
  reg     [      MISS_W-1:0] line_idx_next       [0:LINE_DEPTH-1];
  reg     [             1:0] line_status_reg     [0:LINE_DEPTH-1];
  reg     [             1:0] line_status_next    [0:LINE_DEPTH-1];
  reg     [  `OJV_PPN_W-1:0] line_ppn_reg        [0:LINE_DEPTH-1];
  reg     [  `OJV_PPN_W-1:0] line_ppn_next       [0:LINE_DEPTH-1];

  // Line queue payload, written at the tail only
  reg     [             1:0] line_kind_mem       [0:LINE_DEPTH-1];
  reg                        line_last_mem       [0:LINE_DEPTH-1];
  reg     [       ENT_W-1:0] line_ent_mem        [0:LINE_DEPTH-1];
  reg     [  `OJV_TAG_W-1:0] line_tag_mem        [0:LINE_DEPTH-1];
  reg                        line_fof_mem        [0:LINE_DEPTH-1];
  reg     [      LIDX_W-1:0] line_lidx_mem       [0:LINE_DEPTH-1];
  reg     [       VLENB-1:0] line_bmask_mem      [0:LINE_DEPTH-1];
  reg     [ `OJV_ELEM_W-1:0] line_elem_mem       [0:LINE_DEPTH-1];
  reg     [ `OJV_PREG_W-1:0] line_reg_mem        [0:LINE_DEPTH-1];
  reg     [       REL_W-1:0] line_rel_mem        [0:LINE_DEPTH-1];
  reg     [       ROT_W-1:0] line_rot_mem        [0:LINE_DEPTH-1];
  reg                        line_list_mem       [0:LINE_DEPTH-1];
  reg                        line_ord_mem        [0:LINE_DEPTH-1];
  reg     [  `OJV_PCS_W-1:0] line_pieces_mem     [0:LINE_DEPTH-1];

  // Check queue
  reg     [    CQ_PTR_W-1:0] chk_head_reg;
  reg     [    CQ_PTR_W-1:0] chk_head_next;
  reg     [    CQ_PTR_W-1:0] chk_tail_reg;
  reg     [    CQ_PTR_W-1:0] chk_tail_next;
  reg     [    CQ_CNT_W-1:0] chk_count_reg;
  reg     [    CQ_CNT_W-1:0] chk_count_next;
  reg     [   CHK_DEPTH-1:0] chk_live_reg;
  reg     [   CHK_DEPTH-1:0] chk_live_next;
  reg     [   CHK_DEPTH-1:0] chk_wait_reg;
  reg     [   CHK_DEPTH-1:0] chk_wait_next;
  reg     [      MISS_W-1:0] chk_idx_reg         [ 0:CHK_DEPTH-1];
  reg     [      MISS_W-1:0] chk_idx_next        [ 0:CHK_DEPTH-1];
  reg     [             1:0] chk_status_reg      [ 0:CHK_DEPTH-1];
  reg     [             1:0] chk_status_next     [ 0:CHK_DEPTH-1];
  reg     [  `OJV_PPN_W-1:0] chk_ppn_reg         [ 0:CHK_DEPTH-1];
  reg     [  `OJV_PPN_W-1:0] chk_ppn_next        [ 0:CHK_DEPTH-1];
  reg     [       ENT_W-1:0] chk_ent_mem         [ 0:CHK_DEPTH-1];
  reg                        chk_page_mem        [ 0:CHK_DEPTH-1];

  // Pass fault state
  reg                        fault_valid_reg;
  reg                        fault_valid_next;
  reg     [  `OJV_TAG_W-1:0] fault_tag_reg;
  reg     [  `OJV_TAG_W-1:0] fault_tag_next;
  reg     [ `OJV_ELEM_W-1:0] fault_elem_reg;
  reg     [ `OJV_ELEM_W-1:0] fault_elem_next;
  reg     [`OJV_CAUSE_W-1:0] fault_cause_reg;
  reg     [`OJV_CAUSE_W-1:0] fault_cause_next;

  // Lookup stage
  wire                       line_is_load;
  wire                       line_needs;
  wire                       line_live;
  wire                       line_can;
  wire                       chk_live;
  wire                       chk_owns;
  wire                       chk_can;
  wire                       contest;
  wire                       line_go;
  wire                       chk_go;
  wire                       line_push;
  wire                       chk_push;
  wire                       lookup_valid;
  wire    [  `OJV_VPN_W-1:0] lookup_vpn;
  wire                       lookup_store;
  wire                       cache_hit;
  wire    [  `OJV_PPN_W-1:0] cache_ppn;
  wire                       miss_now;
  wire                       miss_wait;
  wire    [      MISS_W-1:0] miss_idx;
  wire                       miss_has_free;
  wire                       miss_busy;
  reg     [MISS_ENTRIES-1:0] waiters;
  reg                        look_wait;
  reg     [             1:0] look_status;
  reg     [  `OJV_PPN_W-1:0] look_ppn;
  reg                        line_push_wait;
  reg     [             1:0] line_push_status;
  reg     [  `OJV_PPN_W-1:0] line_push_ppn;

  // Resolution broadcast
  wire                       rsp_valid;
  wire    [      MISS_W-1:0] rsp_idx;
  wire    [             1:0] rsp_status;
  wire    [  `OJV_PPN_W-1:0] rsp_ppn;
  wire                       fill_valid;
  wire    [  `OJV_VPN_W-1:0] fill_vpn;
  wire    [  `OJV_PPN_W-1:0] fill_ppn;
  wire                       fill_store;

  // Release stage
  wire                       accept_line;
  wire                       accept_chk;
  wire                       head_valid;
  wire    [             1:0] head_kind;
  wire                       head_last;
  wire    [  `OJV_TAG_W-1:0] head_tag;
  wire                       head_is_load;
  wire                       head_killed;
  wire                       head_live;
  wire                       head_drop;
  wire                       head_ready;
  wire                       head_fault;
  wire    [`OJV_CAUSE_W-1:0] head_cause;
  wire    [ LINE_FULL_W-1:0] head_line_full;
  wire    [      LINE_W-1:0] head_line;
  reg                        line_pop;
  reg                        ld_offer;
  reg                        sl_offer;
  reg                        sl_empty;
  reg                        abort_pulse;
  reg                        end_pulse;
  reg                        end_err;
  reg     [ `OJV_ELEM_W-1:0] end_elem;
  reg     [`OJV_CAUSE_W-1:0] end_cause;
  wire                       chk_head_valid;
  wire                       chk_head_killed;
  wire                       chk_head_live;
  wire                       chk_pop;

  integer                    i;

  // Lookup arbitration
  // One item owns the comparators per cycle, alternating when both need them.
  // A line that needs no translation (end item or given page) moves on in the
  // same cycle as a check lookup. A lookup only starts with a free miss-table
  // entry, so a miss always finds one.
  assign line_is_load = (in_line_kind_reg == `OJV_ITEM_LOAD) ||
      (in_line_kind_reg == `OJV_ITEM_LOAD_END);
  assign line_needs = in_line_valid_reg && !in_line_pre_reg &&
      ((in_line_kind_reg == `OJV_ITEM_LOAD) || (in_line_kind_reg == `OJV_ITEM_STORE));
  assign line_live = !(kill_valid && line_is_load && kill_mask[in_line_tag_reg]);
  assign chk_live = !(kill_valid && kill_ent[in_chk_ent_reg]);
  assign chk_owns = in_chk_valid_reg && (!line_needs || turn_reg);

  assign line_can = in_line_valid_reg && (line_count_reg != LINE_DEPTH[LQ_CNT_W-1:0]) &&
      (!line_needs || miss_has_free);
  assign chk_can = in_chk_valid_reg && (chk_count_reg != CHK_DEPTH[CQ_CNT_W-1:0]) && miss_has_free;
  assign contest = in_chk_valid_reg && line_needs;
  assign line_go = line_can && !(line_needs && chk_owns);
  assign chk_go = chk_can && chk_owns;

  assign lookup_vpn = chk_owns ? in_chk_vpn_reg : in_line_vpn_reg;
  assign lookup_store = chk_owns ? in_chk_store_reg : (in_line_kind_reg == `OJV_ITEM_STORE);
  assign lookup_valid = (chk_go && chk_live) || (line_go && line_needs && line_live);

  assign line_push = line_go && line_live;
  assign chk_push = chk_go && chk_live;

  ojv_xlat_pcache #(
      .ENTRIES(PC_ENTRIES)
  ) u_pcache (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (fence_fire),
      .lookup_vpn  (lookup_vpn),
      .lookup_store(lookup_store),
      .lookup_hit  (cache_hit),
      .lookup_ppn  (cache_ppn),
      .fill_valid  (fill_valid),
      .fill_vpn    (fill_vpn),
      .fill_ppn    (fill_ppn),
      .fill_store  (fill_store)
  );

  ojv_xlat_miss #(
      .ENTRIES    (MISS_ENTRIES),
      .TLB_CREDITS(TLB_CREDITS)
  ) u_miss (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_valid),
      .lookup_vpn  (lookup_vpn),
      .lookup_store(lookup_store),
      .lookup_hit  (cache_hit),
      .lookup_now  (miss_now),
      .lookup_wait (miss_wait),
      .lookup_idx  (miss_idx),
      .has_free    (miss_has_free),
      .waiters     (waiters),
      .rsp_valid   (rsp_valid),
      .rsp_idx     (rsp_idx),
      .rsp_status  (rsp_status),
      .rsp_ppn     (rsp_ppn),
      .fill_valid  (fill_valid),
      .fill_vpn    (fill_vpn),
      .fill_ppn    (fill_ppn),
      .fill_store  (fill_store),
      .m_tlb_valid (m_tlb_valid),
      .m_tlb_vpn   (m_tlb_vpn),
      .m_tlb_store (m_tlb_store),
      .s_tlb_valid (s_tlb_valid),
      .s_tlb_status(s_tlb_status),
      .s_tlb_ppn   (s_tlb_ppn),
      .busy        (miss_busy)
  );

  // Lookup result
  always @* begin
    look_wait   = 1'b0;
    look_status = `OJV_TLB_OK;
    look_ppn    = cache_ppn;
    if (!cache_hit) begin
      if (miss_now) begin
        look_status = rsp_status;
        look_ppn    = rsp_ppn;
      end else begin
        look_wait = miss_wait;
      end
    end

    line_push_wait   = 1'b0;
    line_push_status = `OJV_TLB_OK;
    line_push_ppn    = in_line_ppn_reg;
    if (line_needs) begin
      line_push_wait   = look_wait;
      line_push_status = look_status;
      line_push_ppn    = look_ppn;
    end
  end

  // Miss-table entries with a live waiter
  always @* begin
    waiters = {MISS_ENTRIES{1'b0}};
    for (i = 0; i < LINE_DEPTH; i = i + 1) begin
      if (line_live_reg[i] && line_wait_reg[i]) begin
        waiters[line_idx_reg[i]] = 1'b1;
      end
    end
    for (i = 0; i < CHK_DEPTH; i = i + 1) begin
      if (chk_live_reg[i] && chk_wait_reg[i]) begin
        waiters[chk_idx_reg[i]] = 1'b1;
      end
    end
  end

  // Input registers
  assign lq_ready = rst_n && (!in_line_valid_reg || line_go);
  assign chk_req_ready = rst_n && (!in_chk_valid_reg || chk_go);
  assign accept_line = lq_valid && lq_ready && !(kill_valid && kill_mask[lq_tag] &&
                                                 ((lq_kind == `OJV_ITEM_LOAD) ||
                                                  (lq_kind == `OJV_ITEM_LOAD_END)));
  assign accept_chk = chk_req_valid && chk_req_ready && !(kill_valid && kill_ent[chk_req_ent]);

  always @* begin
    in_line_valid_next = in_line_valid_reg && line_live && !line_go;
    in_line_kind_next = in_line_kind_reg;
    in_line_last_next = in_line_last_reg;
    in_line_ent_next = in_line_ent_reg;
    in_line_tag_next = in_line_tag_reg;
    in_line_fof_next = in_line_fof_reg;
    in_line_vpn_next = in_line_vpn_reg;
    in_line_lidx_next = in_line_lidx_reg;
    in_line_pre_next = in_line_pre_reg;
    in_line_ppn_next = in_line_ppn_reg;
    in_line_bmask_next = in_line_bmask_reg;
    in_line_elem_next = in_line_elem_reg;
    in_line_reg_next = in_line_reg_reg;
    in_line_rel_next = in_line_rel_reg;
    in_line_rot_next = in_line_rot_reg;
    in_line_list_next = in_line_list_reg;
    in_line_ord_next = in_line_ord_reg;
    in_line_pieces_next = in_line_pieces_reg;
    if (accept_line) begin
      in_line_valid_next = 1'b1;
      in_line_kind_next = lq_kind;
      in_line_last_next = lq_last;
      in_line_ent_next = lq_ent;
      in_line_tag_next = lq_tag;
      in_line_fof_next = lq_fof;
      in_line_vpn_next = lq_va[`OJV_VA_W-1:`OJV_PAGE_OFF_W];
      in_line_lidx_next = lq_va[`OJV_PAGE_OFF_W-1:ROT_W];
      in_line_pre_next = lq_pre;
      in_line_ppn_next = lq_ppn;
      in_line_bmask_next = lq_bmask;
      in_line_elem_next = lq_elem;
      in_line_reg_next = lq_reg;
      in_line_rel_next = lq_rel;
      in_line_rot_next = lq_rot;
      in_line_list_next = lq_list;
      in_line_ord_next = lq_ord;
      in_line_pieces_next = lq_pieces;
    end

    in_chk_valid_next = in_chk_valid_reg && chk_live && !chk_go;
    in_chk_ent_next   = in_chk_ent_reg;
    in_chk_page_next  = in_chk_page_reg;
    in_chk_vpn_next   = in_chk_vpn_reg;
    in_chk_store_next = in_chk_store_reg;
    if (accept_chk) begin
      in_chk_valid_next = 1'b1;
      in_chk_ent_next   = chk_req_ent;
      in_chk_page_next  = chk_req_page;
      in_chk_vpn_next   = chk_req_vpn;
      in_chk_store_next = chk_req_store;
    end

    turn_next = turn_reg;
    if (contest && chk_go) begin
      turn_next = 1'b0;
    end else if (contest && line_go) begin
      turn_next = 1'b1;
    end
  end

  // Line queue head
  assign head_valid = (line_count_reg != {LQ_CNT_W{1'b0}});
  assign head_kind = line_kind_mem[line_head_reg];
  assign head_last = line_last_mem[line_head_reg];
  assign head_tag = line_tag_mem[line_head_reg];
  assign head_is_load = (head_kind == `OJV_ITEM_LOAD) || (head_kind == `OJV_ITEM_LOAD_END);
  assign head_killed = kill_valid && head_is_load && kill_mask[head_tag];
  assign head_live = head_valid && line_live_reg[line_head_reg] && !head_killed;
  assign head_drop = fault_valid_reg && head_is_load && (head_tag == fault_tag_reg);
  assign head_ready = !line_wait_reg[line_head_reg];
  assign head_fault = (line_status_reg[line_head_reg] != `OJV_TLB_OK);
  assign head_cause = (line_status_reg[line_head_reg] == `OJV_TLB_ACCESS_FAULT) ?
      `OJV_CAUSE_LOAD_ACCESS : `OJV_CAUSE_LOAD_PAGE;
  assign head_line_full = {line_ppn_reg[line_head_reg], line_lidx_mem[line_head_reg]};
  assign head_line = head_line_full[LINE_W-1:0];

  // Release
  // A faulting load line ends forwarding for its pass: later items of the
  // same tag are dropped until the pass's last item, which carries the error.
  always @* begin
    line_pop         = 1'b0;
    ld_offer         = 1'b0;
    sl_offer         = 1'b0;
    sl_empty         = 1'b0;
    abort_pulse      = 1'b0;
    end_pulse        = 1'b0;
    end_err          = 1'b0;
    end_elem         = fault_elem_reg;
    end_cause        = fault_cause_reg;
    fault_valid_next = fault_valid_reg && !(kill_valid && kill_mask[fault_tag_reg]);
    fault_tag_next   = fault_tag_reg;
    fault_elem_next  = fault_elem_reg;
    fault_cause_next = fault_cause_reg;

    if (head_valid && !head_live) begin
      line_pop = 1'b1;
    end else if (head_live && head_drop) begin
      line_pop = 1'b1;
      if (head_last) begin
        end_pulse        = 1'b1;
        end_err          = 1'b1;
        fault_valid_next = 1'b0;
      end
    end else if (head_live) begin
      case (head_kind)
        `OJV_ITEM_LOAD: begin
          if (head_ready && !head_fault) begin
            ld_offer  = 1'b1;
            line_pop  = ld_ready;
            end_pulse = ld_ready && head_last;
          end else if (head_ready) begin
            line_pop    = 1'b1;
            abort_pulse = 1'b1;
            end_elem    = line_elem_mem[line_head_reg];
            end_cause   = head_cause;
            if (head_last) begin
              end_pulse = 1'b1;
              end_err   = 1'b1;
            end else begin
              fault_valid_next = 1'b1;
              fault_tag_next   = head_tag;
              fault_elem_next  = line_elem_mem[line_head_reg];
              fault_cause_next = head_cause;
            end
          end
        end
        `OJV_ITEM_LOAD_END: begin
          line_pop  = 1'b1;
          end_pulse = 1'b1;
        end
        default: begin
          // A store line whose translation faulted is not sent; if it closes
          // the pass it still goes out as an end item.
          if (head_ready) begin
            sl_empty = (head_kind == `OJV_ITEM_STORE_END) || head_fault;
            if (head_fault && !head_last) begin
              line_pop = 1'b1;
            end else begin
              sl_offer = 1'b1;
              line_pop = sl_ready;
            end
          end
        end
      endcase
    end
  end

  // Line queue state
  always @* begin
    line_head_next  = line_head_reg;
    line_tail_next  = line_tail_reg;
    line_count_next = line_count_reg;
    line_live_next  = line_live_reg;
    line_wait_next  = line_wait_reg;
    for (i = 0; i < LINE_DEPTH; i = i + 1) begin
      line_idx_next[i]    = line_idx_reg[i];
      line_status_next[i] = line_status_reg[i];
      line_ppn_next[i]    = line_ppn_reg[i];

      // Kill of queued load items
      if (kill_valid && kill_mask[line_tag_mem[i]] &&
          ((line_kind_mem[i] == `OJV_ITEM_LOAD) || (line_kind_mem[i] == `OJV_ITEM_LOAD_END))) begin
        line_live_next[i] = 1'b0;
      end

      // Translation arrives for waiting items
      if (rsp_valid && line_wait_reg[i] && (line_idx_reg[i] == rsp_idx)) begin
        line_wait_next[i]   = 1'b0;
        line_status_next[i] = rsp_status;
        line_ppn_next[i]    = rsp_ppn;
      end
    end

    if (line_pop) begin
      line_live_next[line_head_reg] = 1'b0;
      line_head_next = line_head_reg + 1'b1;
    end

    if (line_push) begin
      line_live_next[line_tail_reg]   = 1'b1;
      line_wait_next[line_tail_reg]   = line_push_wait;
      line_idx_next[line_tail_reg]    = miss_idx;
      line_status_next[line_tail_reg] = line_push_status;
      line_ppn_next[line_tail_reg]    = line_push_ppn;
      line_tail_next                  = line_tail_reg + 1'b1;
    end

    if (line_push && !line_pop) begin
      line_count_next = line_count_reg + 1'b1;
    end else if (line_pop && !line_push) begin
      line_count_next = line_count_reg - 1'b1;
    end
  end

  // Check queue
  assign chk_head_valid = (chk_count_reg != {CQ_CNT_W{1'b0}});
  assign chk_head_killed = kill_valid && kill_ent[chk_ent_mem[chk_head_reg]];
  assign chk_head_live = chk_head_valid && chk_live_reg[chk_head_reg] && !chk_head_killed;
  assign chk_rsp_valid = chk_head_live && !chk_wait_reg[chk_head_reg];
  assign chk_pop = (chk_head_valid && !chk_head_live) || chk_rsp_valid;

  always @* begin
    chk_head_next  = chk_head_reg;
    chk_tail_next  = chk_tail_reg;
    chk_count_next = chk_count_reg;
    chk_live_next  = chk_live_reg;
    chk_wait_next  = chk_wait_reg;
    for (i = 0; i < CHK_DEPTH; i = i + 1) begin
      chk_idx_next[i]    = chk_idx_reg[i];
      chk_status_next[i] = chk_status_reg[i];
      chk_ppn_next[i]    = chk_ppn_reg[i];

      if (kill_valid && kill_ent[chk_ent_mem[i]]) begin
        chk_live_next[i] = 1'b0;
      end

      if (rsp_valid && chk_wait_reg[i] && (chk_idx_reg[i] == rsp_idx)) begin
        chk_wait_next[i]   = 1'b0;
        chk_status_next[i] = rsp_status;
        chk_ppn_next[i]    = rsp_ppn;
      end
    end

    if (chk_pop) begin
      chk_live_next[chk_head_reg] = 1'b0;
      chk_head_next = chk_head_reg + 1'b1;
    end

    if (chk_push) begin
      chk_live_next[chk_tail_reg]   = 1'b1;
      chk_wait_next[chk_tail_reg]   = look_wait;
      chk_idx_next[chk_tail_reg]    = miss_idx;
      chk_status_next[chk_tail_reg] = look_status;
      chk_ppn_next[chk_tail_reg]    = look_ppn;
      chk_tail_next                 = chk_tail_reg + 1'b1;
    end

    if (chk_push && !chk_pop) begin
      chk_count_next = chk_count_reg + 1'b1;
    end else if (chk_pop && !chk_push) begin
      chk_count_next = chk_count_reg - 1'b1;
    end
  end

  // Registers
  always @(posedge clk) begin
    if (!rst_n) begin
      in_line_valid_reg <= 1'b0;
      in_chk_valid_reg  <= 1'b0;
      turn_reg          <= 1'b0;
      line_head_reg     <= {LQ_PTR_W{1'b0}};
      line_tail_reg     <= {LQ_PTR_W{1'b0}};
      line_count_reg    <= {LQ_CNT_W{1'b0}};
      line_live_reg     <= {LINE_DEPTH{1'b0}};
      line_wait_reg     <= {LINE_DEPTH{1'b0}};
      chk_head_reg      <= {CQ_PTR_W{1'b0}};
      chk_tail_reg      <= {CQ_PTR_W{1'b0}};
      chk_count_reg     <= {CQ_CNT_W{1'b0}};
      chk_live_reg      <= {CHK_DEPTH{1'b0}};
      chk_wait_reg      <= {CHK_DEPTH{1'b0}};
      fault_valid_reg   <= 1'b0;
    end else begin
      in_line_valid_reg <= in_line_valid_next;
      in_chk_valid_reg  <= in_chk_valid_next;
      turn_reg          <= turn_next;
      line_head_reg     <= line_head_next;
      line_tail_reg     <= line_tail_next;
      line_count_reg    <= line_count_next;
      line_live_reg     <= line_live_next;
      line_wait_reg     <= line_wait_next;
      chk_head_reg      <= chk_head_next;
      chk_tail_reg      <= chk_tail_next;
      chk_count_reg     <= chk_count_next;
      chk_live_reg      <= chk_live_next;
      chk_wait_reg      <= chk_wait_next;
      fault_valid_reg   <= fault_valid_next;
    end
    in_line_kind_reg   <= in_line_kind_next;
    in_line_last_reg   <= in_line_last_next;
    in_line_ent_reg    <= in_line_ent_next;
    in_line_tag_reg    <= in_line_tag_next;
    in_line_fof_reg    <= in_line_fof_next;
    in_line_vpn_reg    <= in_line_vpn_next;
    in_line_lidx_reg   <= in_line_lidx_next;
    in_line_pre_reg    <= in_line_pre_next;
    in_line_ppn_reg    <= in_line_ppn_next;
    in_line_bmask_reg  <= in_line_bmask_next;
    in_line_elem_reg   <= in_line_elem_next;
    in_line_reg_reg    <= in_line_reg_next;
    in_line_rel_reg    <= in_line_rel_next;
    in_line_rot_reg    <= in_line_rot_next;
    in_line_list_reg   <= in_line_list_next;
    in_line_ord_reg    <= in_line_ord_next;
    in_line_pieces_reg <= in_line_pieces_next;
    in_chk_ent_reg     <= in_chk_ent_next;
    in_chk_page_reg    <= in_chk_page_next;
    in_chk_vpn_reg     <= in_chk_vpn_next;
    in_chk_store_reg   <= in_chk_store_next;
    fault_tag_reg      <= fault_tag_next;
    fault_elem_reg     <= fault_elem_next;
    fault_cause_reg    <= fault_cause_next;
    for (i = 0; i < LINE_DEPTH; i = i + 1) begin
      line_idx_reg[i]    <= line_idx_next[i];
      line_status_reg[i] <= line_status_next[i];
      line_ppn_reg[i]    <= line_ppn_next[i];
    end
    for (i = 0; i < CHK_DEPTH; i = i + 1) begin
      chk_idx_reg[i]    <= chk_idx_next[i];
      chk_status_reg[i] <= chk_status_next[i];
      chk_ppn_reg[i]    <= chk_ppn_next[i];
    end
  end

  // Queue payload storage, not reset
  always @(posedge clk) begin
    if (line_push) begin
      line_kind_mem[line_tail_reg] <= in_line_kind_reg;
      line_last_mem[line_tail_reg] <= in_line_last_reg;
      line_ent_mem[line_tail_reg] <= in_line_ent_reg;
      line_tag_mem[line_tail_reg] <= in_line_tag_reg;
      line_fof_mem[line_tail_reg] <= in_line_fof_reg;
      line_lidx_mem[line_tail_reg] <= in_line_lidx_reg;
      line_bmask_mem[line_tail_reg] <= in_line_bmask_reg;
      line_elem_mem[line_tail_reg] <= in_line_elem_reg;
      line_reg_mem[line_tail_reg] <= in_line_reg_reg;
      line_rel_mem[line_tail_reg] <= in_line_rel_reg;
      line_rot_mem[line_tail_reg] <= in_line_rot_reg;
      line_list_mem[line_tail_reg] <= in_line_list_reg;
      line_ord_mem[line_tail_reg] <= in_line_ord_reg;
      line_pieces_mem[line_tail_reg] <= in_line_pieces_reg;
    end
    if (chk_push) begin
      chk_ent_mem[chk_tail_reg]  <= in_chk_ent_reg;
      chk_page_mem[chk_tail_reg] <= in_chk_page_reg;
    end
  end

  // Outputs
  assign ld_valid = ld_offer;
  assign ld_tag = head_tag;
  assign ld_line = head_line;
  assign ld_bmask = line_bmask_mem[line_head_reg];
  assign ld_elem = line_elem_mem[line_head_reg];
  assign ld_reg = line_reg_mem[line_head_reg];
  assign ld_rot = line_rot_mem[line_head_reg];
  assign ld_list = line_list_mem[line_head_reg];
  assign ld_ord = line_ord_mem[line_head_reg];
  assign ld_pieces = line_pieces_mem[line_head_reg];

  assign wbe_issue_valid = ld_offer && ld_ready;
  assign wbe_issue_tag = head_tag;
  assign wbe_end_valid = end_pulse;
  assign wbe_end_tag = head_tag;
  assign wbe_end_fof = line_fof_mem[line_head_reg];
  assign wbe_end_err = end_err;
  assign wbe_end_elem = end_err ? end_elem : {`OJV_ELEM_W{1'b0}};
  assign wbe_end_cause = end_err ? end_cause : {`OJV_CAUSE_W{1'b0}};

  assign abort_valid = abort_pulse;
  assign abort_tag = head_tag;

  assign sl_valid = sl_offer;
  assign sl_end = head_last;
  assign sl_ent = line_ent_mem[line_head_reg];
  assign sl_line = head_line;
  assign sl_bmask = sl_empty ? {VLENB{1'b0}} : line_bmask_mem[line_head_reg];
  assign sl_rel = line_rel_mem[line_head_reg];
  assign sl_rot = line_rot_mem[line_head_reg];
  assign sl_list = line_list_mem[line_head_reg];
  assign sl_ord = line_ord_mem[line_head_reg];
  assign sl_pieces = line_pieces_mem[line_head_reg];

  assign chk_rsp_ent = chk_ent_mem[chk_head_reg];
  assign chk_rsp_page = chk_page_mem[chk_head_reg];
  assign chk_rsp_status = chk_status_reg[chk_head_reg];
  assign chk_rsp_ppn = chk_ppn_reg[chk_head_reg];

  assign idle = !in_line_valid_reg && !in_chk_valid_reg && !head_valid && !chk_head_valid &&
      !miss_busy && !fault_valid_reg;

endmodule
