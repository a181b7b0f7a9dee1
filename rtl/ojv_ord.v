`include "ojv_defs.vh"

// Op table: ops from the dispatch queue until their work ends
//
// We keep each op in an entry with its record, its page range and its pass
// state, and order entries with an age matrix written at allocation. Stores
// check their pages through xlat, complete here once capture is done, and
// perform after commit, one at a time in age order. A list store reserves
// page-list entries at admission and gets a check pass once captured. A load
// that meets an older store checks its own pages, is held while an older
// store overlaps it physically, and then reads with the pages its check
// returned. The next pass is named one op ahead from registers.
module ojv_ord #(
    parameter NUM_OPS   = 8,
    parameter NUM_SLOTS = 32,
    parameter NUM_IMGS  = 16,
    parameter PG_DEPTH  = 1024
) (
    input wire clk,
    input wire rst_n,

    // Ops from disp
    input  wire                 op_valid,
    output wire                 op_ready,
    input  wire [`OJV_OP_W-1:0] op_rec,

    // Commit and kill
    input  wire                     commit_valid,
    input  wire [   `OJV_TAG_W-1:0] commit_tag,
    input  wire                     kill_valid,
    input  wire [`OJV_NUM_TAGS-1:0] kill_mask,
    output wire [      NUM_OPS-1:0] kill_ent,

    // Next pass for the AGU
    output wire                       nxt_valid,
    input  wire                       nxt_take,
    output wire [$clog2(NUM_OPS)-1:0] nxt_ent,
    output wire [                1:0] nxt_pass,
    output wire [      `OJV_OP_W-1:0] nxt_rec,
    output wire [     `OJV_PPN_W-1:0] nxt_ppn0,
    output wire [     `OJV_PPN_W-1:0] nxt_ppn1,
    output wire                       nxt_pre0,
    output wire                       nxt_pre1,
    output wire [                1:0] nxt_status0,
    output wire [                1:0] nxt_status1,
    output wire [    `OJV_ELEM_W-1:0] nxt_limit,
    input  wire                       pass_done_valid,
    input  wire [$clog2(NUM_OPS)-1:0] pass_done_ent,

    // Page checks
    output wire                       chk_req_valid,
    input  wire                       chk_req_ready,
    output wire [$clog2(NUM_OPS)-1:0] chk_req_ent,
    output wire                       chk_req_page,
    output wire [     `OJV_VPN_W-1:0] chk_req_vpn,
    output wire                       chk_req_store,
    input  wire                       chk_rsp_valid,
    input  wire [$clog2(NUM_OPS)-1:0] chk_rsp_ent,
    input  wire                       chk_rsp_page,
    input  wire [                1:0] chk_rsp_status,
    input  wire [     `OJV_PPN_W-1:0] chk_rsp_ppn,

    // Store slots, capture and store end
    input  wire [$clog2(NUM_SLOTS):0] st_free_slots,
    input  wire [ $clog2(NUM_IMGS):0] st_free_imgs,
    output wire                       st_alloc_valid,
    output wire [$clog2(NUM_OPS)-1:0] st_alloc_ent,
    output wire [      `OJV_OP_W-1:0] st_alloc_rec,
    output wire [    `OJV_ELEM_W-1:0] st_alloc_split,
    input  wire                       cap_done_valid,
    input  wire [$clog2(NUM_OPS)-1:0] cap_done_ent,
    input  wire                       cap_lo_valid,
    input  wire [    `OJV_ELEM_W-1:0] cap_lo,
    input  wire                       cap_hi_valid,
    input  wire [    `OJV_ELEM_W-1:0] cap_hi,
    input  wire                       st_done_valid,
    input  wire [$clog2(NUM_OPS)-1:0] st_done_ent,

    // Page list and check pass result of list stores
    input  wire [ $clog2(PG_DEPTH):0] pg_free,
    output wire                       pg_alloc_valid,
    output wire [$clog2(NUM_OPS)-1:0] pg_alloc_ent,
    output wire [ $clog2(PG_DEPTH):0] pg_alloc_count,
    input  wire                       pchk_valid,
    input  wire [$clog2(NUM_OPS)-1:0] pchk_ent,
    input  wire                       pchk_fault,
    input  wire [    `OJV_ELEM_W-1:0] pchk_elem,
    input  wire [   `OJV_CAUSE_W-1:0] pchk_cause,

    // Lowest poisoned element of a list store's check pass
    input wire                       poison_valid,
    input wire [$clog2(NUM_OPS)-1:0] poison_ent,
    input wire [    `OJV_ELEM_W-1:0] poison_elem,

    // Store completion
    output wire                    cpl_valid,
    input  wire                    cpl_ready,
    output wire [  `OJV_TAG_W-1:0] cpl_tag,
    output wire                    cpl_trap,
    output wire [`OJV_CAUSE_W-1:0] cpl_cause,
    output wire [ `OJV_ELEM_W-1:0] cpl_vstart,

    output wire idle
);

  localparam ENT_W = $clog2(NUM_OPS);
  localparam OP_W = `OJV_OP_W;
  localparam ELEM_W = `OJV_ELEM_W;
  localparam TAG_W = `OJV_TAG_W;
  localparam VPN_W = `OJV_VPN_W;
  localparam PPN_W = `OJV_PPN_W;
  localparam OFF_W = `OJV_PAGE_OFF_W;
  localparam SLOT_CNT_W = $clog2(NUM_SLOTS) + 1;
  localparam IMG_CNT_W = $clog2(NUM_IMGS) + 1;
  localparam PG_CNT_W = $clog2(PG_DEPTH) + 1;
  localparam PGRES_W = 11;

  // Byte offsets within a page, with one extra bit for the page end
  localparam POS_W = OFF_W + 1;
  localparam SUM_W = OFF_W + 2;
  localparam [POS_W-1:0] PAGE_BYTES = 1 << OFF_W;
  localparam [SUM_W-1:0] PAGE_BYTES_SUM = 1 << OFF_W;

  integer e;
  integer j;

  // Entry state
  reg [NUM_OPS-1:0] valid_reg;
  reg [NUM_OPS-1:0] valid_next;
  reg [NUM_OPS-1:0] committed_reg;
  reg [NUM_OPS-1:0] committed_next;
  reg [NUM_OPS-1:0] wide_reg;
  reg [NUM_OPS-1:0] wide_next;
  reg [NUM_OPS-1:0] older_reg[0:NUM_OPS-1];
  reg [NUM_OPS-1:0] older_next[0:NUM_OPS-1];
  reg [OP_W-1:0] rec_reg[0:NUM_OPS-1];
  reg [OP_W-1:0] rec_next[0:NUM_OPS-1];

  // Range: page 0 covers [first, end0), page 1 covers [0, end1)
  reg [NUM_OPS-1:0] two_pages_reg;
  reg [NUM_OPS-1:0] two_pages_next;
  reg [NUM_OPS-1:0] start_next_page_reg;
  reg [NUM_OPS-1:0] start_next_page_next;
  reg [NUM_OPS-1:0] straddle_reg;
  reg [NUM_OPS-1:0] straddle_next;
  reg [NUM_OPS-1:0] range_known_reg;
  reg [NUM_OPS-1:0] range_known_next;
  reg [OFF_W-1:0] first_reg[0:NUM_OPS-1];
  reg [OFF_W-1:0] first_next[0:NUM_OPS-1];
  reg [POS_W-1:0] end0_reg[0:NUM_OPS-1];
  reg [POS_W-1:0] end0_next[0:NUM_OPS-1];
  reg [OFF_W-1:0] end1_reg[0:NUM_OPS-1];
  reg [OFF_W-1:0] end1_next[0:NUM_OPS-1];
  reg [ELEM_W-1:0] split_reg[0:NUM_OPS-1];
  reg [ELEM_W-1:0] split_next[0:NUM_OPS-1];
  reg [VPN_W-1:0] vpn_plus_reg[0:NUM_OPS-1];
  reg [VPN_W-1:0] vpn_plus_next[0:NUM_OPS-1];

  // Page checks, per page
  reg [NUM_OPS-1:0] sent0_reg;
  reg [NUM_OPS-1:0] sent0_next;
  reg [NUM_OPS-1:0] sent1_reg;
  reg [NUM_OPS-1:0] sent1_next;
  reg [NUM_OPS-1:0] pend0_reg;
  reg [NUM_OPS-1:0] pend0_next;
  reg [NUM_OPS-1:0] pend1_reg;
  reg [NUM_OPS-1:0] pend1_next;
  reg [NUM_OPS-1:0] got0_reg;
  reg [NUM_OPS-1:0] got0_next;
  reg [NUM_OPS-1:0] got1_reg;
  reg [NUM_OPS-1:0] got1_next;
  reg [1:0] status0_reg[0:NUM_OPS-1];
  reg [1:0] status0_next[0:NUM_OPS-1];
  reg [1:0] status1_reg[0:NUM_OPS-1];
  reg [1:0] status1_next[0:NUM_OPS-1];
  reg [PPN_W-1:0] ppn0_reg[0:NUM_OPS-1];
  reg [PPN_W-1:0] ppn0_next[0:NUM_OPS-1];
  reg [PPN_W-1:0] ppn1_reg[0:NUM_OPS-1];
  reg [PPN_W-1:0] ppn1_next[0:NUM_OPS-1];

  // Load overlap with older stores
  reg [NUM_OPS-1:0] overlap_known_reg;
  reg [NUM_OPS-1:0] overlap_known_next;
  reg [NUM_OPS-1:0] overlap_reg[0:NUM_OPS-1];
  reg [NUM_OPS-1:0] overlap_next[0:NUM_OPS-1];

  // Store capture and completion
  reg [NUM_OPS-1:0] captured_reg;
  reg [NUM_OPS-1:0] captured_next;
  reg [NUM_OPS-1:0] lo_valid_reg;
  reg [NUM_OPS-1:0] lo_valid_next;
  reg [NUM_OPS-1:0] hi_valid_reg;
  reg [NUM_OPS-1:0] hi_valid_next;
  reg [ELEM_W-1:0] lo_reg[0:NUM_OPS-1];
  reg [ELEM_W-1:0] lo_next[0:NUM_OPS-1];
  reg [ELEM_W-1:0] hi_reg[0:NUM_OPS-1];
  reg [ELEM_W-1:0] hi_next[0:NUM_OPS-1];
  reg [NUM_OPS-1:0] decided_reg;
  reg [NUM_OPS-1:0] decided_next;
  reg [NUM_OPS-1:0] trap_reg;
  reg [NUM_OPS-1:0] trap_next;
  reg [4:0] cause_reg[0:NUM_OPS-1];
  reg [4:0] cause_next[0:NUM_OPS-1];
  reg [ELEM_W-1:0] limit_reg[0:NUM_OPS-1];
  reg [ELEM_W-1:0] limit_next[0:NUM_OPS-1];
  reg [NUM_OPS-1:0] offered_reg;
  reg [NUM_OPS-1:0] offered_next;

  // Check pass of a list store
  reg [NUM_OPS-1:0] cstarted_reg;
  reg [NUM_OPS-1:0] cstarted_next;
  reg [NUM_OPS-1:0] pchecked_reg;
  reg [NUM_OPS-1:0] pchecked_next;
  reg [NUM_OPS-1:0] pfault_reg;
  reg [NUM_OPS-1:0] pfault_next;
  reg [NUM_OPS-1:0] poison_reg;
  reg [NUM_OPS-1:0] poison_next;
  reg [ELEM_W-1:0] poison_elem_reg[0:NUM_OPS-1];
  reg [ELEM_W-1:0] poison_elem_next[0:NUM_OPS-1];

  // Passes; the perform-pass end of a store is only watched by the checker
  reg [NUM_OPS-1:0] started_reg;
  reg [NUM_OPS-1:0] started_next;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [NUM_OPS-1:0] pass_ended_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NUM_OPS-1:0] pass_ended_next;

  // Page pipe after allocation
  reg vpn_valid_reg;
  reg vpn_valid_next;
  reg [ENT_W-1:0] vpn_ent_reg;
  reg [ENT_W-1:0] vpn_ent_next;
  reg [VPN_W-1:0] vpn_base_reg;
  reg [VPN_W-1:0] vpn_base_next;

  // Overlap stage
  reg ovl_valid_reg;
  reg ovl_valid_next;
  reg [ENT_W-1:0] ovl_ent_reg;
  reg [ENT_W-1:0] ovl_ent_next;
  reg ovl_use0_reg;
  reg ovl_use0_next;
  reg ovl_use1_reg;
  reg ovl_use1_next;
  reg [PPN_W-1:0] ovl_ppn0_reg;
  reg [PPN_W-1:0] ovl_ppn0_next;
  reg [PPN_W-1:0] ovl_ppn1_reg;
  reg [PPN_W-1:0] ovl_ppn1_next;
  reg [OFF_W-1:0] ovl_first_reg;
  reg [OFF_W-1:0] ovl_first_next;
  reg [POS_W-1:0] ovl_end0_reg;
  reg [POS_W-1:0] ovl_end0_next;
  reg [OFF_W-1:0] ovl_end1_reg;
  reg [OFF_W-1:0] ovl_end1_next;

  // Check request register
  reg chk_valid_reg;
  reg chk_valid_next;
  reg [ENT_W-1:0] chk_ent_reg;
  reg [ENT_W-1:0] chk_ent_next;
  reg chk_page_reg;
  reg chk_page_next;
  reg [VPN_W-1:0] chk_vpn_reg;
  reg [VPN_W-1:0] chk_vpn_next;
  reg chk_store_reg;
  reg chk_store_next;

  // Completion register
  reg cpl_valid_reg;
  reg cpl_valid_next;
  reg [ENT_W-1:0] cpl_ent_reg;
  reg [ENT_W-1:0] cpl_ent_next;
  reg [TAG_W-1:0] cpl_tag_reg;
  reg [TAG_W-1:0] cpl_tag_next;
  reg cpl_trap_reg;
  reg cpl_trap_next;
  reg [4:0] cpl_cause_reg;
  reg [4:0] cpl_cause_next;
  reg [ELEM_W-1:0] cpl_vstart_reg;
  reg [ELEM_W-1:0] cpl_vstart_next;

  // Next-pass register
  reg nxt_valid_reg;
  reg nxt_valid_next;
  reg [ENT_W-1:0] nxt_ent_reg;
  reg [ENT_W-1:0] nxt_ent_next;
  reg [1:0] nxt_pass_reg;
  reg [1:0] nxt_pass_next;
  reg [OP_W-1:0] nxt_rec_reg;
  reg [OP_W-1:0] nxt_rec_next;
  reg [PPN_W-1:0] nxt_ppn0_reg;
  reg [PPN_W-1:0] nxt_ppn0_next;
  reg [PPN_W-1:0] nxt_ppn1_reg;
  reg [PPN_W-1:0] nxt_ppn1_next;
  reg nxt_pre0_reg;
  reg nxt_pre0_next;
  reg nxt_pre1_reg;
  reg nxt_pre1_next;
  reg [1:0] nxt_status0_reg;
  reg [1:0] nxt_status0_next;
  reg [1:0] nxt_status1_reg;
  reg [1:0] nxt_status1_next;
  reg [ELEM_W-1:0] nxt_limit_reg;
  reg [ELEM_W-1:0] nxt_limit_next;

  // Per-entry views
  // The page offset of the base lives on in the range fields
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`OJV_VA_W-1:0] base_tmp;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [VPN_W-1:0] base_vpn[0:NUM_OPS-1];
  reg [NUM_OPS-1:0] store_vec;
  reg [NUM_OPS-1:0] killed;
  reg [NUM_OPS-1:0] checked;
  reg [NUM_OPS-1:0] older_store;
  reg [NUM_OPS-1:0] older_unchecked;
  reg [NUM_OPS-1:0] held;
  reg [NUM_OPS-1:0] load_check;
  reg [NUM_OPS-1:0] need0;
  reg [NUM_OPS-1:0] need1;
  reg [NUM_OPS-1:0] overlap_hit;

  // Candidates and oldest picks
  reg [NUM_OPS-1:0] check_cand;
  reg [NUM_OPS-1:0] check_pick;
  reg [NUM_OPS-1:0] ovl_cand;
  reg [NUM_OPS-1:0] ovl_pick;
  reg [NUM_OPS-1:0] cpl_cand;
  reg [NUM_OPS-1:0] cpl_pick;
  reg [NUM_OPS-1:0] perform_cand;
  reg [NUM_OPS-1:0] perform_pick;
  reg [NUM_OPS-1:0] load_cand;
  reg [NUM_OPS-1:0] lcheck_cand;
  reg [NUM_OPS-1:0] pass_cand;
  reg [NUM_OPS-1:0] load_pick;
  reg [NUM_OPS-1:0] nxt_pick;
  reg [ENT_W-1:0] free_ent;
  reg free_any;

  // Trap decision per entry
  reg [NUM_OPS-1:0] decide;
  reg [NUM_OPS-1:0] fault_lo;
  reg [NUM_OPS-1:0] fault_hi;
  reg [ELEM_W-1:0] trap_lo[0:NUM_OPS-1];
  reg [ELEM_W-1:0] trap_hi[0:NUM_OPS-1];
  reg [NUM_OPS-1:0] trap_lo_valid;
  reg [NUM_OPS-1:0] trap_hi_valid;

  // Overlap compare against every entry
  reg [NUM_OPS-1:0] ovl_result;

  // Incoming op
  wire [OP_W-1:0] in_rec = op_rec;
  wire [TAG_W-1:0] in_tag = in_rec[`OJV_OP_TAG];
  wire in_store = in_rec[`OJV_OP_STORE];
  // List ops (strided, indexed, segments) are wide
  wire in_wide = (in_rec[`OJV_OP_MOP] != `OJV_MOP_UNIT) |
      ((in_rec[`OJV_OP_NF] != 3'd0) & (in_rec[`OJV_OP_UMOP] != `OJV_UMOP_WHOLE));
  wire [1:0] in_eew = in_rec[`OJV_OP_EEW];
  wire [ELEM_W-1:0] in_evl = in_rec[`OJV_OP_EVL];
  wire [ELEM_W-1:0] in_vstart = in_rec[`OJV_OP_VSTART];
  wire [`OJV_VA_W-1:0] in_base = in_rec[`OJV_OP_BASE];
  wire [3:0] in_nregs = in_rec[`OJV_OP_NREGS];
  wire [3:0] in_nimg = in_rec[`OJV_OP_NIMG];
  wire [PGRES_W-1:0] in_pgres = in_rec[`OJV_OP_PGRES];
  wire in_list_store = in_store & in_wide;
  wire [OFF_W-1:0] in_offset = in_base[OFF_W-1:0];

  // Incoming range, page-relative, so no add is wider than a page offset
  wire [POS_W-1:0] in_vstart_bytes = {{(POS_W - ELEM_W) {1'b0}}, in_vstart} << in_eew;
  wire [POS_W-1:0] in_evl_bytes = {{(POS_W - ELEM_W) {1'b0}}, in_evl} << in_eew;
  wire [SUM_W-1:0] in_start = {2'b00, in_offset} + {1'b0, in_vstart_bytes};
  wire [SUM_W-1:0] in_end = {2'b00, in_offset} + {1'b0, in_evl_bytes};
  wire in_start_next_page = in_start[OFF_W];
  wire in_two_pages = ~in_start[OFF_W] & (in_end > PAGE_BYTES_SUM);

  // With two pages the bytes left on page 0 are fewer than 512, so the low
  // bits of the negated offset are exact
  wire [ELEM_W-1:0] in_to_page = {ELEM_W{1'b0}} - in_offset[ELEM_W-1:0];
  wire [ELEM_W-1:0] in_split = in_two_pages ? (in_to_page >> in_eew) : in_evl;
  wire [2:0] in_elem_mask = (3'b111 >> (2'd3 - in_eew));
  wire in_straddle = in_two_pages & (|(in_offset[2:0] & in_elem_mask));
  wire [  POS_W-1:0] in_end0 =
      in_two_pages ? PAGE_BYTES : {~in_start_next_page & in_end[OFF_W], in_end[OFF_W-1:0]};

  // Admission
  wire               slots_ok = (st_free_slots >= {{(SLOT_CNT_W - 4) {1'b0}}, in_nregs}) &
                                (st_free_imgs >= {{(IMG_CNT_W - 4) {1'b0}}, in_nimg}) &
                                (~in_list_store | (pg_free >= in_pgres[PG_CNT_W-1:0]));
  wire alloc_fire = op_valid & op_ready & ~(kill_valid & kill_mask[in_tag]);

  // Handshake fires
  wire chk_killed = kill_valid & killed[chk_ent_reg];
  wire chk_fire = chk_req_valid & chk_req_ready;
  wire cpl_killed = kill_valid & killed[cpl_ent_reg];
  wire cpl_fire = cpl_valid & cpl_ready;
  wire nxt_killed = kill_valid & killed[nxt_ent_reg];
  wire nxt_fire = nxt_valid & nxt_take;

  assign op_ready = rst_n & free_any & (~in_store | slots_ok);

  assign st_alloc_valid = alloc_fire & in_store;
  assign st_alloc_ent = free_ent;
  assign st_alloc_rec = in_rec;
  assign st_alloc_split = in_split;

  assign pg_alloc_valid = alloc_fire & in_list_store;
  assign pg_alloc_ent = free_ent;
  assign pg_alloc_count = in_pgres[PG_CNT_W-1:0];

  assign kill_ent = killed;

  assign chk_req_valid = chk_valid_reg & ~chk_killed;
  assign chk_req_ent = chk_ent_reg;
  assign chk_req_page = chk_page_reg;
  assign chk_req_vpn = chk_vpn_reg;
  assign chk_req_store = chk_store_reg;

  assign cpl_valid = cpl_valid_reg & ~cpl_killed;
  assign cpl_tag = cpl_tag_reg;
  assign cpl_trap = cpl_trap_reg;
  assign cpl_cause = cpl_cause_reg;
  assign cpl_vstart = cpl_vstart_reg;

  assign nxt_valid = nxt_valid_reg & ~nxt_killed;
  assign nxt_ent = nxt_ent_reg;
  assign nxt_pass = nxt_pass_reg;
  assign nxt_rec = nxt_rec_reg;
  assign nxt_ppn0 = nxt_ppn0_reg;
  assign nxt_ppn1 = nxt_ppn1_reg;
  assign nxt_pre0 = nxt_pre0_reg;
  assign nxt_pre1 = nxt_pre1_reg;
  assign nxt_status0 = nxt_status0_reg;
  assign nxt_status1 = nxt_status1_reg;
  assign nxt_limit = nxt_limit_reg;

  assign idle = ~|valid_reg;

  // Entry views, holds and candidates
  always @* begin
    for (e = 0; e < NUM_OPS; e = e + 1) begin
      base_tmp = rec_reg[e][`OJV_OP_BASE];
      base_vpn[e] = base_tmp[`OJV_VA_W-1:OFF_W];
      store_vec[e] = rec_reg[e][`OJV_OP_STORE];
      killed[e]    = kill_valid & valid_reg[e] & ~committed_reg[e] & kill_mask[rec_reg[e][`OJV_OP_TAG]];
      checked[e] = ~wide_reg[e] & got0_reg[e] & (got1_reg[e] | ~two_pages_reg[e]);
    end

    for (e = 0; e < NUM_OPS; e = e + 1) begin
      older_store[e] = |(older_reg[e] & valid_reg & store_vec);
      older_unchecked[e] = |(older_reg[e] & valid_reg & store_vec & ~checked);
      overlap_hit[e] = |(older_reg[e] & valid_reg & store_vec & (overlap_reg[e] | wide_reg));

      // A load waits for its own check replies even when the stores have left
      held[e] = pend0_reg[e] | pend1_reg[e] |
                (older_store[e] & (older_unchecked[e] | wide_reg[e] |
                                   ~overlap_known_reg[e] | overlap_hit[e]));
      load_check[e] = ~store_vec[e] & older_store[e] & ~older_unchecked[e];

      need0[e] = valid_reg[e] & range_known_reg[e] & ~wide_reg[e] & ~sent0_reg[e] &
                 (store_vec[e] | load_check[e]);
      need1[e] = valid_reg[e] & range_known_reg[e] & ~wide_reg[e] & two_pages_reg[e] &
                 ~sent1_reg[e] & (store_vec[e] | load_check[e]);
      check_cand[e] = (need0[e] | need1[e]) & ~killed[e];

      ovl_cand[e] = valid_reg[e] & ~store_vec[e] & checked[e] & ~overlap_known_reg[e] &
                    ~(ovl_valid_reg & (ovl_ent_reg == e[ENT_W-1:0])) & ~killed[e];

      cpl_cand[e] = valid_reg[e] & decided_reg[e] & ~offered_reg[e] & ~killed[e];

      perform_cand[e] = valid_reg[e] & store_vec[e] & committed_reg[e] & ~started_reg[e] &
                        ~(nxt_fire & (nxt_ent_reg == e[ENT_W-1:0]));
      load_cand[e] = valid_reg[e] & ~store_vec[e] & ~started_reg[e] & ~held[e] &
                     ~(ovl_valid_reg & (ovl_ent_reg == e[ENT_W-1:0])) &
                     ~(nxt_fire & (nxt_ent_reg == e[ENT_W-1:0])) & ~killed[e];
      lcheck_cand[e] = valid_reg[e] & store_vec[e] & wide_reg[e] & captured_reg[e] &
                       ~cstarted_reg[e] & ~(nxt_fire & (nxt_ent_reg == e[ENT_W-1:0])) & ~killed[e];
      pass_cand[e] = load_cand[e] | lcheck_cand[e];
    end

    // Oldest of each candidate set
    for (e = 0; e < NUM_OPS; e = e + 1) begin
      check_pick[e]   = check_cand[e] & ~|(check_cand & older_reg[e]);
      ovl_pick[e]     = ovl_cand[e] & ~|(ovl_cand & older_reg[e]);
      cpl_pick[e]     = cpl_cand[e] & ~|(cpl_cand & older_reg[e]);
      perform_pick[e] = perform_cand[e] & ~|(perform_cand & older_reg[e]);
      load_pick[e]    = pass_cand[e] & ~|(pass_cand & older_reg[e]);
    end
    nxt_pick = (|perform_cand) ? perform_pick : load_pick;

    // Lowest free entry
    free_ent = {ENT_W{1'b0}};
    free_any = 1'b0;
    for (e = NUM_OPS - 1; e >= 0; e = e - 1) begin
      if (~valid_reg[e]) begin
        free_ent = e[ENT_W-1:0];
        free_any = 1'b1;
      end
    end
  end

  // Trap decision of a store
  always @* begin
    for (e = 0; e < NUM_OPS; e = e + 1) begin
      decide[e] = valid_reg[e] & store_vec[e] & captured_reg[e] & ~decided_reg[e] &
                  (checked[e] | (wide_reg[e] & pchecked_reg[e]));
      if (rec_reg[e][`OJV_OP_VM]) begin
        trap_lo_valid[e] = 1'b1;
        trap_lo[e]       = rec_reg[e][`OJV_OP_VSTART];
        trap_hi_valid[e] = two_pages_reg[e];
        trap_hi[e]       = split_reg[e];
      end else begin
        trap_lo_valid[e] = lo_valid_reg[e];
        trap_lo[e]       = lo_reg[e];
        trap_hi_valid[e] = hi_valid_reg[e];
        trap_hi[e]       = hi_reg[e];
      end

      // The element at split belongs to page 0 too when it straddles
      fault_lo[e] = (status0_reg[e] != `OJV_TLB_OK) & trap_lo_valid[e] &
                    ((trap_lo[e] < split_reg[e]) | ((trap_lo[e] == split_reg[e]) & straddle_reg[e]));
      fault_hi[e] = two_pages_reg[e] & (status1_reg[e] != `OJV_TLB_OK) & trap_hi_valid[e];
    end
  end

  // Overlap of the staged load with each entry's checked pages
  always @* begin
    for (j = 0; j < NUM_OPS; j = j + 1) begin
      ovl_result[j] =
          (ovl_use0_reg & got0_reg[j] & (status0_reg[j] == `OJV_TLB_OK) &
           (ovl_ppn0_reg == ppn0_reg[j]) &
           ({1'b0, ovl_first_reg} < end0_reg[j]) & ({1'b0, first_reg[j]} < ovl_end0_reg)) |
          (ovl_use0_reg & two_pages_reg[j] & got1_reg[j] & (status1_reg[j] == `OJV_TLB_OK) &
           (ovl_ppn0_reg == ppn1_reg[j]) & (ovl_first_reg < end1_reg[j])) |
          (ovl_use1_reg & got0_reg[j] & (status0_reg[j] == `OJV_TLB_OK) &
           (ovl_ppn1_reg == ppn0_reg[j]) & (first_reg[j] < ovl_end1_reg)) |
          (ovl_use1_reg & two_pages_reg[j] & got1_reg[j] & (status1_reg[j] == `OJV_TLB_OK) &
           (ovl_ppn1_reg == ppn1_reg[j]));
    end
  end

  // Entry updates
  always @* begin
    valid_next           = valid_reg;
    committed_next       = committed_reg;
    wide_next            = wide_reg;
    two_pages_next       = two_pages_reg;
    start_next_page_next = start_next_page_reg;
    straddle_next        = straddle_reg;
    range_known_next     = range_known_reg;
    sent0_next           = sent0_reg;
    sent1_next           = sent1_reg;
    pend0_next           = pend0_reg;
    pend1_next           = pend1_reg;
    got0_next            = got0_reg;
    got1_next            = got1_reg;
    overlap_known_next   = overlap_known_reg;
    captured_next        = captured_reg;
    lo_valid_next        = lo_valid_reg;
    hi_valid_next        = hi_valid_reg;
    decided_next         = decided_reg;
    trap_next            = trap_reg;
    offered_next         = offered_reg;
    cstarted_next        = cstarted_reg;
    pchecked_next        = pchecked_reg;
    pfault_next          = pfault_reg;
    poison_next          = poison_reg;
    started_next         = started_reg;
    pass_ended_next      = pass_ended_reg;
    for (e = 0; e < NUM_OPS; e = e + 1) begin
      older_next[e]       = older_reg[e];
      rec_next[e]         = rec_reg[e];
      first_next[e]       = first_reg[e];
      end0_next[e]        = end0_reg[e];
      end1_next[e]        = end1_reg[e];
      split_next[e]       = split_reg[e];
      vpn_plus_next[e]    = vpn_plus_reg[e];
      status0_next[e]     = status0_reg[e];
      status1_next[e]     = status1_reg[e];
      ppn0_next[e]        = ppn0_reg[e];
      ppn1_next[e]        = ppn1_reg[e];
      overlap_next[e]     = overlap_reg[e];
      lo_next[e]          = lo_reg[e];
      hi_next[e]          = hi_reg[e];
      cause_next[e]       = cause_reg[e];
      limit_next[e]       = limit_reg[e];
      poison_elem_next[e] = poison_elem_reg[e];
    end

    // Page of the next 4 KiB, one stage after allocation
    vpn_valid_next = alloc_fire & ~in_wide;
    vpn_ent_next   = free_ent;
    vpn_base_next  = in_base[`OJV_VA_W-1:OFF_W];
    if (vpn_valid_reg & valid_reg[vpn_ent_reg]) begin
      vpn_plus_next[vpn_ent_reg]    = vpn_base_reg + 1'b1;
      range_known_next[vpn_ent_reg] = 1'b1;
    end

    // Check replies
    if (chk_rsp_valid & valid_reg[chk_rsp_ent]) begin
      if (~chk_rsp_page & pend0_reg[chk_rsp_ent]) begin
        pend0_next[chk_rsp_ent]   = 1'b0;
        got0_next[chk_rsp_ent]    = 1'b1;
        status0_next[chk_rsp_ent] = chk_rsp_status;
        ppn0_next[chk_rsp_ent]    = chk_rsp_ppn;
      end
      if (chk_rsp_page & pend1_reg[chk_rsp_ent]) begin
        pend1_next[chk_rsp_ent]   = 1'b0;
        got1_next[chk_rsp_ent]    = 1'b1;
        status1_next[chk_rsp_ent] = chk_rsp_status;
        ppn1_next[chk_rsp_ent]    = chk_rsp_ppn;
      end
    end

    // Overlap result
    if (ovl_valid_reg & valid_reg[ovl_ent_reg]) begin
      overlap_known_next[ovl_ent_reg] = 1'b1;
      overlap_next[ovl_ent_reg]       = ovl_result;
    end

    // Capture end
    if (cap_done_valid & valid_reg[cap_done_ent] & store_vec[cap_done_ent]) begin
      captured_next[cap_done_ent] = 1'b1;
      lo_valid_next[cap_done_ent] = cap_lo_valid;
      lo_next[cap_done_ent]       = cap_lo;
      hi_valid_next[cap_done_ent] = cap_hi_valid;
      hi_next[cap_done_ent]       = cap_hi;
    end

    // Check pass result of a list store
    if (pchk_valid & valid_reg[pchk_ent] & store_vec[pchk_ent]) begin
      pchecked_next[pchk_ent] = 1'b1;
      pfault_next[pchk_ent]   = pchk_fault;
      limit_next[pchk_ent]    = pchk_fault ? pchk_elem : rec_reg[pchk_ent][`OJV_OP_EVL];
      cause_next[pchk_ent]    = pchk_fault ? pchk_cause : 5'd0;
    end
    if (poison_valid & valid_reg[poison_ent] & store_vec[poison_ent]) begin
      poison_next[poison_ent]      = 1'b1;
      poison_elem_next[poison_ent] = poison_elem;
    end

    // Trap decisions
    for (e = 0; e < NUM_OPS; e = e + 1) begin
      if (decide[e] & wide_reg[e]) begin
        decided_next[e] = 1'b1;
        trap_next[e]    = pfault_reg[e] | poison_reg[e];

        // A poisoned element wins a tie, because a fault found from a bad
        // index says nothing
        if (poison_reg[e] & (~pfault_reg[e] | (poison_elem_reg[e] <= limit_reg[e]))) begin
          limit_next[e] = poison_elem_reg[e];
          cause_next[e] = `OJV_CAUSE_HW_ERROR;
        end
      end else if (decide[e]) begin
        decided_next[e] = 1'b1;
        trap_next[e]    = fault_lo[e] | fault_hi[e];
        if (fault_lo[e]) begin
          limit_next[e] = trap_lo[e];
          cause_next[e] = (status0_reg[e] == `OJV_TLB_PAGE_FAULT) ?
              `OJV_CAUSE_STORE_PAGE : `OJV_CAUSE_STORE_ACCESS;
        end else if (fault_hi[e]) begin
          limit_next[e] = trap_hi[e];
          cause_next[e] = (status1_reg[e] == `OJV_TLB_PAGE_FAULT) ?
              `OJV_CAUSE_STORE_PAGE : `OJV_CAUSE_STORE_ACCESS;
        end else begin
          limit_next[e] = rec_reg[e][`OJV_OP_EVL];
          cause_next[e] = 5'd0;
        end
      end
    end

    // Check request loaded
    if (|check_cand & (~chk_valid_reg | chk_fire | chk_killed)) begin
      for (e = 0; e < NUM_OPS; e = e + 1) begin
        if (check_pick[e]) begin
          if (need0[e]) begin
            sent0_next[e] = 1'b1;
            pend0_next[e] = 1'b1;
          end else begin
            sent1_next[e] = 1'b1;
            pend1_next[e] = 1'b1;
          end
        end
      end
    end

    // Completion loaded
    if (|cpl_cand & (~cpl_valid_reg | cpl_fire | cpl_killed)) begin
      offered_next = offered_reg | cpl_pick;
    end

    // Commit of a store by tag
    if (commit_valid) begin
      for (e = 0; e < NUM_OPS; e = e + 1) begin
        if (valid_reg[e] & store_vec[e] & ~committed_reg[e] &
            (rec_reg[e][`OJV_OP_TAG] == commit_tag)) begin
          committed_next[e] = 1'b1;
        end
      end
    end

    // Pass start and end
    if (nxt_fire & (nxt_pass_reg == `OJV_PASS_CHECK)) begin
      cstarted_next[nxt_ent_reg] = 1'b1;
    end else if (nxt_fire) begin
      started_next[nxt_ent_reg] = 1'b1;
    end
    // The end of a check pass changes nothing here: its result comes from xlat
    if (pass_done_valid & valid_reg[pass_done_ent]) begin
      if (~store_vec[pass_done_ent]) begin
        valid_next[pass_done_ent] = 1'b0;
      end else if (started_reg[pass_done_ent]) begin
        pass_ended_next[pass_done_ent] = 1'b1;
      end
    end
    if (st_done_valid) begin
      valid_next[st_done_ent] = 1'b0;
    end

    // Kill
    valid_next = valid_next & ~killed;

    // Allocation; the new entry is younger than every valid one
    if (alloc_fire) begin
      valid_next[free_ent]           = 1'b1;
      committed_next[free_ent]       = 1'b0;
      wide_next[free_ent]            = in_wide;
      rec_next[free_ent]             = in_rec;
      two_pages_next[free_ent]       = in_two_pages;
      start_next_page_next[free_ent] = in_start_next_page;
      straddle_next[free_ent]        = in_straddle;
      range_known_next[free_ent]     = 1'b0;
      first_next[free_ent]           = in_start[OFF_W-1:0];
      end0_next[free_ent]            = in_end0;
      end1_next[free_ent]            = in_end[OFF_W-1:0];
      split_next[free_ent]           = in_split;
      sent0_next[free_ent]           = 1'b0;
      sent1_next[free_ent]           = 1'b0;
      pend0_next[free_ent]           = 1'b0;
      pend1_next[free_ent]           = 1'b0;
      got0_next[free_ent]            = 1'b0;
      got1_next[free_ent]            = 1'b0;
      overlap_known_next[free_ent]   = 1'b0;
      captured_next[free_ent]        = 1'b0;
      decided_next[free_ent]         = 1'b0;
      trap_next[free_ent]            = 1'b0;
      offered_next[free_ent]         = 1'b0;
      cstarted_next[free_ent]        = 1'b0;
      pchecked_next[free_ent]        = 1'b0;
      pfault_next[free_ent]          = 1'b0;
      poison_next[free_ent]          = 1'b0;
      started_next[free_ent]         = 1'b0;
      pass_ended_next[free_ent]      = 1'b0;
      older_next[free_ent]           = valid_reg;
      for (e = 0; e < NUM_OPS; e = e + 1) begin
        older_next[e][free_ent] = 1'b0;
      end
    end

    // Pending checks of a freed entry are forgotten, so a late reply finds
    // nothing to update once the entry is reused
    pend0_next = pend0_next & valid_next;
    pend1_next = pend1_next & valid_next;
  end

  // Check request, overlap stage, completion and next pass registers
  always @* begin
    chk_valid_next = chk_valid_reg & ~chk_fire & ~chk_killed;
    chk_ent_next   = chk_ent_reg;
    chk_page_next  = chk_page_reg;
    chk_vpn_next   = chk_vpn_reg;
    chk_store_next = chk_store_reg;
    if (|check_cand & (~chk_valid_reg | chk_fire | chk_killed)) begin
      chk_valid_next = 1'b1;
      chk_ent_next   = {ENT_W{1'b0}};
      chk_page_next  = 1'b0;
      chk_vpn_next   = {VPN_W{1'b0}};
      chk_store_next = 1'b0;
      for (e = 0; e < NUM_OPS; e = e + 1) begin
        if (check_pick[e]) begin
          chk_ent_next   = e[ENT_W-1:0];
          chk_page_next  = ~need0[e];
          chk_store_next = store_vec[e];
          chk_vpn_next   = (need0[e] & ~start_next_page_reg[e]) ? base_vpn[e] : vpn_plus_reg[e];
        end
      end
    end

    ovl_valid_next = |ovl_cand;
    ovl_ent_next   = {ENT_W{1'b0}};
    ovl_use0_next  = 1'b0;
    ovl_use1_next  = 1'b0;
    ovl_ppn0_next  = {PPN_W{1'b0}};
    ovl_ppn1_next  = {PPN_W{1'b0}};
    ovl_first_next = {OFF_W{1'b0}};
    ovl_end0_next  = {POS_W{1'b0}};
    ovl_end1_next  = {OFF_W{1'b0}};
    for (e = 0; e < NUM_OPS; e = e + 1) begin
      if (ovl_pick[e]) begin
        // A faulting page of the load adds no range: its lines will fault
        ovl_ent_next   = e[ENT_W-1:0];
        ovl_use0_next  = (status0_reg[e] == `OJV_TLB_OK);
        ovl_use1_next  = two_pages_reg[e] & (status1_reg[e] == `OJV_TLB_OK);
        ovl_ppn0_next  = ppn0_reg[e];
        ovl_ppn1_next  = ppn1_reg[e];
        ovl_first_next = first_reg[e];
        ovl_end0_next  = end0_reg[e];
        ovl_end1_next  = end1_reg[e];
      end
    end

    cpl_valid_next  = cpl_valid_reg & ~cpl_fire & ~cpl_killed;
    cpl_ent_next    = cpl_ent_reg;
    cpl_tag_next    = cpl_tag_reg;
    cpl_trap_next   = cpl_trap_reg;
    cpl_cause_next  = cpl_cause_reg;
    cpl_vstart_next = cpl_vstart_reg;
    if (|cpl_cand & (~cpl_valid_reg | cpl_fire | cpl_killed)) begin
      cpl_valid_next  = 1'b1;
      cpl_ent_next    = {ENT_W{1'b0}};
      cpl_tag_next    = {TAG_W{1'b0}};
      cpl_trap_next   = 1'b0;
      cpl_cause_next  = 5'd0;
      cpl_vstart_next = {ELEM_W{1'b0}};
      for (e = 0; e < NUM_OPS; e = e + 1) begin
        if (cpl_pick[e]) begin
          cpl_ent_next    = e[ENT_W-1:0];
          cpl_tag_next    = rec_reg[e][`OJV_OP_TAG];
          cpl_trap_next   = trap_reg[e];
          cpl_cause_next  = cause_reg[e];
          cpl_vstart_next = trap_reg[e] ? limit_reg[e] : {ELEM_W{1'b0}};
        end
      end
    end

    nxt_valid_next = nxt_valid_reg & ~nxt_fire & ~nxt_killed;
    nxt_ent_next   = nxt_ent_reg;
    nxt_pass_next  = nxt_pass_reg;
    nxt_rec_next   = nxt_rec_reg;
    nxt_ppn0_next  = nxt_ppn0_reg;
    nxt_ppn1_next  = nxt_ppn1_reg;
    nxt_limit_next = nxt_limit_reg;

    nxt_pre0_next    = nxt_pre0_reg;
    nxt_pre1_next    = nxt_pre1_reg;
    nxt_status0_next = nxt_status0_reg;
    nxt_status1_next = nxt_status1_reg;

    if (|nxt_pick & (~nxt_valid_reg | nxt_fire | nxt_killed)) begin
      nxt_valid_next = 1'b1;
      nxt_ent_next   = {ENT_W{1'b0}};
      nxt_pass_next  = `OJV_PASS_LOAD;
      nxt_rec_next   = {OP_W{1'b0}};
      nxt_ppn0_next  = {PPN_W{1'b0}};
      nxt_ppn1_next  = {PPN_W{1'b0}};
      nxt_limit_next = {ELEM_W{1'b0}};

      nxt_pre0_next    = 1'b0;
      nxt_pre1_next    = 1'b0;
      nxt_status0_next = `OJV_TLB_OK;
      nxt_status1_next = `OJV_TLB_OK;

      for (e = 0; e < NUM_OPS; e = e + 1) begin
        if (nxt_pick[e]) begin
          nxt_ent_next = e[ENT_W-1:0];
          nxt_pass_next  = ~store_vec[e] ? `OJV_PASS_LOAD :
              committed_reg[e] ? `OJV_PASS_PERFORM : `OJV_PASS_CHECK;
          nxt_rec_next = rec_reg[e];
          nxt_ppn0_next = ppn0_reg[e];
          nxt_ppn1_next = ppn1_reg[e];
          nxt_limit_next = (store_vec[e] & committed_reg[e]) ? limit_reg[e] :
              rec_reg[e][`OJV_OP_EVL];

          // A load reads every checked page with its check answer, fault
          // included, because a new walk of that page could give another frame
          nxt_pre0_next = ~store_vec[e] & got0_reg[e];
          nxt_pre1_next = ~store_vec[e] & two_pages_reg[e] & got1_reg[e];
          if (~store_vec[e] & got0_reg[e]) begin
            nxt_status0_next = status0_reg[e];
          end
          if (~store_vec[e] & two_pages_reg[e] & got1_reg[e]) begin
            nxt_status1_next = status1_reg[e];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg           <= {NUM_OPS{1'b0}};
      committed_reg       <= {NUM_OPS{1'b0}};
      wide_reg            <= {NUM_OPS{1'b0}};
      two_pages_reg       <= {NUM_OPS{1'b0}};
      start_next_page_reg <= {NUM_OPS{1'b0}};
      straddle_reg        <= {NUM_OPS{1'b0}};
      range_known_reg     <= {NUM_OPS{1'b0}};
      sent0_reg           <= {NUM_OPS{1'b0}};
      sent1_reg           <= {NUM_OPS{1'b0}};
      pend0_reg           <= {NUM_OPS{1'b0}};
      pend1_reg           <= {NUM_OPS{1'b0}};
      got0_reg            <= {NUM_OPS{1'b0}};
      got1_reg            <= {NUM_OPS{1'b0}};
      overlap_known_reg   <= {NUM_OPS{1'b0}};
      captured_reg        <= {NUM_OPS{1'b0}};
      lo_valid_reg        <= {NUM_OPS{1'b0}};
      hi_valid_reg        <= {NUM_OPS{1'b0}};
      decided_reg         <= {NUM_OPS{1'b0}};
      trap_reg            <= {NUM_OPS{1'b0}};
      offered_reg         <= {NUM_OPS{1'b0}};
      cstarted_reg        <= {NUM_OPS{1'b0}};
      pchecked_reg        <= {NUM_OPS{1'b0}};
      pfault_reg          <= {NUM_OPS{1'b0}};
      poison_reg          <= {NUM_OPS{1'b0}};
      started_reg         <= {NUM_OPS{1'b0}};
      pass_ended_reg      <= {NUM_OPS{1'b0}};
      vpn_valid_reg       <= 1'b0;
      ovl_valid_reg       <= 1'b0;
      chk_valid_reg       <= 1'b0;
      cpl_valid_reg       <= 1'b0;
      nxt_valid_reg       <= 1'b0;
    end else begin
      valid_reg           <= valid_next;
      committed_reg       <= committed_next;
      wide_reg            <= wide_next;
      two_pages_reg       <= two_pages_next;
      start_next_page_reg <= start_next_page_next;
      straddle_reg        <= straddle_next;
      range_known_reg     <= range_known_next;
      sent0_reg           <= sent0_next;
      sent1_reg           <= sent1_next;
      pend0_reg           <= pend0_next;
      pend1_reg           <= pend1_next;
      got0_reg            <= got0_next;
      got1_reg            <= got1_next;
      overlap_known_reg   <= overlap_known_next;
      captured_reg        <= captured_next;
      lo_valid_reg        <= lo_valid_next;
      hi_valid_reg        <= hi_valid_next;
      decided_reg         <= decided_next;
      trap_reg            <= trap_next;
      offered_reg         <= offered_next;
      cstarted_reg        <= cstarted_next;
      pchecked_reg        <= pchecked_next;
      pfault_reg          <= pfault_next;
      poison_reg          <= poison_next;
      started_reg         <= started_next;
      pass_ended_reg      <= pass_ended_next;
      vpn_valid_reg       <= vpn_valid_next;
      ovl_valid_reg       <= ovl_valid_next;
      chk_valid_reg       <= chk_valid_next;
      cpl_valid_reg       <= cpl_valid_next;
      nxt_valid_reg       <= nxt_valid_next;
    end

    // Payload, not reset
    for (e = 0; e < NUM_OPS; e = e + 1) begin
      older_reg[e]       <= older_next[e];
      rec_reg[e]         <= rec_next[e];
      first_reg[e]       <= first_next[e];
      end0_reg[e]        <= end0_next[e];
      end1_reg[e]        <= end1_next[e];
      split_reg[e]       <= split_next[e];
      vpn_plus_reg[e]    <= vpn_plus_next[e];
      status0_reg[e]     <= status0_next[e];
      status1_reg[e]     <= status1_next[e];
      ppn0_reg[e]        <= ppn0_next[e];
      ppn1_reg[e]        <= ppn1_next[e];
      overlap_reg[e]     <= overlap_next[e];
      lo_reg[e]          <= lo_next[e];
      hi_reg[e]          <= hi_next[e];
      cause_reg[e]       <= cause_next[e];
      limit_reg[e]       <= limit_next[e];
      poison_elem_reg[e] <= poison_elem_next[e];
    end
    vpn_ent_reg    <= vpn_ent_next;
    vpn_base_reg   <= vpn_base_next;
    ovl_ent_reg    <= ovl_ent_next;
    ovl_use0_reg   <= ovl_use0_next;
    ovl_use1_reg   <= ovl_use1_next;
    ovl_ppn0_reg   <= ovl_ppn0_next;
    ovl_ppn1_reg   <= ovl_ppn1_next;
    ovl_first_reg  <= ovl_first_next;
    ovl_end0_reg   <= ovl_end0_next;
    ovl_end1_reg   <= ovl_end1_next;
    chk_ent_reg    <= chk_ent_next;
    chk_page_reg   <= chk_page_next;
    chk_vpn_reg    <= chk_vpn_next;
    chk_store_reg  <= chk_store_next;
    cpl_ent_reg    <= cpl_ent_next;
    cpl_tag_reg    <= cpl_tag_next;
    cpl_trap_reg   <= cpl_trap_next;
    cpl_cause_reg  <= cpl_cause_next;
    cpl_vstart_reg <= cpl_vstart_next;
    nxt_ent_reg    <= nxt_ent_next;
    nxt_pass_reg   <= nxt_pass_next;
    nxt_rec_reg    <= nxt_rec_next;
    nxt_ppn0_reg   <= nxt_ppn0_next;
    nxt_ppn1_reg   <= nxt_ppn1_next;
    nxt_limit_reg  <= nxt_limit_next;

    nxt_pre0_reg    <= nxt_pre0_next;
    nxt_pre1_reg    <= nxt_pre1_next;
    nxt_status0_reg <= nxt_status0_next;
    nxt_status1_reg <= nxt_status1_next;
  end

endmodule
