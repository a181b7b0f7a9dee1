// In-order line queue and release of xlat
//
// Looked-up line items wait here in arrival order, with their translation
// state in ojv_xlat_pend, until the head is known. We then release load lines
// to rtrk and store lines to st, close load passes to wb and check passes to
// ord, and write the pages of a check pass to the page list. The first fault of
// a load or check pass drops the pass's later items and aborts the AGU pass.
`include "ojv_defs.vh"

module ojv_xlat_rel #(
    parameter VLEN         = 512,
    parameter NUM_OPS      = 8,
    parameter PA_W         = 48,
    parameter PG_DEPTH     = 1024,
    parameter LINE_DEPTH   = 8,
    parameter MISS_ENTRIES = 8
) (
    input wire clk,
    input wire rst_n,

    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,
    input wire [      NUM_OPS-1:0] kill_ent,

    // Item from the line input register, with its lookup result
    input wire                            push,
    input wire                            push_wait,
    input wire [$clog2(MISS_ENTRIES)-1:0] push_idx,
    input wire [                     1:0] push_status,
    input wire [          `OJV_PPN_W-1:0] push_ppn,
    input wire [                     1:0] push_kind,
    input wire [     $clog2(NUM_OPS)-1:0] push_ent,
    input wire [          `OJV_TAG_W-1:0] push_tag,
    input wire [          `OJV_VPN_W-1:0] push_vpn,
    input wire                            push_check,

    // Payload of an accepted line item that the lookup does not need
    input  wire                                      accept,
    input  wire                                      lq_last,
    input  wire                                      lq_fof,
    input  wire [`OJV_PAGE_OFF_W-$clog2(VLEN/8)-1:0] lq_lidx,
    input  wire [                        VLEN/8-1:0] lq_bmask,
    input  wire [                   `OJV_ELEM_W-1:0] lq_elem,
    input  wire [                   `OJV_PREG_W-1:0] lq_reg,
    input  wire [                               3:0] lq_rel,
    input  wire [                $clog2(VLEN/8)-1:0] lq_rot,
    input  wire [                               1:0] lq_eew,
    input  wire                                      lq_list,
    input  wire                                      lq_ord,
    input  wire [                    `OJV_PCS_W-1:0] lq_pieces,
    output wire                                      full,

    // Resolution broadcast from the miss table
    input  wire                            rsp_valid,
    input  wire [$clog2(MISS_ENTRIES)-1:0] rsp_idx,
    input  wire [                     1:0] rsp_status,
    input  wire [          `OJV_PPN_W-1:0] rsp_ppn,
    output wire [        MISS_ENTRIES-1:0] waiters,

    // Page list of list stores
    input  wire [$clog2(PG_DEPTH)-1:0] pg_base,
    output wire [ $clog2(NUM_OPS)-1:0] pg_ent,
    output reg                         pg_wr_en,
    output wire [$clog2(PG_DEPTH)-1:0] pg_wr_addr,
    output wire [      `OJV_PPN_W-1:0] pg_wr_data,
    output reg                         pg_release,

    output wire                  abort_valid,
    output wire [`OJV_TAG_W-1:0] abort_tag,

    output wire                       pchk_valid,
    output wire [$clog2(NUM_OPS)-1:0] pchk_ent,
    output wire                       pchk_fault,
    output wire [    `OJV_ELEM_W-1:0] pchk_elem,
    output wire [   `OJV_CAUSE_W-1:0] pchk_cause,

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

    output wire head_valid,
    output wire fault_valid
);

  localparam VLENB = VLEN / 8;
  localparam ROT_W = $clog2(VLENB);
  localparam LINE_W = PA_W - ROT_W;
  localparam ENT_W = $clog2(NUM_OPS);
  localparam REL_W = 4;
  localparam LIDX_W = `OJV_PAGE_OFF_W - ROT_W;
  localparam LINE_FULL_W = `OJV_PPN_W + LIDX_W;
  localparam PG_ADDR_W = $clog2(PG_DEPTH);
  localparam LQ_PTR_W = $clog2(LINE_DEPTH);

  // Line input register: payload that the lookup does not need
  reg                        in_line_last_reg;
  reg                        in_line_last_next;
  reg                        in_line_fof_reg;
  reg                        in_line_fof_next;
  reg     [      LIDX_W-1:0] in_line_lidx_reg;
  reg     [      LIDX_W-1:0] in_line_lidx_next;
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

  // Line queue: pointers and translation state
  wire    [    LQ_PTR_W-1:0] line_head;
  wire    [    LQ_PTR_W-1:0] line_tail;
  wire                       line_head_wait;
  wire    [             1:0] line_head_status;
  wire    [  `OJV_PPN_W-1:0] line_head_ppn;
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

  // Pass fault state
  reg                        fault_valid_reg;
  reg                        fault_valid_next;
  wire                       fault_live;
  reg     [  `OJV_TAG_W-1:0] fault_tag_reg;
  reg     [  `OJV_TAG_W-1:0] fault_tag_next;
  reg     [ `OJV_ELEM_W-1:0] fault_elem_reg;
  reg     [ `OJV_ELEM_W-1:0] fault_elem_next;
  reg     [`OJV_CAUSE_W-1:0] fault_cause_reg;
  reg     [`OJV_CAUSE_W-1:0] fault_cause_next;

  // Page list writer, at check-pass release
  reg                        cp_open_reg;
  reg                        cp_open_next;
  reg     [       ENT_W-1:0] cp_ent_reg;
  reg     [       ENT_W-1:0] cp_ent_next;
  reg     [   PG_ADDR_W-1:0] cp_ptr_reg;
  reg     [   PG_ADDR_W-1:0] cp_ptr_next;
  reg     [  `OJV_VPN_W-1:0] cp_vpn_reg;
  reg     [  `OJV_VPN_W-1:0] cp_vpn_next;
  reg                        pchk_pulse;
  reg                        pchk_err;

  // Release stage
  wire    [             1:0] head_kind;
  wire                       head_last;
  wire    [  `OJV_TAG_W-1:0] head_tag;
  wire                       head_is_load;
  wire                       head_check;
  wire    [  `OJV_VPN_W-1:0] head_vpn;
  wire    [`OJV_CAUSE_W-1:0] head_store_cause;
  wire                       head_held;
  wire                       head_kill;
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

  integer                    i;

  // Queued items removed by a kill
  always @* begin
    for (i = 0; i < LINE_DEPTH; i = i + 1) begin
      line_kill[i] = kill_valid &&
          (((line_kind_mem[i] == `OJV_ITEM_LOAD) || (line_kind_mem[i] == `OJV_ITEM_LOAD_END)) ?
           kill_mask[line_tag_mem[i]] : (line_check_mem[i] && kill_ent[line_ent_mem[i]]));
    end
  end

  // Line input register
  always @* begin
    in_line_last_next = in_line_last_reg;
    in_line_fof_next = in_line_fof_reg;
    in_line_lidx_next = in_line_lidx_reg;
    in_line_bmask_next = in_line_bmask_reg;
    in_line_elem_next = in_line_elem_reg;
    in_line_reg_next = in_line_reg_reg;
    in_line_rel_next = in_line_rel_reg;
    in_line_rot_next = in_line_rot_reg;
    in_line_eew_next = in_line_eew_reg;
    in_line_list_next = in_line_list_reg;
    in_line_ord_next = in_line_ord_reg;
    in_line_pieces_next = in_line_pieces_reg;
    if (accept) begin
      in_line_last_next = lq_last;
      in_line_fof_next = lq_fof;
      in_line_lidx_next = lq_lidx;
      in_line_bmask_next = lq_bmask;
      in_line_elem_next = lq_elem;
      in_line_reg_next = lq_reg;
      in_line_rel_next = lq_rel;
      in_line_rot_next = lq_rot;
      in_line_eew_next = lq_eew;
      in_line_list_next = lq_list;
      in_line_ord_next = lq_ord;
      in_line_pieces_next = lq_pieces;
    end
  end

  // Line queue
  ojv_xlat_pend #(
      .DEPTH       (LINE_DEPTH),
      .MISS_ENTRIES(MISS_ENTRIES)
  ) u_line_pend (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_wait  (push_wait),
      .push_idx   (push_idx),
      .push_status(push_status),
      .push_ppn   (push_ppn),
      .pop        (line_pop),
      .kill_items (line_kill),
      .rsp_valid  (rsp_valid),
      .rsp_idx    (rsp_idx),
      .rsp_status (rsp_status),
      .rsp_ppn    (rsp_ppn),
      .head       (line_head),
      .tail       (line_tail),
      .full       (full),
      .head_valid (head_valid),
      .head_held  (head_held),
      .head_wait  (line_head_wait),
      .head_status(line_head_status),
      .head_ppn   (line_head_ppn),
      .waiters    (waiters)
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
  assign head_kill = kill_valid && (head_is_load ? kill_mask[head_tag] :
      (head_check && kill_ent[line_ent_mem[line_head]]));
  assign fault_live = fault_valid_reg && !(kill_valid && kill_mask[fault_tag_reg]);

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
    fault_valid_next = fault_live;
    fault_tag_next   = fault_tag_reg;
    fault_elem_next  = fault_elem_reg;
    fault_cause_next = fault_cause_reg;

    if (head_valid && !head_held) begin
      line_pop = 1'b1;
    end else if (head_held && head_drop) begin
      line_pop = 1'b1;
      if (head_last) begin
        end_pulse        = !head_check;
        pchk_pulse       = head_check;
        end_err          = !head_check;
        pchk_err         = head_check;
        fault_valid_next = 1'b0;
      end
    end else if (head_held) begin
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

    // A kill of the head in this cycle pops it and clears every valid and
    // fault update above. We apply it last to keep the kill off the byte mask
    // and fault fields, which may then be nonzero while their valid is low.
    if (head_held && head_kill) begin
      line_pop         = 1'b1;
      pg_wr_en         = 1'b0;
      pchk_pulse       = 1'b0;
      pg_release       = 1'b0;
      ld_offer         = 1'b0;
      sl_offer         = 1'b0;
      abort_pulse      = 1'b0;
      end_pulse        = 1'b0;
      fault_valid_next = fault_live;
      fault_tag_next   = fault_tag_reg;
      fault_elem_next  = fault_elem_reg;
      fault_cause_next = fault_cause_reg;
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
      cp_ptr_next  = cp_open_reg ? (cp_ptr_reg + 1'b1) : pg_base;
      cp_vpn_next  = head_vpn;
    end
    if (pchk_pulse) begin
      cp_open_next = 1'b0;
    end
  end

  // Registers
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_valid_reg <= 1'b0;
      cp_open_reg     <= 1'b0;
    end else begin
      fault_valid_reg <= fault_valid_next;
      cp_open_reg     <= cp_open_next;
    end
    in_line_last_reg   <= in_line_last_next;
    in_line_fof_reg    <= in_line_fof_next;
    in_line_lidx_reg   <= in_line_lidx_next;
    in_line_bmask_reg  <= in_line_bmask_next;
    in_line_elem_reg   <= in_line_elem_next;
    in_line_reg_reg    <= in_line_reg_next;
    in_line_rel_reg    <= in_line_rel_next;
    in_line_rot_reg    <= in_line_rot_next;
    in_line_eew_reg    <= in_line_eew_next;
    in_line_list_reg   <= in_line_list_next;
    in_line_ord_reg    <= in_line_ord_next;
    in_line_pieces_reg <= in_line_pieces_next;
    fault_tag_reg      <= fault_tag_next;
    fault_elem_reg     <= fault_elem_next;
    fault_cause_reg    <= fault_cause_next;
    cp_ent_reg         <= cp_ent_next;
    cp_ptr_reg         <= cp_ptr_next;
    cp_vpn_reg         <= cp_vpn_next;
  end

  // Queue payload storage, not reset
  always @(posedge clk) begin
    if (push) begin
      line_kind_mem[line_tail] <= push_kind;
      line_last_mem[line_tail] <= in_line_last_reg;
      line_ent_mem[line_tail] <= push_ent;
      line_tag_mem[line_tail] <= push_tag;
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
      line_check_mem[line_tail] <= push_check;
      line_vpn_mem[line_tail] <= push_vpn;
    end
  end

  // Outputs
  assign pg_ent = line_ent_mem[line_head];
  assign pg_wr_addr = cp_ptr_next;
  assign pg_wr_data = line_head_ppn;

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

  assign fault_valid = fault_valid_reg;

endmodule
