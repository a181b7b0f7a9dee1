// Translation unit: page cache lookup, TLB misses and in-order release
//
// Line items from the AGU and page checks from ord each land in an input
// register, and one of them per cycle is looked up in the page cache and the
// miss table. Line items then wait in an in-order queue, and checks in their
// own queue, until their translation is known, so several misses can be out
// while the head waits. Both queues keep that state in ojv_xlat_pend. We
// release lines in arrival order to rtrk and st. The first translation fault
// of a load pass or of a list store's check pass drops the pass's later lines
// and aborts the AGU pass. Check passes write their pages to the page list,
// and the perform pass of a list store reads them back instead of translating.
`include "ojv_defs.vh"

module ojv_xlat #(
    parameter VLEN        = 512,
    parameter NUM_OPS     = 8,
    parameter PC_ENTRIES  = 8,
    parameter TLB_CREDITS = 4,
    parameter PA_W        = 48,
    parameter PG_DEPTH    = 1024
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
    input  wire [                1:0] lq_status,
    input  wire [         VLEN/8-1:0] lq_bmask,
    input  wire [    `OJV_ELEM_W-1:0] lq_elem,
    input  wire [    `OJV_PREG_W-1:0] lq_reg,
    input  wire [                3:0] lq_rel,
    input  wire [ $clog2(VLEN/8)-1:0] lq_rot,
    input  wire [                1:0] lq_eew,
    input  wire                       lq_list,
    input  wire                       lq_ord,
    input  wire [     `OJV_PCS_W-1:0] lq_pieces,
    input  wire                       lq_check,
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

    // Page list of list stores
    output wire [ $clog2(PG_DEPTH):0] pg_free,
    input  wire                       pg_alloc_valid,
    input  wire [$clog2(NUM_OPS)-1:0] pg_alloc_ent,
    input  wire [ $clog2(PG_DEPTH):0] pg_alloc_count,
    output wire                       pchk_valid,
    output wire [$clog2(NUM_OPS)-1:0] pchk_ent,
    output wire                       pchk_fault,
    output wire [    `OJV_ELEM_W-1:0] pchk_elem,
    output wire [   `OJV_CAUSE_W-1:0] pchk_cause,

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
    output wire [                    1:0] ld_eew,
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
  localparam PG_ADDR_W = $clog2(PG_DEPTH);

  // In-order line queue, check queue and miss table sizes
  localparam LINE_DEPTH = 8;
  localparam LQ_PTR_W = $clog2(LINE_DEPTH);
  localparam CHK_DEPTH = 4;
  localparam CQ_PTR_W = $clog2(CHK_DEPTH);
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
  reg     [             1:0] in_line_status_reg;
  reg     [             1:0] in_line_status_next;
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
  reg     [             1:0] in_line_eew_reg;
  reg     [             1:0] in_line_eew_next;
  reg                        in_line_list_reg;
  reg                        in_line_list_next;
  reg                        in_line_ord_reg;
  reg                        in_line_ord_next;
  reg     [  `OJV_PCS_W-1:0] in_line_pieces_reg;
  reg     [  `OJV_PCS_W-1:0] in_line_pieces_next;
  reg                        in_line_check_reg;
  reg                        in_line_check_next;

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
  wire    [    LQ_PTR_W-1:0] line_head;
  wire    [    LQ_PTR_W-1:0] line_tail;
  wire                       line_full;
  wire                       line_head_wait;
  wire    [             1:0] line_head_status;
  wire    [  `OJV_PPN_W-1:0] line_head_ppn;
  wire    [MISS_ENTRIES-1:0] line_waiters;
  reg     [  LINE_DEPTH-1:0] line_kill;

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
  reg     [             1:0] line_eew_mem        [0:LINE_DEPTH-1];
  reg                        line_list_mem       [0:LINE_DEPTH-1];
  reg                        line_ord_mem        [0:LINE_DEPTH-1];
  reg     [  `OJV_PCS_W-1:0] line_pieces_mem     [0:LINE_DEPTH-1];
  reg                        line_check_mem      [0:LINE_DEPTH-1];
  reg     [  `OJV_VPN_W-1:0] line_vpn_mem        [0:LINE_DEPTH-1];

  // Check queue
  wire    [    CQ_PTR_W-1:0] chk_head;
  wire    [    CQ_PTR_W-1:0] chk_tail;
  wire                       chk_full;
  wire                       chk_head_wait;
  wire    [             1:0] chk_head_status;
  wire    [  `OJV_PPN_W-1:0] chk_head_ppn;
  wire    [MISS_ENTRIES-1:0] chk_waiters;
  reg     [   CHK_DEPTH-1:0] chk_kill;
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

  // Page list reader, at line acceptance
  wire                       perf_item;
  wire                       perf_close;
  wire    [   PG_ADDR_W-1:0] perf_base;
  reg                        perf_open_reg;
  reg                        perf_open_next;
  reg     [   PG_ADDR_W-1:0] perf_ptr_reg;
  reg     [   PG_ADDR_W-1:0] perf_ptr_next;
  reg     [  `OJV_VPN_W-1:0] perf_vpn_reg;
  reg     [  `OJV_VPN_W-1:0] perf_vpn_next;
  reg                        perf_fresh_reg;
  wire                       pg_rd_en;
  wire    [  `OJV_PPN_W-1:0] pg_rd_data;

  // Page list writer, at check-pass release
  wire    [   PG_ADDR_W-1:0] cp_base;
  reg                        cp_open_reg;
  reg                        cp_open_next;
  reg     [       ENT_W-1:0] cp_ent_reg;
  reg     [       ENT_W-1:0] cp_ent_next;
  reg     [   PG_ADDR_W-1:0] cp_ptr_reg;
  reg     [   PG_ADDR_W-1:0] cp_ptr_next;
  reg     [  `OJV_VPN_W-1:0] cp_vpn_reg;
  reg     [  `OJV_VPN_W-1:0] cp_vpn_next;
  reg                        pg_wr_en;
  reg                        pchk_pulse;
  reg                        pchk_err;
  reg                        pg_release;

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
  wire    [MISS_ENTRIES-1:0] waiters;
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
  wire                       head_check;
  wire    [  `OJV_VPN_W-1:0] head_vpn;
  wire    [`OJV_CAUSE_W-1:0] head_store_cause;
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
  assign line_live = !(kill_valid && (line_is_load ? kill_mask[in_line_tag_reg] :
                                      (in_line_check_reg && kill_ent[in_line_ent_reg])));
  assign chk_live = !(kill_valid && kill_ent[in_chk_ent_reg]);
  assign chk_owns = in_chk_valid_reg && (!line_needs || turn_reg);

  assign line_can = in_line_valid_reg && !line_full && (!line_needs || miss_has_free);
  assign chk_can = in_chk_valid_reg && !chk_full && miss_has_free;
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

    // A load line on a checked page keeps the check's answer, fault included
    line_push_wait   = 1'b0;
    line_push_status = `OJV_TLB_OK;
    line_push_ppn    = perf_fresh_reg ? pg_rd_data : in_line_ppn_reg;
    if (in_line_pre_reg && (in_line_kind_reg == `OJV_ITEM_LOAD)) begin
      line_push_status = in_line_status_reg;
    end
    if (line_needs) begin
      line_push_wait   = look_wait;
      line_push_status = look_status;
      line_push_ppn    = look_ppn;
    end
  end

  // Queued items removed by a kill, and miss-table entries with a live waiter
  always @* begin
    for (i = 0; i < LINE_DEPTH; i = i + 1) begin
      line_kill[i] = kill_valid &&
          (((line_kind_mem[i] == `OJV_ITEM_LOAD) || (line_kind_mem[i] == `OJV_ITEM_LOAD_END)) ?
           kill_mask[line_tag_mem[i]] : (line_check_mem[i] && kill_ent[line_ent_mem[i]]));
    end
    for (i = 0; i < CHK_DEPTH; i = i + 1) begin
      chk_kill[i] = kill_valid && kill_ent[chk_ent_mem[i]];
    end
  end

  assign waiters = line_waiters | chk_waiters;

  // Input registers
  assign lq_ready = rst_n && (!in_line_valid_reg || line_go);
  assign chk_req_ready = rst_n && (!in_chk_valid_reg || chk_go);
  assign accept_line = lq_valid && lq_ready &&
      !(kill_valid && (((lq_kind == `OJV_ITEM_LOAD) || (lq_kind == `OJV_ITEM_LOAD_END)) ?
                       kill_mask[lq_tag] : (lq_check && kill_ent[lq_ent])));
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
    in_line_ppn_next = perf_fresh_reg ? pg_rd_data : in_line_ppn_reg;
    in_line_status_next = in_line_status_reg;
    in_line_bmask_next = in_line_bmask_reg;
    in_line_elem_next = in_line_elem_reg;
    in_line_reg_next = in_line_reg_reg;
    in_line_rel_next = in_line_rel_reg;
    in_line_rot_next = in_line_rot_reg;
    in_line_eew_next = in_line_eew_reg;
    in_line_list_next = in_line_list_reg;
    in_line_ord_next = in_line_ord_reg;
    in_line_pieces_next = in_line_pieces_reg;
    in_line_check_next = in_line_check_reg;
    if (accept_line) begin
      in_line_valid_next = 1'b1;
      in_line_kind_next = lq_kind;
      in_line_last_next = lq_last;
      in_line_ent_next = lq_ent;
      in_line_tag_next = lq_tag;
      in_line_fof_next = lq_fof;
      in_line_vpn_next = lq_va[`OJV_VA_W-1:`OJV_PAGE_OFF_W];
      in_line_lidx_next = lq_va[`OJV_PAGE_OFF_W-1:ROT_W];
      in_line_pre_next = (lq_pre && !lq_check) || perf_item;
      in_line_ppn_next = lq_ppn;
      in_line_status_next = lq_status;
      in_line_bmask_next = lq_bmask;
      in_line_elem_next = lq_elem;
      in_line_reg_next = lq_reg;
      in_line_rel_next = lq_rel;
      in_line_rot_next = lq_rot;
      in_line_eew_next = lq_eew;
      in_line_list_next = lq_list;
      in_line_ord_next = lq_ord;
      in_line_pieces_next = lq_pieces;
      in_line_check_next = lq_check;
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

  // Perform-pass lines of a list store take their page from the page list,
  // one entry further on every change of virtual page, exactly as the check
  // pass wrote them. The RAM is read at acceptance and its data lands in the
  // input register in the next cycle.
  assign perf_item = (lq_kind == `OJV_ITEM_STORE) && lq_list && !lq_check;
  assign perf_close = accept_line && lq_last && !lq_check &&
      ((lq_kind == `OJV_ITEM_STORE) || (lq_kind == `OJV_ITEM_STORE_END));
  assign pg_rd_en = accept_line && perf_item;

  always @* begin
    perf_open_next = perf_open_reg;
    perf_ptr_next  = perf_ptr_reg;
    perf_vpn_next  = perf_vpn_reg;
    if (pg_rd_en) begin
      if (!perf_open_reg) begin
        perf_ptr_next = perf_base;
      end else if (lq_va[`OJV_VA_W-1:`OJV_PAGE_OFF_W] != perf_vpn_reg) begin
        perf_ptr_next = perf_ptr_reg + 1'b1;
      end
      perf_vpn_next  = lq_va[`OJV_VA_W-1:`OJV_PAGE_OFF_W];
      perf_open_next = 1'b1;
    end
    if (perf_close) begin
      perf_open_next = 1'b0;
    end
  end

  // Line queue
  ojv_xlat_pend #(
      .DEPTH       (LINE_DEPTH),
      .MISS_ENTRIES(MISS_ENTRIES)
  ) u_line_pend (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (line_push),
      .push_wait  (line_push_wait),
      .push_idx   (miss_idx),
      .push_status(line_push_status),
      .push_ppn   (line_push_ppn),
      .pop        (line_pop),
      .kill_items (line_kill),
      .rsp_valid  (rsp_valid),
      .rsp_idx    (rsp_idx),
      .rsp_status (rsp_status),
      .rsp_ppn    (rsp_ppn),
      .head       (line_head),
      .tail       (line_tail),
      .full       (line_full),
      .head_valid (head_valid),
      .head_live  (head_live),
      .head_wait  (line_head_wait),
      .head_status(line_head_status),
      .head_ppn   (line_head_ppn),
      .waiters    (line_waiters)
  );

  assign head_kind = line_kind_mem[line_head];
  assign head_last = line_last_mem[line_head];
  assign head_tag = line_tag_mem[line_head];
  assign head_is_load = (head_kind == `OJV_ITEM_LOAD) || (head_kind == `OJV_ITEM_LOAD_END);
  assign head_check = line_check_mem[line_head];
  assign head_vpn = line_vpn_mem[line_head];
  assign head_drop = fault_valid_reg && (head_is_load || head_check) && (head_tag == fault_tag_reg);
  assign head_ready = !line_head_wait;
  assign head_fault = (line_head_status != `OJV_TLB_OK);
  assign head_cause = (line_head_status == `OJV_TLB_ACCESS_FAULT) ?
      `OJV_CAUSE_LOAD_ACCESS : `OJV_CAUSE_LOAD_PAGE;
  assign head_store_cause = (line_head_status == `OJV_TLB_ACCESS_FAULT) ?
      `OJV_CAUSE_STORE_ACCESS : `OJV_CAUSE_STORE_PAGE;
  assign head_line_full = {line_head_ppn, line_lidx_mem[line_head]};
  assign head_line = head_line_full[LINE_W-1:0];

  // Release
  // A faulting load line or check-pass line ends forwarding for its pass:
  // later items of the same tag are dropped until the pass's last item, which
  // carries the error. Check-pass items never reach st.
  always @* begin
    line_pop         = 1'b0;
    pg_wr_en         = 1'b0;
    pchk_pulse       = 1'b0;
    pchk_err         = 1'b0;
    pg_release       = 1'b0;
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
        end_pulse        = !head_check;
        pchk_pulse       = head_check;
        end_err          = !head_check;
        pchk_err         = head_check;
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
            end_elem    = line_elem_mem[line_head];
            end_cause   = head_cause;
            if (head_last) begin
              end_pulse = 1'b1;
              end_err   = 1'b1;
            end else begin
              fault_valid_next = 1'b1;
              fault_tag_next   = head_tag;
              fault_elem_next  = line_elem_mem[line_head];
              fault_cause_next = head_cause;
            end
          end
        end
        `OJV_ITEM_LOAD_END: begin
          line_pop  = 1'b1;
          end_pulse = 1'b1;
        end
        default: begin
          if (head_check && head_ready) begin
            line_pop = 1'b1;
            if (head_fault) begin
              abort_pulse = 1'b1;
              end_elem    = line_elem_mem[line_head];
              end_cause   = head_store_cause;
              if (head_last) begin
                pchk_pulse = 1'b1;
                pchk_err   = 1'b1;
              end else begin
                fault_valid_next = 1'b1;
                fault_tag_next   = head_tag;
                fault_elem_next  = line_elem_mem[line_head];
                fault_cause_next = head_store_cause;
              end
            end else begin
              pg_wr_en   = (head_kind == `OJV_ITEM_STORE) &&
                  (!cp_open_reg || (head_vpn != cp_vpn_reg));
              pchk_pulse = head_last;
            end
          end else if (head_ready) begin
            // A store line whose translation faulted is not sent; if it
            // closes the pass it still goes out as an end item.
            sl_empty = (head_kind == `OJV_ITEM_STORE_END) || head_fault;
            if (head_fault && !head_last) begin
              line_pop = 1'b1;
            end else begin
              sl_offer   = 1'b1;
              line_pop   = sl_ready;
              pg_release = sl_ready && head_last;
            end
          end
        end
      endcase
    end
  end

  // Page list writer: the first page of a check pass goes to the store's base
  // entry, and every later change of virtual page to the next entry
  always @* begin
    cp_open_next = cp_open_reg;
    cp_ent_next  = cp_ent_reg;
    cp_ptr_next  = cp_ptr_reg;
    cp_vpn_next  = cp_vpn_reg;
    if (kill_valid && kill_ent[cp_ent_reg]) begin
      cp_open_next = 1'b0;
    end
    if (pg_wr_en) begin
      cp_open_next = 1'b1;
      cp_ent_next  = line_ent_mem[line_head];
      cp_ptr_next  = cp_open_reg ? (cp_ptr_reg + 1'b1) : cp_base;
      cp_vpn_next  = head_vpn;
    end
    if (pchk_pulse) begin
      cp_open_next = 1'b0;
    end
  end

  ojv_xlat_plist #(
      .NUM_OPS(NUM_OPS),
      .DEPTH  (PG_DEPTH)
  ) u_plist (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (pg_alloc_valid),
      .alloc_ent    (pg_alloc_ent),
      .alloc_count  (pg_alloc_count),
      .free_count   (pg_free),
      .release_valid(pg_release),
      .release_ent  (line_ent_mem[line_head]),
      .kill_valid   (kill_valid),
      .kill_ent     (kill_ent),
      .wr_base_ent  (line_ent_mem[line_head]),
      .wr_base      (cp_base),
      .rd_base_ent  (lq_ent),
      .rd_base      (perf_base),
      .wr_en        (pg_wr_en),
      .wr_addr      (cp_ptr_next),
      .wr_data      (line_head_ppn),
      .rd_en        (pg_rd_en),
      .rd_addr      (perf_ptr_next),
      .rd_data      (pg_rd_data)
  );

  // Check queue
  ojv_xlat_pend #(
      .DEPTH       (CHK_DEPTH),
      .MISS_ENTRIES(MISS_ENTRIES)
  ) u_chk_pend (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (chk_push),
      .push_wait  (look_wait),
      .push_idx   (miss_idx),
      .push_status(look_status),
      .push_ppn   (look_ppn),
      .pop        (chk_pop),
      .kill_items (chk_kill),
      .rsp_valid  (rsp_valid),
      .rsp_idx    (rsp_idx),
      .rsp_status (rsp_status),
      .rsp_ppn    (rsp_ppn),
      .head       (chk_head),
      .tail       (chk_tail),
      .full       (chk_full),
      .head_valid (chk_head_valid),
      .head_live  (chk_head_live),
      .head_wait  (chk_head_wait),
      .head_status(chk_head_status),
      .head_ppn   (chk_head_ppn),
      .waiters    (chk_waiters)
  );

  assign chk_rsp_valid = chk_head_live && !chk_head_wait;
  assign chk_pop = (chk_head_valid && !chk_head_live) || chk_rsp_valid;

  // Registers
  always @(posedge clk) begin
    if (!rst_n) begin
      in_line_valid_reg <= 1'b0;
      in_chk_valid_reg  <= 1'b0;
      turn_reg          <= 1'b0;
      fault_valid_reg   <= 1'b0;
      perf_open_reg     <= 1'b0;
      perf_fresh_reg    <= 1'b0;
      cp_open_reg       <= 1'b0;
    end else begin
      in_line_valid_reg <= in_line_valid_next;
      in_chk_valid_reg  <= in_chk_valid_next;
      turn_reg          <= turn_next;
      fault_valid_reg   <= fault_valid_next;
      perf_open_reg     <= perf_open_next;
      perf_fresh_reg    <= pg_rd_en;
      cp_open_reg       <= cp_open_next;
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
    in_line_status_reg <= in_line_status_next;
    in_line_bmask_reg  <= in_line_bmask_next;
    in_line_elem_reg   <= in_line_elem_next;
    in_line_reg_reg    <= in_line_reg_next;
    in_line_rel_reg    <= in_line_rel_next;
    in_line_rot_reg    <= in_line_rot_next;
    in_line_eew_reg    <= in_line_eew_next;
    in_line_list_reg   <= in_line_list_next;
    in_line_ord_reg    <= in_line_ord_next;
    in_line_pieces_reg <= in_line_pieces_next;
    in_line_check_reg  <= in_line_check_next;
    in_chk_ent_reg     <= in_chk_ent_next;
    in_chk_page_reg    <= in_chk_page_next;
    in_chk_vpn_reg     <= in_chk_vpn_next;
    in_chk_store_reg   <= in_chk_store_next;
    fault_tag_reg      <= fault_tag_next;
    fault_elem_reg     <= fault_elem_next;
    fault_cause_reg    <= fault_cause_next;
    perf_ptr_reg       <= perf_ptr_next;
    perf_vpn_reg       <= perf_vpn_next;
    cp_ent_reg         <= cp_ent_next;
    cp_ptr_reg         <= cp_ptr_next;
    cp_vpn_reg         <= cp_vpn_next;
  end

  // Queue payload storage, not reset
  always @(posedge clk) begin
    if (line_push) begin
      line_kind_mem[line_tail] <= in_line_kind_reg;
      line_last_mem[line_tail] <= in_line_last_reg;
      line_ent_mem[line_tail] <= in_line_ent_reg;
      line_tag_mem[line_tail] <= in_line_tag_reg;
      line_fof_mem[line_tail] <= in_line_fof_reg;
      line_lidx_mem[line_tail] <= in_line_lidx_reg;
      line_bmask_mem[line_tail] <= in_line_bmask_reg;
      line_elem_mem[line_tail] <= in_line_elem_reg;
      line_reg_mem[line_tail] <= in_line_reg_reg;
      line_rel_mem[line_tail] <= in_line_rel_reg;
      line_rot_mem[line_tail] <= in_line_rot_reg;
      line_eew_mem[line_tail] <= in_line_eew_reg;
      line_list_mem[line_tail] <= in_line_list_reg;
      line_ord_mem[line_tail] <= in_line_ord_reg;
      line_pieces_mem[line_tail] <= in_line_pieces_reg;
      line_check_mem[line_tail] <= in_line_check_reg;
      line_vpn_mem[line_tail] <= in_line_vpn_reg;
    end
    if (chk_push) begin
      chk_ent_mem[chk_tail]  <= in_chk_ent_reg;
      chk_page_mem[chk_tail] <= in_chk_page_reg;
    end
  end

  // Outputs
  assign ld_valid = ld_offer;
  assign ld_tag = head_tag;
  assign ld_line = head_line;
  assign ld_bmask = line_bmask_mem[line_head];
  assign ld_elem = line_elem_mem[line_head];
  assign ld_reg = line_reg_mem[line_head];
  assign ld_rot = line_rot_mem[line_head];
  assign ld_eew = line_eew_mem[line_head];
  assign ld_list = line_list_mem[line_head];
  assign ld_ord = line_ord_mem[line_head];
  assign ld_pieces = line_pieces_mem[line_head];

  assign wbe_issue_valid = ld_offer && ld_ready;
  assign wbe_issue_tag = head_tag;
  assign wbe_end_valid = end_pulse;
  assign wbe_end_tag = head_tag;
  assign wbe_end_fof = line_fof_mem[line_head];
  assign wbe_end_err = end_err;
  assign wbe_end_elem = end_err ? end_elem : {`OJV_ELEM_W{1'b0}};
  assign wbe_end_cause = end_err ? end_cause : {`OJV_CAUSE_W{1'b0}};

  assign abort_valid = abort_pulse;
  assign abort_tag = head_tag;

  assign sl_valid = sl_offer;
  assign sl_end = head_last;
  assign sl_ent = line_ent_mem[line_head];
  assign sl_line = head_line;
  assign sl_bmask = sl_empty ? {VLENB{1'b0}} : line_bmask_mem[line_head];
  assign sl_rel = line_rel_mem[line_head];
  assign sl_rot = line_rot_mem[line_head];
  assign sl_list = line_list_mem[line_head];
  assign sl_ord = line_ord_mem[line_head];
  assign sl_pieces = line_pieces_mem[line_head];

  assign pchk_valid = pchk_pulse;
  assign pchk_ent = line_ent_mem[line_head];
  assign pchk_fault = pchk_err;
  assign pchk_elem = pchk_err ? end_elem : {`OJV_ELEM_W{1'b0}};
  assign pchk_cause = pchk_err ? end_cause : {`OJV_CAUSE_W{1'b0}};

  assign chk_rsp_ent = chk_ent_mem[chk_head];
  assign chk_rsp_page = chk_page_mem[chk_head];
  assign chk_rsp_status = chk_head_status;
  assign chk_rsp_ppn = chk_head_ppn;

  assign idle = !in_line_valid_reg && !in_chk_valid_reg && !head_valid && !chk_head_valid &&
      !miss_busy && !fault_valid_reg;

endmodule
