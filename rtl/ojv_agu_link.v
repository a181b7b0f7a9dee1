// Pass routing and output muxes of the AGU
//
// We route the pass that ord names to the contiguous engine or to the element
// engine, and hold it while the other engine or the restore still has work, so
// the line stream stays in pass order. We keep the check flag of each list
// pass by entry for the coalescer. The rest is the merge of the two engines'
// line streams, image reads, image errors and fills onto the AGU's ports.

`include "ojv_defs.vh"
module ojv_agu_link #(
    parameter VLEN    = 512,
    parameter NUM_OPS = 8,
    parameter PA_W    = 48
) (
    input wire clk,
    input wire rst_n,

    // Next pass from ord
    input  wire                       nxt_valid,
    output wire                       nxt_take,
    input  wire [$clog2(NUM_OPS)-1:0] nxt_ent,
    input  wire [                1:0] nxt_pass,
    // Only the fields that pick the engine are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `OJV_OP_W-1:0] nxt_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       pass_done_valid,
    output wire [$clog2(NUM_OPS)-1:0] pass_done_ent,

    // Kill
    input wire                     kill_valid,
    input wire [      NUM_OPS-1:0] kill_ent,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    // Contiguous engine pass and state
    output wire                       c_nxt_valid,
    input  wire                       c_nxt_take,
    input  wire                       c_pass_done_valid,
    input  wire [$clog2(NUM_OPS)-1:0] c_pass_done_ent,
    input  wire [                2:0] setup_count,
    input  wire                       walk_busy,

    // Element engine pass and state
    output wire e_pass_valid,
    input  wire e_pass_take,
    output wire e_pass_check,
    input  wire elem_busy,
    input  wire coal_busy,
    input  wire lf_busy,

    // Restore
    input  wire rs_req_valid,
    input  wire rest_busy,
    output wire rest_start_ok,

    // Port-A slot of the element engine and the restore
    input  wire                   e_pa_req_valid,
    input  wire [`OJV_PREG_W-1:0] e_pa_req_reg,
    output wire                   e_pa_req_grant,
    input  wire                   r_pa_req_valid,
    input  wire [`OJV_PREG_W-1:0] r_pa_req_reg,
    output wire                   r_pa_req_grant,
    output wire                   list_req_valid,
    output wire [`OJV_PREG_W-1:0] list_req_reg,
    input  wire                   list_req_grant,

    // Image reads
    input  wire                       c_img_rd_valid,
    input  wire [$clog2(NUM_OPS)-1:0] c_img_rd_ent,
    input  wire [                3:0] c_img_rd_idx,
    input  wire                       e_img_rd_valid,
    input  wire [$clog2(NUM_OPS)-1:0] e_img_rd_ent,
    input  wire [                3:0] e_img_rd_idx,
    output wire                       img_rd_valid,
    output wire [$clog2(NUM_OPS)-1:0] img_rd_ent,
    output wire [                3:0] img_rd_idx,

    // Image errors
    input  wire            c_img_err_valid,
    input  wire            e_img_err_valid,
    output wire            agu_err_valid,
    output wire [     3:0] agu_err_cause,
    output wire [PA_W-7:0] agu_err_line,
    output wire            agu_err_id_valid,
    output wire [     5:0] agu_err_id,

    // Check flag of a piece beat
    input  wire [$clog2(NUM_OPS)-1:0] ps_ent,
    input  wire [                1:0] ps_kind,
    output wire                       ps_check,

    // Line stream of the contiguous engine
    input  wire                       c_lq_valid,
    output wire                       c_lq_ready,
    input  wire [                1:0] c_lq_kind,
    input  wire                       c_lq_last,
    input  wire [$clog2(NUM_OPS)-1:0] c_lq_ent,
    input  wire [     `OJV_TAG_W-1:0] c_lq_tag,
    input  wire                       c_lq_fof,
    input  wire [      `OJV_VA_W-1:0] c_lq_va,
    input  wire                       c_lq_pre,
    input  wire [     `OJV_PPN_W-1:0] c_lq_ppn,
    input  wire [                1:0] c_lq_status,
    input  wire [         VLEN/8-1:0] c_lq_bmask,
    input  wire [    `OJV_ELEM_W-1:0] c_lq_elem,
    input  wire [    `OJV_PREG_W-1:0] c_lq_reg,
    input  wire [                3:0] c_lq_rel,
    input  wire [ $clog2(VLEN/8)-1:0] c_lq_rot,
    input  wire [                1:0] c_lq_eew,

    // Line stream of the coalescer
    input  wire                       k_lq_valid,
    output wire                       k_lq_ready,
    input  wire [                1:0] k_lq_kind,
    input  wire                       k_lq_last,
    input  wire [$clog2(NUM_OPS)-1:0] k_lq_ent,
    input  wire [     `OJV_TAG_W-1:0] k_lq_tag,
    input  wire                       k_lq_fof,
    input  wire [      `OJV_VA_W-1:0] k_lq_va,
    input  wire [         VLEN/8-1:0] k_lq_bmask,
    input  wire [    `OJV_ELEM_W-1:0] k_lq_elem,
    input  wire [    `OJV_PREG_W-1:0] k_lq_reg,
    input  wire                       k_lq_list,
    input  wire                       k_lq_ord,
    input  wire                       k_lq_check,
    input  wire [     `OJV_PCS_W-1:0] k_lq_pieces,

    // Line stream to xlat
    output wire                       lq_valid,
    input  wire                       lq_ready,
    output wire [                1:0] lq_kind,
    output wire                       lq_last,
    output wire [$clog2(NUM_OPS)-1:0] lq_ent,
    output wire [     `OJV_TAG_W-1:0] lq_tag,
    output wire                       lq_fof,
    output wire [      `OJV_VA_W-1:0] lq_va,
    output wire                       lq_pre,
    output wire [     `OJV_PPN_W-1:0] lq_ppn,
    output wire [                1:0] lq_status,
    output wire [         VLEN/8-1:0] lq_bmask,
    output wire [    `OJV_ELEM_W-1:0] lq_elem,
    output wire [    `OJV_PREG_W-1:0] lq_reg,
    output wire [                3:0] lq_rel,
    output wire [ $clog2(VLEN/8)-1:0] lq_rot,
    output wire [                1:0] lq_eew,
    output wire                       lq_list,
    output wire                       lq_ord,
    output wire [     `OJV_PCS_W-1:0] lq_pieces,
    output wire                       lq_check,

    // Fills of the contiguous engine, the list fill generator and the restore
    input  wire                   c_fl_valid,
    output wire                   c_fl_ready,
    input  wire [ `OJV_TAG_W-1:0] c_fl_tag,
    input  wire [`OJV_PREG_W-1:0] c_fl_reg,
    input  wire [     VLEN/8-1:0] c_fl_bmask,
    input  wire                   lf_fl_valid,
    output wire                   lf_fl_ready,
    input  wire [ `OJV_TAG_W-1:0] lf_fl_tag,
    input  wire [`OJV_PREG_W-1:0] lf_fl_reg,
    input  wire [     VLEN/8-1:0] lf_fl_bmask,
    input  wire                   r_fl_valid,
    output wire                   r_fl_ready,
    input  wire [ `OJV_TAG_W-1:0] r_fl_tag,
    input  wire [`OJV_PREG_W-1:0] r_fl_reg,
    input  wire [     VLEN/8-1:0] r_fl_bmask,
    input  wire [       VLEN-1:0] r_fl_data,

    // Fills to wb
    output wire                   fl_valid,
    input  wire                   fl_ready,
    output wire [ `OJV_TAG_W-1:0] fl_tag,
    output wire [`OJV_PREG_W-1:0] fl_reg,
    output wire [     VLEN/8-1:0] fl_bmask,
    output wire                   fl_restore,
    output wire [       VLEN-1:0] fl_data
);

  localparam LOGB = $clog2(VLEN / 8);

  reg  [NUM_OPS-1:0] check_ent_reg;
  reg  [NUM_OPS-1:0] check_ent_next;

  // Pass routing: list ops are every op but unit-stride without fields,
  // whole-register and mask ops
  wire               nxt_unit;
  wire               nxt_list;
  wire               contig_busy;
  wire               list_busy;
  wire               hold_take;

  assign nxt_unit = nxt_rec[`OJV_OP_MOP] == `OJV_MOP_UNIT;
  assign nxt_list = ~nxt_unit | ((nxt_rec[`OJV_OP_NF] != 3'd0) &
      ((nxt_rec[`OJV_OP_UMOP] == `OJV_UMOP_NORMAL) | (nxt_rec[`OJV_OP_UMOP] == `OJV_UMOP_FOF)));
  assign contig_busy = (setup_count != 3'd0) | walk_busy | c_lq_valid | c_fl_valid;
  assign list_busy = elem_busy | coal_busy | lf_busy | lf_fl_valid;
  assign hold_take = rs_req_valid | rest_busy;
  assign c_nxt_valid = nxt_valid & ~nxt_list & ~list_busy & ~hold_take;
  assign e_pass_valid = nxt_valid & nxt_list & ~contig_busy & ~hold_take;
  assign nxt_take = c_nxt_take | e_pass_take;
  assign e_pass_check = nxt_pass == `OJV_PASS_CHECK;
  assign rest_start_ok = ~contig_busy & ~list_busy;

  // A store entry has at most one pass in the element engine and coalescer at
  // a time, because its perform pass is named only after its check result, so
  // the check flag can be kept by entry
  always @* begin
    check_ent_next = check_ent_reg;
    if (e_pass_take) begin
      check_ent_next[nxt_ent] = (nxt_pass == `OJV_PASS_CHECK);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_ent_reg <= {NUM_OPS{1'b0}};
    end else begin
      check_ent_reg <= check_ent_next;
    end
  end

  assign ps_check = check_ent_reg[ps_ent] & (ps_kind == `OJV_ITEM_STORE);

  // The engines never hold passes at the same time, so their image reads
  // never meet
  assign img_rd_valid = c_img_rd_valid | e_img_rd_valid;
  assign img_rd_ent = c_img_rd_valid ? c_img_rd_ent : e_img_rd_ent;
  assign img_rd_idx = c_img_rd_valid ? c_img_rd_idx : e_img_rd_idx;

  // The restore reads share the element engine's port-A slot; it runs only
  // while no pass is in flight
  assign list_req_valid = rest_busy ? r_pa_req_valid : e_pa_req_valid;
  assign list_req_reg = rest_busy ? r_pa_req_reg : e_pa_req_reg;
  assign e_pa_req_grant = list_req_grant & ~rest_busy;
  assign r_pa_req_grant = list_req_grant & rest_busy;

  // Line stream: at most one source holds an item
  wire k_store;
  wire k_killed;

  assign k_store = (k_lq_kind == `OJV_ITEM_STORE) | (k_lq_kind == `OJV_ITEM_STORE_END);
  assign k_killed = kill_valid & (k_store ? kill_ent[k_lq_ent] : kill_mask[k_lq_tag]);
  assign c_lq_ready = lq_ready;
  assign k_lq_ready = lq_ready & ~c_lq_valid;

  assign lq_valid = c_lq_valid | k_lq_valid;
  assign lq_kind = c_lq_valid ? c_lq_kind : k_lq_kind;
  assign lq_last = c_lq_valid ? c_lq_last : k_lq_last;
  assign lq_ent = c_lq_valid ? c_lq_ent : k_lq_ent;
  assign lq_tag = c_lq_valid ? c_lq_tag : k_lq_tag;
  assign lq_fof = c_lq_valid ? c_lq_fof : k_lq_fof;
  assign lq_va = c_lq_valid ? c_lq_va : k_lq_va;
  assign lq_pre = c_lq_valid & c_lq_pre;
  assign lq_ppn = c_lq_ppn;
  assign lq_status = c_lq_valid ? c_lq_status : `OJV_TLB_OK;
  assign lq_bmask = c_lq_valid ? c_lq_bmask : k_lq_bmask;
  assign lq_elem = c_lq_valid ? c_lq_elem : k_lq_elem;
  assign lq_reg = c_lq_valid ? c_lq_reg : k_lq_reg;
  assign lq_rel = c_lq_valid ? c_lq_rel : 4'd0;
  assign lq_rot = c_lq_valid ? c_lq_rot : {LOGB{1'b0}};
  assign lq_eew = c_lq_valid ? c_lq_eew : 2'd0;
  assign lq_list = ~c_lq_valid & k_lq_valid & k_lq_list;
  assign lq_ord = ~c_lq_valid & k_lq_valid & k_lq_ord;
  assign lq_pieces = c_lq_valid ? {`OJV_PCS_W{1'b0}} : k_lq_pieces;
  assign lq_check = ~c_lq_valid & k_lq_valid & k_lq_check;

  assign pass_done_valid = c_pass_done_valid | (k_lq_valid & k_lq_ready & k_lq_last & ~k_killed);
  assign pass_done_ent = c_pass_done_valid ? c_pass_done_ent : k_lq_ent;

  // Image errors: the engines never read images in the same cycle
  assign agu_err_valid = c_img_err_valid | e_img_err_valid;
  assign agu_err_cause = `OJV_LOG_IMG_DBE;
  assign agu_err_line = {(PA_W - 6) {1'b0}};
  assign agu_err_id_valid = 1'b0;
  assign agu_err_id = 6'd0;

  // Fills: contiguous, list, then restore
  assign c_fl_ready = fl_ready;
  assign lf_fl_ready = fl_ready & ~c_fl_valid;
  assign r_fl_ready = fl_ready & ~c_fl_valid & ~lf_fl_valid;

  assign fl_valid = c_fl_valid | lf_fl_valid | r_fl_valid;
  assign fl_tag = c_fl_valid ? c_fl_tag : lf_fl_valid ? lf_fl_tag : r_fl_tag;
  assign fl_reg = c_fl_valid ? c_fl_reg : lf_fl_valid ? lf_fl_reg : r_fl_reg;
  assign fl_bmask = c_fl_valid ? c_fl_bmask : lf_fl_valid ? lf_fl_bmask : r_fl_bmask;
  assign fl_restore = ~c_fl_valid & ~lf_fl_valid & r_fl_valid;
  assign fl_data = fl_restore ? r_fl_data : {VLEN{1'b1}};

endmodule
