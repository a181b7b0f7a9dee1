// Bound assertions for ojv_disp
`include "ojv_defs.vh"

module ojv_disp_chk #(
    parameter QUEUE_DEPTH = 8,
    parameter VLEN        = 512
) (
    input wire clk,
    input wire rst_n,

    input wire                   s_disp_valid,
    input wire                   s_disp_ready,
    input wire [ `OJV_TAG_W-1:0] s_disp_tag,
    input wire                   s_disp_store,
    input wire [            1:0] s_disp_mop,
    input wire [            4:0] s_disp_umop,
    input wire [            2:0] s_disp_nf,
    input wire [            2:0] s_disp_width,
    input wire                   s_disp_vm,
    input wire [            7:0] s_disp_vtype,
    input wire                   s_disp_vill,
    input wire [`OJV_ELEM_W-1:0] s_disp_vl,
    input wire [`OJV_ELEM_W-1:0] s_disp_vstart,
    input wire [  `OJV_VA_W-1:0] s_disp_base,
    input wire [  `OJV_VA_W-1:0] s_disp_stride,
    input wire [`OJV_PREG_W-1:0] s_disp_vd,
    input wire [`OJV_PREG_W-1:0] s_disp_vs2,
    input wire [`OJV_PREG_W-1:0] s_disp_vmask,
    input wire [`OJV_PREG_W-1:0] s_disp_vdold,

    input wire                  commit_valid,
    input wire [`OJV_TAG_W-1:0] commit_tag,
    input wire                  kill_in_valid,
    input wire [`OJV_TAG_W-1:0] kill_in_tag,

    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,
    input wire [`OJV_NUM_TAGS-1:0] kill_now_mask,

    input wire                 op_valid,
    input wire                 op_ready,
    input wire [`OJV_OP_W-1:0] op_rec,

    input wire                    cpl_valid,
    input wire                    cpl_ready,
    input wire [  `OJV_TAG_W-1:0] cpl_tag,
    input wire                    cpl_trap,
    input wire [`OJV_CAUSE_W-1:0] cpl_cause,
    input wire [ `OJV_ELEM_W-1:0] cpl_vstart,

    input wire idle,

    // Internal state
    input wire [                                QUEUE_DEPTH-1:0] q_valid,
    input wire [                      $clog2(QUEUE_DEPTH+1)-1:0] q_survivors,
    input wire                                                   q_push,
    input wire                                                   q_pop,
    input wire [(QUEUE_DEPTH > 1 ? $clog2(QUEUE_DEPTH) : 1)-1:0] q_head,
    input wire                                                   out_valid,
    input wire [                              `OJV_NUM_TAGS-1:0] held
);

  localparam VLENB = VLEN / 8;

  wire [`OJV_TAG_W-1:0] op_tag = op_rec[`OJV_OP_TAG];
  wire [`OJV_SEQ_W-1:0] op_seq = op_rec[`OJV_OP_SEQ];
  wire [1:0] op_umop = op_rec[`OJV_OP_UMOP];
  wire [1:0] op_eew = op_rec[`OJV_OP_EEW];
  wire [`OJV_ELEM_W-1:0] op_evl = op_rec[`OJV_OP_EVL];
  wire [`OJV_ELEM_W-1:0] op_vl = op_rec[`OJV_OP_VL];
  wire [`OJV_ELEM_W-1:0] op_vstart = op_rec[`OJV_OP_VSTART];
  wire [`OJV_PREG_W-1:0] op_vd = op_rec[`OJV_OP_VD];
  wire [3:0] op_nregs = op_rec[`OJV_OP_NREGS];
  wire [3:0] op_regs_per_field = 4'd1 << op_rec[`OJV_OP_DEMUL];
  wire op_store = op_rec[`OJV_OP_STORE];
  wire op_vm = op_rec[`OJV_OP_VM];

  wire op_fire = op_valid && op_ready;
  // The op accepted in the kill cycle is held for the kill's lookup
  wire kill_push = kill_in_valid && q_push && s_disp_tag == kill_in_tag;
  wire kill_hit = kill_push || (kill_in_valid && held[kill_in_tag]);
  wire cpl_fire = cpl_valid && cpl_ready;
  wire [`OJV_NUM_TAGS-1:0] push_onehot = q_push ? (64'd1 << s_disp_tag) : 64'd0;

  // Reset: outputs quiet from the first reset edge on. A flop remembers that
  // edge, because $past has no history in the first cycle of a run.
  logic reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= !rst_n;

  assert property (@(posedge clk) !rst_n |-> !s_disp_ready);
  assert property (@(posedge clk) !rst_n && reset_seen |-> !op_valid && !cpl_valid && !kill_valid);

  // Handshakes hold until taken or killed
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && !op_ready |=> (op_valid && $stable(
      op_rec
  )) || (kill_valid && kill_mask[$past(
      op_tag
  )]));
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && !cpl_ready |=>
          (cpl_valid && $stable(
      {cpl_tag, cpl_trap, cpl_cause, cpl_vstart}
  )) || (kill_valid && kill_mask[$past(
      cpl_tag
  )]));
  assert property (@(posedge clk) disable iff (!rst_n) !(op_valid && cpl_valid));

  // Nothing leaves for a tag removed by the kill of the previous cycle
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid && op_valid |-> !kill_mask[op_tag]);
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid && cpl_valid |-> !kill_mask[cpl_tag]);
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> held[op_tag]);
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> held[cpl_tag]);

  // Queue never overflows or underflows
  assert property (@(posedge clk) disable iff (!rst_n) q_push == (s_disp_valid && s_disp_ready));
  assert property (@(posedge clk) disable iff (!rst_n) q_push |-> !(&q_valid));
  assert property (@(posedge clk) disable iff (!rst_n) q_pop |-> q_valid[q_head]);
  assert property (@(posedge clk) disable iff (!rst_n) s_disp_ready == !(&q_valid));
  assert property (@(posedge clk) disable iff (!rst_n) idle == (q_valid == '0 && !out_valid));

  // Kill broadcast
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid == $past(kill_hit));
  assert property (@(posedge clk) disable iff (!rst_n) kill_mask == $past(kill_now_mask));
  assert property (@(posedge clk) disable iff (!rst_n) !kill_in_valid |-> kill_now_mask == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      (kill_now_mask & ~(held | push_onehot)) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_in_valid && held[kill_in_tag] |-> kill_now_mask[kill_in_tag]);
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_in_valid && held[kill_in_tag] && q_push |-> kill_now_mask[s_disp_tag]);
  assert property (@(posedge clk) disable iff (!rst_n) kill_push |-> kill_now_mask == push_onehot);
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid |-> (held & kill_mask) == '0);

  // A kill that empties the queue frees it for the next cycle
  generate
    if (QUEUE_DEPTH > 1) begin : g_refill
      assert property (@(posedge clk) disable iff (!rst_n)
          kill_valid && q_survivors == '0 |=> s_disp_ready);
    end
  endgenerate

  // Ops leave in dispatch order, so sequence numbers run on between kills.
  // Both exits share the decode stage, so op_rec names the leaving op either
  // way.
  reg                  order_known_reg;
  reg [`OJV_SEQ_W-1:0] order_next_seq_reg;
  always @(posedge clk) begin
    if (!rst_n || kill_valid) begin
      order_known_reg <= 1'b0;
    end else if (op_fire || cpl_fire) begin
      order_known_reg    <= 1'b1;
      order_next_seq_reg <= op_seq + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (op_fire || cpl_fire) && order_known_reg && !kill_valid |-> op_seq == order_next_seq_reg);

  // Record of a performed op: page-list reservation of list stores
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid |-> op_rec[`OJV_OP_PGRES] ==
          ((op_store && op_umop != `OJV_UMOP_WHOLE &&
            (op_rec[`OJV_OP_MOP] != `OJV_MOP_UNIT || op_rec[`OJV_OP_NF] != 3'd0)) ?
               {7'd0, op_nregs} << (3'd7 - op_eew) : 11'd0));
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid |-> op_evl != '0 && op_vstart < op_evl);
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid |-> op_nregs >= 4'd1 && op_nregs <= 4'd8 && {1'b0, op_vd} + {4'd0, op_nregs} <= 8'd128);
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid |-> (op_vd & {3'd0, op_regs_per_field - 4'd1}) == '0);
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_rec[`OJV_OP_MOP] == `OJV_MOP_UNIT |->
      op_rec[`OJV_OP_NIMG] == {3'b000, op_store && !op_vm});
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_umop == `OJV_UMOP_MASK |->
          op_eew == 2'd0 && op_nregs == 4'd1 && op_rec[`OJV_OP_VTA] && op_vm &&
          op_evl == (op_vl + 10'd7) >> 3);
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_umop == `OJV_UMOP_WHOLE |->
          op_vm && op_regs_per_field == op_nregs &&
          op_evl == ((op_nregs * VLENB) >> op_eew));
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && (op_umop == `OJV_UMOP_NORMAL || op_umop == `OJV_UMOP_FOF) |->
          op_evl == op_vl && op_nregs == op_regs_per_field * ({1'b0, op_rec[`OJV_OP_NF]} + 4'd1));
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && op_umop == `OJV_UMOP_FOF |-> !op_store);

  // Completions from here are illegal-instruction traps or plain done
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_valid && cpl_trap |-> cpl_cause == `OJV_CAUSE_ILLEGAL);
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_trap |-> cpl_vstart == '0);

  // Reference decode of every accepted op, written with plain integer
  // arithmetic, and an in-order model of the ops still inside the unit
  typedef struct {
    logic [`OJV_TAG_W-1:0]  tag;
    logic                   store;
    logic                   illegal;
    logic                   noop;
    logic                   vta;
    logic                   vma;
    int                     evl;
    int                     nregs;
    int                     eew_log;
    logic [`OJV_ELEM_W-1:0] vl;
    logic [`OJV_ELEM_W-1:0] vstart;
    logic [`OJV_VA_W-1:0]   base;
    logic [`OJV_VA_W-1:0]   stride;
    logic [`OJV_PREG_W-1:0] vd;
    logic [`OJV_PREG_W-1:0] vs2;
    logic [`OJV_PREG_W-1:0] vmask;
    logic [`OJV_PREG_W-1:0] vdold;
  } ref_op_t;

  ref_op_t ref_q[$];

  function automatic ref_op_t ref_decode();
    ref_op_t r;
    int eew_bytes;
    int sew_bytes;
    int lmul_x8;
    int emul_x8;
    int regs;
    int fields;
    int data_bytes;
    int iemul_x8;
    int iregs;
    logic legal;
    legal = 1'b1;
    fields = int'(s_disp_nf) + 1;
    r.tag = s_disp_tag;
    r.store = s_disp_store;
    r.vl = s_disp_vl;
    r.vstart = s_disp_vstart;
    r.base = s_disp_base;
    r.stride = s_disp_stride;
    r.vd = s_disp_vd;
    r.vs2 = s_disp_vs2;
    r.vmask = s_disp_vmask;
    r.vdold = s_disp_vdold;
    r.evl = 0;
    r.nregs = 1;
    r.vta = s_disp_vtype[6];
    r.vma = s_disp_vtype[7];
    case (s_disp_width)
      3'd0: eew_bytes = 1;
      3'd5: eew_bytes = 2;
      3'd6: eew_bytes = 4;
      3'd7: eew_bytes = 8;
      default: begin
        eew_bytes = 1;
        legal = 1'b0;
      end
    endcase
    r.eew_log = $clog2(eew_bytes);
    if (s_disp_mop != 2'd0) begin
      // Strided and indexed ops
      if (s_disp_vill || s_disp_vtype[2:0] == 3'd4 || s_disp_vtype[5]) legal = 1'b0;
      sew_bytes = 1 << s_disp_vtype[4:3];
      lmul_x8 = s_disp_vtype[2] ? (8 >> (8 - int'(s_disp_vtype[2:0]))) : (8 << s_disp_vtype[2:0]);
      data_bytes = s_disp_mop[0] ? sew_bytes : eew_bytes;
      emul_x8 = data_bytes * lmul_x8 / sew_bytes;
      if (emul_x8 < 1 || emul_x8 > 64) legal = 1'b0;
      regs = (emul_x8 < 8) ? 1 : emul_x8 / 8;
      r.nregs = regs * fields;
      if (r.nregs > 8) legal = 1'b0;
      if (int'(s_disp_vd) % regs != 0) legal = 1'b0;
      if (s_disp_mop[0]) begin
        iemul_x8 = eew_bytes * lmul_x8 / sew_bytes;
        if (iemul_x8 < 1 || iemul_x8 > 64) legal = 1'b0;
        iregs = (iemul_x8 < 8) ? 1 : iemul_x8 / 8;
        if (int'(s_disp_vs2) % iregs != 0 || int'(s_disp_vs2) + iregs > 128) legal = 1'b0;
      end
      r.eew_log = $clog2(data_bytes);
      r.evl = int'(s_disp_vl);
    end else if (s_disp_umop == 5'd8) begin
      if (!(fields == 1 || fields == 2 || fields == 4 || fields == 8) || !s_disp_vm) legal = 1'b0;
      r.nregs = fields;
      r.evl   = fields * VLENB / eew_bytes;
      r.vta   = 1'b0;
      r.vma   = 1'b0;
      if (int'(s_disp_vd) % fields != 0) legal = 1'b0;
    end else if (s_disp_umop == 5'd11) begin
      if (s_disp_nf != 0 || !s_disp_vm || s_disp_width != 0) legal = 1'b0;
      r.nregs = 1;
      r.eew_log = 0;
      r.evl = (int'(s_disp_vl) + 7) / 8;
      r.vta = 1'b1;
      r.vma = 1'b0;
    end else if (s_disp_umop == 5'd0 || (s_disp_umop == 5'd16 && !s_disp_store)) begin
      if (s_disp_vill || s_disp_vtype[2:0] == 3'd4 || s_disp_vtype[5]) legal = 1'b0;
      sew_bytes = 1 << s_disp_vtype[4:3];
      lmul_x8   = s_disp_vtype[2] ? (8 >> (8 - int'(s_disp_vtype[2:0]))) : (8 << s_disp_vtype[2:0]);
      emul_x8   = eew_bytes * lmul_x8 / sew_bytes;
      if (emul_x8 < 1 || emul_x8 > 64) legal = 1'b0;
      regs = (emul_x8 < 8) ? 1 : emul_x8 / 8;
      r.nregs = regs * fields;
      if (r.nregs > 8) legal = 1'b0;
      if (int'(s_disp_vd) % regs != 0) legal = 1'b0;
      r.evl = int'(s_disp_vl);
    end else begin
      legal = 1'b0;
    end
    if (int'(s_disp_vd) + r.nregs > 128) legal = 1'b0;
    r.illegal = !legal;
    r.noop = (r.evl == 0) || (int'(s_disp_vstart) >= r.evl);
    return r;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_q.delete();
    end else begin
      if (kill_valid) begin
        while (ref_q.size() > 0 && kill_mask[ref_q[ref_q.size()-1].tag]) begin
          void'(ref_q.pop_back());
        end
      end
      if (op_fire || cpl_fire) begin
        ref_op_t e;
        assert (ref_q.size() > 0)
        else $error("disp: op left with none in the model");
        if (ref_q.size() > 0) begin
          e = ref_q.pop_front();
          if (op_fire) begin
            assert (!e.illegal && !e.noop && op_tag == e.tag && op_store == e.store &&
                    int'(op_evl) == e.evl && int'(op_nregs) == e.nregs &&
                    int'(op_eew) == e.eew_log && op_vl == e.vl && op_vstart == e.vstart &&
                    op_rec[`OJV_OP_VTA] == e.vta && op_rec[`OJV_OP_VMA] == e.vma &&
                    op_rec[`OJV_OP_BASE] == e.base && op_rec[`OJV_OP_STRIDE] == e.stride &&
                    op_vd == e.vd && op_rec[`OJV_OP_VS2] == e.vs2 &&
                    op_rec[`OJV_OP_VMASK] == e.vmask && op_rec[`OJV_OP_VDOLD] == e.vdold)
            else $error("disp: op tag %0d differs from the reference decode", op_tag);
          end else begin
            assert (cpl_tag == e.tag && (e.illegal || e.noop) && cpl_trap == e.illegal &&
                    cpl_vstart == (e.illegal ? e.vstart : '0))
            else $error("disp: completion tag %0d differs from the reference decode", cpl_tag);
          end
        end
      end
      if (q_push) begin
        ref_q.push_back(ref_decode());
      end
    end
  end

  // Core contract: unique tags, commit and kill of held tags only
  assert property (@(posedge clk) disable iff (!rst_n)
      q_push |-> !held[s_disp_tag] || (commit_valid && commit_tag == s_disp_tag));
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> held[commit_tag]);
  assert property (@(posedge clk) disable iff (!rst_n)
      !(commit_valid && kill_in_valid && commit_tag == kill_in_tag));

endmodule

bind ojv_disp ojv_disp_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .VLEN       (VLEN)
) u_ojv_disp_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_disp_valid (s_disp_valid),
    .s_disp_ready (s_disp_ready),
    .s_disp_tag   (s_disp_tag),
    .s_disp_store (s_disp_store),
    .s_disp_mop   (s_disp_mop),
    .s_disp_umop  (s_disp_umop),
    .s_disp_nf    (s_disp_nf),
    .s_disp_width (s_disp_width),
    .s_disp_vm    (s_disp_vm),
    .s_disp_vtype (s_disp_vtype),
    .s_disp_vill  (s_disp_vill),
    .s_disp_vl    (s_disp_vl),
    .s_disp_vstart(s_disp_vstart),
    .s_disp_base  (s_disp_base),
    .s_disp_stride(s_disp_stride),
    .s_disp_vd    (s_disp_vd),
    .s_disp_vs2   (s_disp_vs2),
    .s_disp_vmask (s_disp_vmask),
    .s_disp_vdold (s_disp_vdold),
    .commit_valid (commit_valid),
    .commit_tag   (commit_tag),
    .kill_in_valid(kill_in_valid),
    .kill_in_tag  (kill_in_tag),
    .kill_valid   (kill_valid),
    .kill_mask    (kill_mask),
    .kill_now_mask(kill_now_mask),
    .op_valid     (op_valid),
    .op_ready     (op_ready),
    .op_rec       (op_rec),
    .cpl_valid    (cpl_valid),
    .cpl_ready    (cpl_ready),
    .cpl_tag      (cpl_tag),
    .cpl_trap     (cpl_trap),
    .cpl_cause    (cpl_cause),
    .cpl_vstart   (cpl_vstart),
    .idle         (idle),
    .q_valid      (q_valid_reg),
    .q_survivors  (q_survivors),
    .q_push       (push),
    .q_pop        (pop),
    .q_head       (q_head_reg),
    .out_valid    (out_valid_reg),
    .held         (held_reg)
);
