`include "ojv_defs.vh"

// Op table: ops from the dispatch queue until their work ends
//
// We keep each op in an entry with its record and its pass state, and order
// entries with an age matrix written at allocation. Page ranges, page checks
// and load holds are in ojv_ord_range. Stores complete here once capture and
// check are done and perform after commit, one at a time in age order. A list
// store reserves page-list entries at admission and gets a check pass once
// captured. The next pass is named one op ahead from registers.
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

  integer e;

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

  // Passes; the perform-pass end of a store is only watched by the checker
  reg [NUM_OPS-1:0] cstarted_reg;
  reg [NUM_OPS-1:0] cstarted_next;
  reg [NUM_OPS-1:0] started_reg;
  reg [NUM_OPS-1:0] started_next;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [NUM_OPS-1:0] pass_ended_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [NUM_OPS-1:0] pass_ended_next;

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

  // Split of the op accepted in the last cycle. st takes it a cycle after the
  // reservation, so that no path runs from op_rec to st_alloc_split.
  reg [ELEM_W-1:0] st_split_reg;

  // Per-entry views
  // The page offset of the base lives on in the range fields
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`OJV_VA_W-1:0] base_tmp;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [VPN_W-1:0] base_vpn[0:NUM_OPS-1];
  reg [NUM_OPS-1:0] store_vec;
  reg [NUM_OPS-1:0] killed;

  // Candidates and oldest picks
  reg [NUM_OPS-1:0] perform_cand;
  reg [NUM_OPS-1:0] perform_pick;
  reg [NUM_OPS-1:0] load_cand;
  reg [NUM_OPS-1:0] lcheck_cand;
  reg [NUM_OPS-1:0] pass_cand;
  reg [NUM_OPS-1:0] load_pick;
  reg [NUM_OPS-1:0] nxt_pick;
  reg [ENT_W-1:0] free_ent;
  reg free_any;

  // Ranges, check answers and holds
  wire [NUM_OPS-1:0] checked;
  wire [NUM_OPS-1:0] held;
  wire [NUM_OPS-1:0] ovl_busy;
  wire [NUM_OPS-1:0] two_pages;
  wire [NUM_OPS-1:0] got0;
  wire [NUM_OPS-1:0] got1;
  wire [1:0] status0[0:NUM_OPS-1];
  wire [1:0] status1[0:NUM_OPS-1];
  wire [PPN_W-1:0] ppn0[0:NUM_OPS-1];
  wire [PPN_W-1:0] ppn1[0:NUM_OPS-1];
  wire [NUM_OPS-1:0] fault_lo;
  wire [NUM_OPS-1:0] fault_hi;
  wire [ELEM_W-1:0] in_split;

  // Store completion
  wire [NUM_OPS-1:0] captured;
  wire [ELEM_W-1:0] limit[0:NUM_OPS-1];

  // Per-entry fields as flat buses
  wire [NUM_OPS*NUM_OPS-1:0] older_all;
  wire [NUM_OPS*VPN_W-1:0] base_vpn_all;
  wire [NUM_OPS-1:0] vm_all;
  wire [NUM_OPS*ELEM_W-1:0] vstart_all;
  wire [NUM_OPS*TAG_W-1:0] tag_all;
  wire [NUM_OPS*ELEM_W-1:0] evl_all;
  wire [NUM_OPS*2-1:0] status0_all;
  wire [NUM_OPS*2-1:0] status1_all;
  wire [NUM_OPS*PPN_W-1:0] ppn0_all;
  wire [NUM_OPS*PPN_W-1:0] ppn1_all;
  wire [NUM_OPS*ELEM_W-1:0] trap_lo_all;
  wire [NUM_OPS*ELEM_W-1:0] trap_hi_all;
  wire [NUM_OPS*ELEM_W-1:0] limit_all;

  // Incoming op
  wire [OP_W-1:0] in_rec = op_rec;
  wire [TAG_W-1:0] in_tag = in_rec[`OJV_OP_TAG];
  wire in_store = in_rec[`OJV_OP_STORE];
  // List ops (strided, indexed, segments) are wide
  wire in_wide = (in_rec[`OJV_OP_MOP] != `OJV_MOP_UNIT) |
      ((in_rec[`OJV_OP_NF] != 3'd0) & (in_rec[`OJV_OP_UMOP] != `OJV_UMOP_WHOLE));
  wire [3:0] in_nregs = in_rec[`OJV_OP_NREGS];
  wire [3:0] in_nimg = in_rec[`OJV_OP_NIMG];
  wire [PGRES_W-1:0] in_pgres = in_rec[`OJV_OP_PGRES];
  wire in_list_store = in_store & in_wide;

  // Admission
  wire               slots_ok = (st_free_slots >= {{(SLOT_CNT_W - 4) {1'b0}}, in_nregs}) &
                                (st_free_imgs >= {{(IMG_CNT_W - 4) {1'b0}}, in_nimg}) &
                                (~in_list_store | (pg_free >= in_pgres[PG_CNT_W-1:0]));
  wire alloc_fire = op_valid & op_ready & ~(kill_valid & kill_mask[in_tag]);

  // Handshake fires
  wire nxt_killed = kill_valid & killed[nxt_ent_reg];
  wire nxt_fire = nxt_valid & nxt_take;

  assign op_ready = rst_n & free_any & (~in_store | slots_ok);

  assign st_alloc_valid = alloc_fire & in_store;
  assign st_alloc_ent = free_ent;
  assign st_alloc_rec = in_rec;
  assign st_alloc_split = st_split_reg;

  assign pg_alloc_valid = alloc_fire & in_list_store;
  assign pg_alloc_ent = free_ent;
  assign pg_alloc_count = in_pgres[PG_CNT_W-1:0];

  assign kill_ent = killed;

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

  // Ranges, page checks and holds
  ojv_ord_range #(
      .NUM_OPS(NUM_OPS)
  ) u_range (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_fire    (alloc_fire),
      .free_ent      (free_ent),
      .alloc_rec     (in_rec),
      .alloc_wide    (in_wide),
      .alloc_split   (in_split),
      .kill_valid    (kill_valid),
      .ent_valid     (valid_reg),
      .ent_valid_next(valid_next),
      .ent_killed    (killed),
      .ent_store     (store_vec),
      .ent_wide      (wide_reg),
      .ent_older     (older_all),
      .ent_base_vpn  (base_vpn_all),
      .ent_vm        (vm_all),
      .ent_vstart    (vstart_all),
      .cap_done_valid(cap_done_valid),
      .cap_done_ent  (cap_done_ent),
      .cap_lo_valid  (cap_lo_valid),
      .cap_lo        (cap_lo),
      .cap_hi_valid  (cap_hi_valid),
      .cap_hi        (cap_hi),
      .chk_req_valid (chk_req_valid),
      .chk_req_ready (chk_req_ready),
      .chk_req_ent   (chk_req_ent),
      .chk_req_page  (chk_req_page),
      .chk_req_vpn   (chk_req_vpn),
      .chk_req_store (chk_req_store),
      .chk_rsp_valid (chk_rsp_valid),
      .chk_rsp_ent   (chk_rsp_ent),
      .chk_rsp_page  (chk_rsp_page),
      .chk_rsp_status(chk_rsp_status),
      .chk_rsp_ppn   (chk_rsp_ppn),
      .ent_checked   (checked),
      .ent_held      (held),
      .ent_ovl_busy  (ovl_busy),
      .ent_two_pages (two_pages),
      .ent_got0      (got0),
      .ent_got1      (got1),
      .ent_status0   (status0_all),
      .ent_status1   (status1_all),
      .ent_ppn0      (ppn0_all),
      .ent_ppn1      (ppn1_all),
      .ent_fault_lo  (fault_lo),
      .ent_fault_hi  (fault_hi),
      .ent_trap_lo   (trap_lo_all),
      .ent_trap_hi   (trap_hi_all)
  );

  genvar g;
  generate
    for (g = 0; g < NUM_OPS; g = g + 1) begin : g_ent
      assign older_all[g*NUM_OPS+:NUM_OPS] = older_reg[g];
      assign base_vpn_all[g*VPN_W+:VPN_W] = base_vpn[g];
      assign vm_all[g] = rec_reg[g][`OJV_OP_VM];
      assign vstart_all[g*ELEM_W+:ELEM_W] = rec_reg[g][`OJV_OP_VSTART];
      assign tag_all[g*TAG_W+:TAG_W] = rec_reg[g][`OJV_OP_TAG];
      assign evl_all[g*ELEM_W+:ELEM_W] = rec_reg[g][`OJV_OP_EVL];
      assign limit[g] = limit_all[g*ELEM_W+:ELEM_W];
      assign status0[g] = status0_all[g*2+:2];
      assign status1[g] = status1_all[g*2+:2];
      assign ppn0[g] = ppn0_all[g*PPN_W+:PPN_W];
      assign ppn1[g] = ppn1_all[g*PPN_W+:PPN_W];
    end
  endgenerate

  // Store completion
  ojv_ord_cpl #(
      .NUM_OPS(NUM_OPS)
  ) u_cpl (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_fire    (alloc_fire),
      .free_ent      (free_ent),
      .kill_valid    (kill_valid),
      .ent_valid     (valid_reg),
      .ent_killed    (killed),
      .ent_store     (store_vec),
      .ent_wide      (wide_reg),
      .ent_older     (older_all),
      .ent_tag       (tag_all),
      .ent_evl       (evl_all),
      .ent_checked   (checked),
      .ent_fault_lo  (fault_lo),
      .ent_fault_hi  (fault_hi),
      .ent_trap_lo   (trap_lo_all),
      .ent_trap_hi   (trap_hi_all),
      .ent_status0   (status0_all),
      .ent_status1   (status1_all),
      .cap_done_valid(cap_done_valid),
      .cap_done_ent  (cap_done_ent),
      .pchk_valid    (pchk_valid),
      .pchk_ent      (pchk_ent),
      .pchk_fault    (pchk_fault),
      .pchk_elem     (pchk_elem),
      .pchk_cause    (pchk_cause),
      .poison_valid  (poison_valid),
      .poison_ent    (poison_ent),
      .poison_elem   (poison_elem),
      .ent_captured  (captured),
      .ent_limit     (limit_all),
      .cpl_valid     (cpl_valid),
      .cpl_ready     (cpl_ready),
      .cpl_tag       (cpl_tag),
      .cpl_trap      (cpl_trap),
      .cpl_cause     (cpl_cause),
      .cpl_vstart    (cpl_vstart)
  );

  // Entry views and candidates
  always @* begin
    for (e = 0; e < NUM_OPS; e = e + 1) begin
      base_tmp = rec_reg[e][`OJV_OP_BASE];
      base_vpn[e] = base_tmp[`OJV_VA_W-1:OFF_W];
      store_vec[e] = rec_reg[e][`OJV_OP_STORE];
      killed[e]    = kill_valid & valid_reg[e] & ~committed_reg[e] & kill_mask[rec_reg[e][`OJV_OP_TAG]];
    end

    for (e = 0; e < NUM_OPS; e = e + 1) begin
      perform_cand[e] = valid_reg[e] & store_vec[e] & committed_reg[e] & ~started_reg[e] &
                        ~(nxt_fire & (nxt_ent_reg == e[ENT_W-1:0]));
      load_cand[e] = valid_reg[e] & ~store_vec[e] & ~started_reg[e] & ~held[e] &
                     ~ovl_busy[e] &
                     ~(nxt_fire & (nxt_ent_reg == e[ENT_W-1:0])) & ~killed[e];
      lcheck_cand[e] = valid_reg[e] & store_vec[e] & wide_reg[e] & captured[e] &
                       ~cstarted_reg[e] & ~(nxt_fire & (nxt_ent_reg == e[ENT_W-1:0])) & ~killed[e];
      pass_cand[e] = load_cand[e] | lcheck_cand[e];
    end

    // Oldest of each candidate set
    for (e = 0; e < NUM_OPS; e = e + 1) begin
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

  // Entry updates
  always @* begin
    valid_next      = valid_reg;
    committed_next  = committed_reg;
    wide_next       = wide_reg;
    cstarted_next   = cstarted_reg;
    started_next    = started_reg;
    pass_ended_next = pass_ended_reg;
    for (e = 0; e < NUM_OPS; e = e + 1) begin
      older_next[e] = older_reg[e];
      rec_next[e]   = rec_reg[e];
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
      valid_next[free_ent]      = 1'b1;
      committed_next[free_ent]  = 1'b0;
      wide_next[free_ent]       = in_wide;
      rec_next[free_ent]        = in_rec;
      cstarted_next[free_ent]   = 1'b0;
      started_next[free_ent]    = 1'b0;
      pass_ended_next[free_ent] = 1'b0;
      older_next[free_ent]      = valid_reg;
      for (e = 0; e < NUM_OPS; e = e + 1) begin
        older_next[e][free_ent] = 1'b0;
      end
    end
  end

  // Next pass register
  always @* begin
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
          nxt_ppn0_next = ppn0[e];
          nxt_ppn1_next = ppn1[e];
          nxt_limit_next = (store_vec[e] & committed_reg[e]) ? limit[e] : rec_reg[e][`OJV_OP_EVL];

          // A load reads every checked page with its check answer, fault
          // included, because a new walk of that page could give another frame
          nxt_pre0_next = ~store_vec[e] & got0[e];
          nxt_pre1_next = ~store_vec[e] & two_pages[e] & got1[e];
          if (~store_vec[e] & got0[e]) begin
            nxt_status0_next = status0[e];
          end
          if (~store_vec[e] & two_pages[e] & got1[e]) begin
            nxt_status1_next = status1[e];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= {NUM_OPS{1'b0}};
      committed_reg  <= {NUM_OPS{1'b0}};
      wide_reg       <= {NUM_OPS{1'b0}};
      cstarted_reg   <= {NUM_OPS{1'b0}};
      started_reg    <= {NUM_OPS{1'b0}};
      pass_ended_reg <= {NUM_OPS{1'b0}};
      nxt_valid_reg  <= 1'b0;
    end else begin
      valid_reg      <= valid_next;
      committed_reg  <= committed_next;
      wide_reg       <= wide_next;
      cstarted_reg   <= cstarted_next;
      started_reg    <= started_next;
      pass_ended_reg <= pass_ended_next;
      nxt_valid_reg  <= nxt_valid_next;
    end

    // Payload, not reset
    for (e = 0; e < NUM_OPS; e = e + 1) begin
      older_reg[e] <= older_next[e];
      rec_reg[e]   <= rec_next[e];
    end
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

    st_split_reg    <= in_split;
  end

endmodule
