// Dispatch queue, op decode and tag table
//
// We queue micro-ops raw as they are accepted, decode the queue head in a
// stage of its own, and hand legal ops with work to ord in dispatch order.
// Illegal ops and ops with nothing to do complete from the same stage. Per tag
// we keep a held bit and a 7-bit dispatch sequence number, which turns a kill
// of one tag into the set of every op accepted at or after it.
`include "ojv_defs.vh"

module ojv_disp #(
    parameter QUEUE_DEPTH = 8,
    parameter VLEN        = 512
) (
    input wire clk,
    input wire rst_n,

    // Dispatch
    input  wire                   s_disp_valid,
    output wire                   s_disp_ready,
    input  wire [ `OJV_TAG_W-1:0] s_disp_tag,
    input  wire                   s_disp_store,
    input  wire [            1:0] s_disp_mop,
    input  wire [            4:0] s_disp_umop,
    input  wire [            2:0] s_disp_nf,
    input  wire [            2:0] s_disp_width,
    input  wire                   s_disp_vm,
    input  wire [            7:0] s_disp_vtype,
    input  wire                   s_disp_vill,
    input  wire [`OJV_ELEM_W-1:0] s_disp_vl,
    input  wire [`OJV_ELEM_W-1:0] s_disp_vstart,
    input  wire [  `OJV_VA_W-1:0] s_disp_base,
    input  wire [  `OJV_VA_W-1:0] s_disp_stride,
    input  wire [`OJV_PREG_W-1:0] s_disp_vd,
    input  wire [`OJV_PREG_W-1:0] s_disp_vs2,
    input  wire [`OJV_PREG_W-1:0] s_disp_vmask,
    input  wire [`OJV_PREG_W-1:0] s_disp_vdold,

    // Commit and kill from the core
    input wire                  commit_valid,
    input wire [`OJV_TAG_W-1:0] commit_tag,
    input wire                  kill_in_valid,
    input wire [`OJV_TAG_W-1:0] kill_in_tag,

    // Kill broadcast
    output wire                     kill_valid,
    output wire [`OJV_NUM_TAGS-1:0] kill_mask,

    // Tags killed in this cycle, for the completion arbiter
    output wire [`OJV_NUM_TAGS-1:0] kill_now,

    // Ops to ord
    output wire                 op_valid,
    input  wire                 op_ready,
    output wire [`OJV_OP_W-1:0] op_rec,

    // Completions of illegal ops and no-ops
    output wire                    cpl_valid,
    input  wire                    cpl_ready,
    output wire [  `OJV_TAG_W-1:0] cpl_tag,
    output wire                    cpl_trap,
    output wire [`OJV_CAUSE_W-1:0] cpl_cause,
    output wire [ `OJV_ELEM_W-1:0] cpl_vstart,

    output wire idle
);

  localparam PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam NUM_TAGS = `OJV_NUM_TAGS;
  localparam TAG_W = `OJV_TAG_W;
  localparam SEQ_W = `OJV_SEQ_W;
  localparam ELEM_W = `OJV_ELEM_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam VA_W = `OJV_VA_W;
  localparam OP_W = `OJV_OP_W;
  localparam VLENB_LOG = $clog2(VLEN / 8);
  localparam RAW_W = TAG_W + SEQ_W + 1 + 2 + 5 + 3 + 3 + 1 + 8 + 1 + 2 * ELEM_W + 2 * VA_W + 4 * PREG_W;

  // Queue in flops, oldest at head
  reg     [      RAW_W-1:0] queue_reg        [0:QUEUE_DEPTH-1];
  reg     [QUEUE_DEPTH-1:0] q_valid_reg;
  reg     [QUEUE_DEPTH-1:0] q_valid_next;
  reg     [      PTR_W-1:0] q_head_reg;
  reg     [      PTR_W-1:0] q_head_next;
  reg     [      PTR_W-1:0] q_tail_reg;
  reg     [      PTR_W-1:0] q_tail_next;
  reg     [      PTR_W-1:0] q_write_ptr;
  reg     [QUEUE_DEPTH-1:0] q_alive;
  reg     [      CNT_W-1:0] q_survivors;

  // Decode stage
  reg                       out_valid_reg;
  reg                       out_valid_next;
  reg                       out_work_reg;
  reg                       out_work_next;
  reg                       out_illegal_reg;
  reg                       out_illegal_next;
  reg     [       OP_W-1:0] out_rec_reg;
  reg     [       OP_W-1:0] out_rec_next;

  // Tag table
  reg     [   NUM_TAGS-1:0] held_reg;
  reg     [   NUM_TAGS-1:0] held_next;
  reg     [      SEQ_W-1:0] seq_reg          [   0:NUM_TAGS-1];
  reg     [      SEQ_W-1:0] seq_ctr_reg;
  reg     [      SEQ_W-1:0] seq_ctr_next;
  reg                       kill_valid_reg;
  reg                       kill_valid_next;
  reg     [   NUM_TAGS-1:0] kill_mask_reg;
  reg     [   NUM_TAGS-1:0] kill_mask_next;

  wire                      push;
  wire                      pop;
  wire                      kill_on_push;
  wire                      kill_on_held;
  wire                      kill_hit;
  wire    [      SEQ_W-1:0] kill_seq;
  wire    [   NUM_TAGS-1:0] push_onehot;
  wire    [   NUM_TAGS-1:0] commit_onehot;
  wire    [      RAW_W-1:0] push_raw;
  wire    [      RAW_W-1:0] head_raw;
  wire                      head_killed;
  wire                      out_killed;
  wire                      out_leave;
  wire                      out_free;

  reg     [      SEQ_W-1:0] seq_diff;
  reg     [   NUM_TAGS-1:0] kill_now_mask;

  integer                   i;

  function [PTR_W-1:0] wrap_add;
    input [PTR_W-1:0] ptr;
    input [CNT_W-1:0] step;
    reg [CNT_W:0] sum;
    begin
      sum = {{(CNT_W + 1 - PTR_W) {1'b0}}, ptr} + {1'b0, step};
      if (sum >= QUEUE_DEPTH) begin
        sum = sum - QUEUE_DEPTH;
      end
      wrap_add = sum[PTR_W-1:0];
    end
  endfunction

  // Acceptance
  assign s_disp_ready = rst_n && !(&q_valid_reg);
  assign push = s_disp_valid && s_disp_ready;
  assign push_onehot = {{(NUM_TAGS - 1) {1'b0}}, push} << s_disp_tag;
  assign commit_onehot = {{(NUM_TAGS - 1) {1'b0}}, commit_valid} << commit_tag;

  assign push_raw = {
    s_disp_tag,
    seq_ctr_reg,
    s_disp_store,
    s_disp_mop,
    s_disp_umop,
    s_disp_nf,
    s_disp_width,
    s_disp_vm,
    s_disp_vtype,
    s_disp_vill,
    s_disp_vl,
    s_disp_vstart,
    s_disp_base,
    s_disp_stride,
    s_disp_vd,
    s_disp_vs2,
    s_disp_vmask,
    s_disp_vdold
  };

  // Kill set of this cycle
  //
  // The op being accepted counts as held. A kill that names it removes it
  // alone, because every held op is older. Its tag may still be held by an op
  // committed in this cycle, which the core never kills, so the new op wins.
  assign kill_on_push = kill_in_valid && push && (s_disp_tag == kill_in_tag);
  assign kill_on_held = kill_in_valid && held_reg[kill_in_tag] && !kill_on_push;
  assign kill_hit = kill_on_push || kill_on_held;
  assign kill_seq = seq_reg[kill_in_tag];

  // A held tag is at or after the killed one when its wrapping distance is
  // below 64. This holds because we rewind the counter on every kill, so the
  // held tags always carry consecutive numbers.
  always @* begin
    for (i = 0; i < NUM_TAGS; i = i + 1) begin
      seq_diff = seq_reg[i] - kill_seq;
      kill_now_mask[i] = (kill_on_held && held_reg[i] && !seq_diff[SEQ_W-1]) || (kill_hit && push_onehot[i]);
    end
  end

  // The counter rewinds to the killed op's number, which for the op being
  // accepted is the present count.
  always @* begin
    held_next = (held_reg & ~commit_onehot & ~kill_now_mask) | (push_onehot & ~kill_now_mask);
    if (kill_on_held) begin
      seq_ctr_next = kill_seq;
    end else if (kill_on_push) begin
      seq_ctr_next = seq_ctr_reg;
    end else begin
      seq_ctr_next = seq_ctr_reg + {{(SEQ_W - 1) {1'b0}}, push};
    end
    kill_valid_next = kill_hit;
    kill_mask_next  = kill_now_mask;
  end

  assign kill_valid = kill_valid_reg;
  assign kill_mask  = kill_mask_reg;
  assign kill_now   = kill_now_mask;

  // Queue head
  assign head_raw   = queue_reg[q_head_reg];

  wire [ TAG_W-1:0] h_tag;
  wire [ SEQ_W-1:0] h_seq;
  wire              h_store;
  wire [       1:0] h_mop;
  wire [       4:0] h_umop;
  wire [       2:0] h_nf;
  wire [       2:0] h_width;
  wire              h_vm;
  wire [       7:0] h_vtype;
  wire              h_vill;
  wire [ELEM_W-1:0] h_vl;
  wire [ELEM_W-1:0] h_vstart;
  wire [  VA_W-1:0] h_base;
  wire [  VA_W-1:0] h_stride;
  wire [PREG_W-1:0] h_vd;
  wire [PREG_W-1:0] h_vs2;
  wire [PREG_W-1:0] h_vmask;
  wire [PREG_W-1:0] h_vdold;

  assign {h_tag, h_seq, h_store, h_mop, h_umop, h_nf, h_width, h_vm, h_vtype, h_vill, h_vl,
          h_vstart, h_base, h_stride, h_vd, h_vs2, h_vmask, h_vdold} = head_raw;

  // Kill in the queue and the decode stage
  assign head_killed = kill_valid_reg && kill_mask_reg[h_tag];
  assign out_killed = kill_valid_reg && kill_mask_reg[out_rec_reg[`OJV_OP_TAG]];

  // Killed ops are always the youngest, so the survivors stay at the head and
  // the tail moves back to just behind them.
  always @* begin
    q_survivors = {CNT_W{1'b0}};
    for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
      q_alive[i]  = q_valid_reg[i] && !(kill_valid_reg && kill_mask_reg[queue_reg[i][RAW_W-1-:TAG_W]]);
      q_survivors = q_survivors + {{(CNT_W - 1) {1'b0}}, q_alive[i]};
    end
  end

  // Decode
  wire              is_unit;
  wire              is_indexed;
  wire              is_list;
  wire              umop_normal;
  wire              umop_whole;
  wire              umop_mask;
  wire              umop_fof;
  wire              umop_ok;
  wire              ignores_vtype;
  wire [       1:0] sew_log;
  wire [       2:0] lmul_log;
  wire              width_ok;
  wire              sew_ok;
  wire              lmul_ok;
  wire              vtype_ok;
  wire              whole_ok;
  wire              mask_ok;
  wire              group_ok;
  wire              legal;
  wire              noop;
  wire [       3:0] fields;
  wire [       4:0] emul_log;
  wire [       4:0] iemul_log;
  wire              emul_ok;
  wire              iemul_ok;
  wire [       1:0] demul_frac;
  wire [       1:0] iemul;
  wire [       6:0] nregs_seg;
  wire              nregs_ok;
  wire [       3:0] iregs;
  wire              index_ok;
  wire [ELEM_W-1:0] evl_whole;
  wire [ELEM_W-1:0] evl_mask;

  reg  [       1:0] width_log;
  reg  [       1:0] eew;
  reg  [       1:0] demul;
  reg  [       3:0] nregs;
  reg  [ELEM_W-1:0] evl;
  reg  [       1:0] umop_dec;

  assign is_unit = (h_mop == `OJV_MOP_UNIT);
  assign is_indexed = h_mop[0];
  assign is_list = !is_unit || ((h_nf != 3'd0) && !umop_whole);
  assign umop_normal = is_unit && (h_umop == `OJV_UMOP_RAW_UNIT);
  assign umop_whole = is_unit && (h_umop == `OJV_UMOP_RAW_WHOLE);
  assign umop_mask = is_unit && (h_umop == `OJV_UMOP_RAW_MASK);
  assign umop_fof = is_unit && (h_umop == `OJV_UMOP_RAW_FOF);
  assign umop_ok = !is_unit || umop_normal || umop_whole || umop_mask || (umop_fof && !h_store);
  assign ignores_vtype = umop_whole || umop_mask;

  always @* begin
    case (h_width)
      3'd5:    width_log = 2'd1;
      3'd6:    width_log = 2'd2;
      3'd7:    width_log = 2'd3;
      default: width_log = 2'd0;
    endcase
  end

  assign width_ok = (h_width == 3'd0) || (h_width >= 3'd5);
  assign sew_log = h_vtype[4:3];
  assign sew_ok = !h_vtype[5];
  assign lmul_log = h_vtype[2:0];
  assign lmul_ok = (lmul_log != 3'd4);

  // EMUL as log2 in five-bit two's complement, legal from -3 to 3
  assign emul_log = {3'b000, is_indexed ? sew_log : width_log} - {3'b000, sew_log} +
                    {{2{lmul_log[2]}}, lmul_log};
  assign iemul_log = {3'b000, width_log} - {3'b000, sew_log} + {{2{lmul_log[2]}}, lmul_log};
  assign emul_ok = (emul_log[4:2] == 3'b000) || (emul_log[4:2] == 3'b111 && emul_log[1:0] != 2'b00);
  assign iemul_ok = (iemul_log[4:2] == 3'b000) || (iemul_log[4:2] == 3'b111 && iemul_log[1:0] != 2'b00);
  assign demul_frac = emul_log[4] ? 2'd0 : emul_log[1:0];
  assign iemul = iemul_log[4] ? 2'd0 : iemul_log[1:0];

  assign fields = {1'b0, h_nf} + 4'd1;
  assign nregs_seg = {3'b000, fields} << demul_frac;
  assign nregs_ok = (nregs_seg <= 7'd8);

  // Index group, for indexed ops
  assign iregs = 4'd1 << iemul;
  assign index_ok = iemul_ok && ((h_vs2 & {3'b000, iregs - 4'd1}) == {PREG_W{1'b0}}) &&
                    ({1'b0, h_vs2} + {4'b0000, iregs} <= 8'd128);

  assign vtype_ok = ignores_vtype ||
                    (!h_vill && lmul_ok && sew_ok && emul_ok && nregs_ok && (!is_indexed || index_ok));
  assign whole_ok = !umop_whole || (h_vm && (h_nf == 3'd0 || h_nf == 3'd1 || h_nf == 3'd3 || h_nf == 3'd7));
  assign mask_ok = !umop_mask || (h_vm && h_nf == 3'd0 && h_width == 3'd0);

  always @* begin
    if (umop_whole) begin
      case (h_nf)
        3'd1:    demul = 2'd1;
        3'd3:    demul = 2'd2;
        3'd7:    demul = 2'd3;
        default: demul = 2'd0;
      endcase
      nregs = fields;
    end else if (umop_mask) begin
      demul = 2'd0;
      nregs = 4'd1;
    end else begin
      demul = demul_frac;
      nregs = nregs_seg[3:0];
    end
  end

  // The data group is aligned to its registers per field, and a whole-register
  // group, a power of two, to its full size
  assign group_ok = ((h_vd & ((7'd1 << demul) - 7'd1)) == {PREG_W{1'b0}}) &&
                    ({1'b0, h_vd} + {4'b0000, nregs} <= 8'd128);

  assign legal = umop_ok && width_ok && vtype_ok && whole_ok && mask_ok && group_ok;

  // Element counts
  assign evl_mask = {3'b000, h_vl[ELEM_W-1:3]} + {{(ELEM_W - 1) {1'b0}}, |h_vl[2:0]};
  assign evl_whole = ({{(ELEM_W - 4) {1'b0}}, fields} << VLENB_LOG) >> width_log;

  always @* begin
    if (umop_mask) begin
      eew = 2'd0;
      evl = evl_mask;
    end else if (umop_whole) begin
      eew = width_log;
      evl = evl_whole;
    end else begin
      eew = is_indexed ? sew_log : width_log;
      evl = h_vl;
    end
  end

  assign noop = (evl == {ELEM_W{1'b0}}) || (h_vstart >= evl);

  always @* begin
    if (umop_whole) umop_dec = `OJV_UMOP_WHOLE;
    else if (umop_mask) umop_dec = `OJV_UMOP_MASK;
    else if (umop_fof) umop_dec = `OJV_UMOP_FOF;
    else umop_dec = `OJV_UMOP_NORMAL;
  end

  // Decode stage and its exits
  assign op_valid = out_valid_reg && out_work_reg && !out_killed;
  assign cpl_valid = out_valid_reg && !out_work_reg && !out_killed;
  assign out_leave = (op_valid && op_ready) || (cpl_valid && cpl_ready);
  assign out_free = !out_valid_reg || out_leave || out_killed;
  assign pop = q_valid_reg[q_head_reg] && !head_killed && out_free;

  assign op_rec = out_rec_reg;
  assign cpl_tag = out_rec_reg[`OJV_OP_TAG];
  assign cpl_trap = out_illegal_reg;
  assign cpl_cause = `OJV_CAUSE_ILLEGAL;
  assign cpl_vstart = out_illegal_reg ? out_rec_reg[`OJV_OP_VSTART] : {ELEM_W{1'b0}};

  // A whole-register op goes out as one field (NF 0) of 1 to 8 registers
  always @* begin
    out_valid_next   = out_valid_reg && !out_free;
    out_work_next    = out_work_reg;
    out_illegal_next = out_illegal_reg;
    out_rec_next     = out_rec_reg;
    if (pop) begin
      out_valid_next = 1'b1;
      out_work_next = legal && !noop;
      out_illegal_next = !legal;
      out_rec_next = {OP_W{1'b0}};
      out_rec_next[`OJV_OP_TAG] = h_tag;
      out_rec_next[`OJV_OP_SEQ] = h_seq;
      out_rec_next[`OJV_OP_STORE] = h_store;
      out_rec_next[`OJV_OP_MOP] = h_mop;
      out_rec_next[`OJV_OP_UMOP] = umop_dec;
      out_rec_next[`OJV_OP_NF] = umop_whole ? 3'd0 : h_nf;
      out_rec_next[`OJV_OP_EEW] = eew;
      out_rec_next[`OJV_OP_IEEW] = is_indexed ? width_log : 2'd0;
      out_rec_next[`OJV_OP_DEMUL] = demul;
      out_rec_next[`OJV_OP_IEMUL] = is_indexed ? iemul : 2'd0;
      out_rec_next[`OJV_OP_VM] = h_vm;
      out_rec_next[`OJV_OP_VTA] = umop_mask || (!umop_whole && h_vtype[6]);
      out_rec_next[`OJV_OP_VMA] = !ignores_vtype && h_vtype[7];
      out_rec_next[`OJV_OP_EVL] = evl;
      out_rec_next[`OJV_OP_VL] = h_vl;
      out_rec_next[`OJV_OP_VSTART] = h_vstart;
      out_rec_next[`OJV_OP_BASE] = h_base;
      out_rec_next[`OJV_OP_STRIDE] = h_stride;
      out_rec_next[`OJV_OP_VD] = h_vd;
      out_rec_next[`OJV_OP_VS2] = h_vs2;
      out_rec_next[`OJV_OP_VMASK] = h_vmask;
      out_rec_next[`OJV_OP_VDOLD] = h_vdold;
      out_rec_next[`OJV_OP_NREGS] = nregs;
      out_rec_next[`OJV_OP_NIMG] = (is_indexed ? iregs : 4'd0) + {3'b000, h_store && !h_vm};
      out_rec_next[`OJV_OP_PGRES]  = (is_list && h_store) ? ({7'd0, nregs} << (3'd7 - {1'b0, eew})) : 11'd0;
    end
  end

  // Queue pointers
  always @* begin
    q_write_ptr  = kill_valid_reg ? wrap_add(q_head_reg, q_survivors) : q_tail_reg;
    q_valid_next = q_alive;
    q_head_next  = q_head_reg;
    if (pop) begin
      q_valid_next[q_head_reg] = 1'b0;
      q_head_next = wrap_add(q_head_reg, {{(CNT_W - 1) {1'b0}}, 1'b1});
    end
    q_tail_next = q_write_ptr;
    if (push) begin
      q_valid_next[q_write_ptr] = 1'b1;
      q_tail_next = wrap_add(q_write_ptr, {{(CNT_W - 1) {1'b0}}, 1'b1});
    end
  end

  assign idle = !(|q_valid_reg) && !out_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      q_valid_reg     <= {QUEUE_DEPTH{1'b0}};
      q_head_reg      <= {PTR_W{1'b0}};
      q_tail_reg      <= {PTR_W{1'b0}};
      out_valid_reg   <= 1'b0;
      out_work_reg    <= 1'b0;
      out_illegal_reg <= 1'b0;
      held_reg        <= {NUM_TAGS{1'b0}};
      seq_ctr_reg     <= {SEQ_W{1'b0}};
      kill_valid_reg  <= 1'b0;
      kill_mask_reg   <= {NUM_TAGS{1'b0}};
    end else begin
      q_valid_reg     <= q_valid_next;
      q_head_reg      <= q_head_next;
      q_tail_reg      <= q_tail_next;
      out_valid_reg   <= out_valid_next;
      out_work_reg    <= out_work_next;
      out_illegal_reg <= out_illegal_next;
      held_reg        <= held_next;
      seq_ctr_reg     <= seq_ctr_next;
      kill_valid_reg  <= kill_valid_next;
      kill_mask_reg   <= kill_mask_next;
    end
  end

  // Payloads, not reset: each is read only under its valid or held bit
  always @(posedge clk) begin
    out_rec_reg <= out_rec_next;
    if (push) begin
      queue_reg[q_write_ptr] <= push_raw;
      seq_reg[s_disp_tag]    <= seq_ctr_reg;
    end
  end

endmodule
