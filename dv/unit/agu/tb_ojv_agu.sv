// Unit testbench of ojv_agu: random contiguous passes against a byte-level model
// Run: dv/unit/run_unit.sh agu

`include "ojv_defs.vh"

typedef struct packed {
  logic [1:0]  kind;
  logic        last;
  logic [2:0]  ent;
  logic [5:0]  tag;
  logic        fof;
  logic [63:0] va;
  logic        pre;
  logic [35:0] ppn;
  logic [1:0]  status;
  logic [63:0] bmask;
  logic [9:0]  elem;
  logic [6:0]  rg;
  logic [3:0]  rel;
  logic [5:0]  rot;
} agu_item_t;

typedef struct packed {
  logic [5:0]  tag;
  logic [6:0]  rg;
  logic [63:0] bmask;
} agu_fill_t;

class agu_op;
  int idx;
  bit store;
  logic [1:0] umop;
  int eew;
  bit vm;
  bit vta;
  bit vma;
  int evl;
  int vl;
  int vstart;
  int limit;
  int nregs;
  logic [63:0] base;
  logic [6:0] vd;
  logic [6:0] vmask;
  logic [2:0] ent;
  logic [5:0] tag;
  logic [35:0] ppn0;
  logic [35:0] ppn1;
  bit pre0;
  bit pre1;
  logic [1:0] status0;
  logic [1:0] status1;
  logic [511:0] mask;
  logic [7:0] bad;
  agu_item_t items[$];
  agu_fill_t fills[$];
  int ipos;
  int fpos;
  bit done;
  bit killed;
  bit aborted;
  int abort_pos;
endclass

module tb_ojv_agu;

  localparam VLEN = 512;
  localparam NUM_OPS = 8;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;

  logic                 nxt_valid;
  logic                 nxt_take;
  logic [          2:0] nxt_ent;
  logic [          1:0] nxt_pass;
  logic [`OJV_OP_W-1:0] nxt_rec;
  logic [         35:0] nxt_ppn0;
  logic [         35:0] nxt_ppn1;
  logic                 nxt_pre0;
  logic                 nxt_pre1;
  logic [          1:0] nxt_status0;
  logic [          1:0] nxt_status1;
  logic [          9:0] nxt_limit;
  logic                 pass_done_valid;
  logic [          2:0] pass_done_ent;
  logic                 kill_valid;
  logic [  NUM_OPS-1:0] kill_ent;
  logic [         63:0] kill_mask;
  logic                 abort_valid;
  logic [          5:0] abort_tag;
  logic                 m_vrfa_valid;
  logic [          6:0] m_vrfa_reg;
  logic [     VLEN-1:0] s_vrfa_data;
  logic                 pa_st_req_valid;
  logic                 pa_st_req_ready;
  logic [          6:0] pa_st_req_reg;
  logic                 pa_st_rsp_valid;
  logic                 img_rd_valid;
  logic [          2:0] img_rd_ent;
  logic [          3:0] img_rd_idx;
  logic [     VLEN-1:0] img_rd_data;
  logic [          7:0] img_rd_bad;
  logic                 poison_valid;
  logic [          2:0] poison_ent;
  logic [          9:0] poison_elem;
  logic                 agu_err_valid;
  logic [          3:0] agu_err_cause;
  logic [         41:0] agu_err_line;
  logic                 agu_err_id_valid;
  logic [          5:0] agu_err_id;
  logic                 lq_valid;
  logic                 lq_ready;
  logic [          1:0] lq_kind;
  logic                 lq_last;
  logic [          2:0] lq_ent;
  logic [          5:0] lq_tag;
  logic                 lq_fof;
  logic [         63:0] lq_va;
  logic                 lq_pre;
  logic [         35:0] lq_ppn;
  logic [          1:0] lq_status;
  logic [         63:0] lq_bmask;
  logic [          9:0] lq_elem;
  logic [          6:0] lq_reg;
  logic [          3:0] lq_rel;
  logic [          5:0] lq_rot;
  logic                 fl_valid;
  logic                 fl_ready;
  logic [          5:0] fl_tag;
  logic [          6:0] fl_reg;
  logic [         63:0] fl_bmask;

  always #5 clk = ~clk;

  ojv_agu #(
      .VLEN   (VLEN),
      .NUM_OPS(NUM_OPS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .nxt_valid       (nxt_valid),
      .nxt_take        (nxt_take),
      .nxt_ent         (nxt_ent),
      .nxt_pass        (nxt_pass),
      .nxt_rec         (nxt_rec),
      .nxt_ppn0        (nxt_ppn0),
      .nxt_ppn1        (nxt_ppn1),
      .nxt_pre0        (nxt_pre0),
      .nxt_pre1        (nxt_pre1),
      .nxt_status0     (nxt_status0),
      .nxt_status1     (nxt_status1),
      .nxt_limit       (nxt_limit),
      .pass_done_valid (pass_done_valid),
      .pass_done_ent   (pass_done_ent),
      .kill_valid      (kill_valid),
      .kill_ent        (kill_ent),
      .kill_mask       (kill_mask),
      .abort_valid     (abort_valid),
      .abort_tag       (abort_tag),
      .m_vrfa_valid    (m_vrfa_valid),
      .m_vrfa_reg      (m_vrfa_reg),
      .s_vrfa_data     (s_vrfa_data),
      .pa_st_req_valid (pa_st_req_valid),
      .pa_st_req_ready (pa_st_req_ready),
      .pa_st_req_reg   (pa_st_req_reg),
      .pa_st_rsp_valid (pa_st_rsp_valid),
      .img_rd_valid    (img_rd_valid),
      .img_rd_ent      (img_rd_ent),
      .img_rd_idx      (img_rd_idx),
      .img_rd_data     (img_rd_data),
      .img_rd_bad      (img_rd_bad),
      .poison_valid    (poison_valid),
      .poison_ent      (poison_ent),
      .poison_elem     (poison_elem),
      .agu_err_valid   (agu_err_valid),
      .agu_err_cause   (agu_err_cause),
      .agu_err_line    (agu_err_line),
      .agu_err_id_valid(agu_err_id_valid),
      .agu_err_id      (agu_err_id),
      .lq_valid        (lq_valid),
      .lq_ready        (lq_ready),
      .lq_kind         (lq_kind),
      .lq_last         (lq_last),
      .lq_ent          (lq_ent),
      .lq_tag          (lq_tag),
      .lq_fof          (lq_fof),
      .lq_va           (lq_va),
      .lq_pre          (lq_pre),
      .lq_ppn          (lq_ppn),
      .lq_status       (lq_status),
      .lq_bmask        (lq_bmask),
      .lq_elem         (lq_elem),
      .lq_reg          (lq_reg),
      .lq_rel          (lq_rel),
      .lq_rot          (lq_rot),
      .fl_valid        (fl_valid),
      .fl_ready        (fl_ready),
      .fl_tag          (fl_tag),
      .fl_reg          (fl_reg),
      .fl_bmask        (fl_bmask)
  );

  // Phase settings
  int mode_ops;
  int mode_kind;
  int lq_ready_pct;
  int fl_ready_pct;
  int st_req_pct;
  int kill_pct;
  int abort_pct;
  int gap_pct;
  bit running;

  localparam KIND_RANDOM = 0;
  localparam KIND_STREAM = 1;
  localparam KIND_STREAM_MIS = 2;
  localparam KIND_SHORT = 3;

  // Scoreboard
  int            passed;
  int            failed;
  int            made;
  int            idle_cycles;
  int            cycle;
  int            first_item_cycle;
  int            last_item_cycle;
  int            stream_items;
  int            contend_count;
  int            kills_seen;
  int            aborts_seen;
  int            killed_mid;
  int            killed_named;
  agu_op         live             [  $];
  agu_op         presented;

  // VRF and image models
  logic  [511:0] vrf              [128];
  logic  [511:0] img              [  8];
  logic  [  7:0] img_bad          [  8];
  logic          err_exp_p2;
  logic          err_exp_p3;
  int            err_count;
  int            err_ops;
  logic          pa_p1_valid;
  logic  [  6:0] pa_p1_reg;
  logic          img_p1_valid;
  logic  [  2:0] img_p1_ent;
  logic          st_p1_valid;
  logic  [  6:0] st_p1_reg;
  logic          st_p2_valid;
  logic  [  6:0] st_p2_reg;

  function automatic logic [511:0] rand512();
    logic [511:0] v;
    for (int w = 0; w < 16; w++) v[w*32+:32] = $urandom;
    return v;
  endfunction

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  task automatic fail(string what);
    failed++;
    if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  // Expected items and fills, byte by byte from the element definitions
  function automatic void model(agu_op o);
    logic [63:0] line0;
    logic [63:0] start;
    bit page0;
    int lim;
    int rot;
    agu_item_t it;
    agu_fill_t fi;
    lim   = o.store ? ((o.limit < o.evl) ? o.limit : o.evl) : o.evl;
    rot   = int'(o.base[5:0]);
    line0 = {o.base[63:6], 6'd0};
    start = o.base + (64'(o.vstart) << o.eew);
    o.items.delete();
    o.fills.delete();
    for (int j = 0; j < 9; j++) begin
      logic [63:0] bm;
      int lowest;
      bm = '0;
      lowest = -1;
      for (int k = 0; k < 64; k++) begin
        int d;
        int e;
        d = 64 * j + k - rot;
        if (d < 0 || d >= 512) continue;
        e = d >> o.eew;
        if (e >= o.vstart && e < lim && (o.vm || (o.mask[e] && !o.bad[e/64]))) begin
          bm[k] = 1'b1;
          if (lowest < 0) lowest = e;
        end
      end
      if (bm != 0) begin
        it = '0;
        it.kind = o.store ? `OJV_ITEM_STORE : `OJV_ITEM_LOAD;
        it.ent = o.ent;
        it.tag = o.tag;
        it.fof = !o.store && o.umop == `OJV_UMOP_FOF;
        it.va = line0 + 64'(64 * j);
        page0 = (it.va[63:12] == start[63:12]);
        it.pre = o.store | (page0 ? o.pre0 : o.pre1);
        it.ppn = page0 ? o.ppn0 : o.ppn1;
        it.status = page0 ? o.status0 : o.status1;
        it.bmask = bm;
        it.elem = 10'(lowest);
        it.rg = 7'(o.vd + j);
        it.rel = 4'(j);
        it.rot = 6'(rot);
        o.items.push_back(it);
      end
    end
    if (o.items.size() == 0) begin
      it = '0;
      it.kind = o.store ? `OJV_ITEM_STORE_END : `OJV_ITEM_LOAD_END;
      it.ent = o.ent;
      it.tag = o.tag;
      it.fof = !o.store && o.umop == `OJV_UMOP_FOF;
      it.pre = o.store;
      it.rot = 6'(rot);
      o.items.push_back(it);
    end
    o.items[o.items.size()-1].last = 1'b1;
    if (!o.store) begin
      for (int r = 0; r < o.nregs; r++) begin
        logic [63:0] fm;
        fm = '0;
        for (int b = 0; b < 64; b++) begin
          int e;
          e = (64 * r + b) >> o.eew;
          if ((e >= o.vstart && e < o.evl && !o.vm && !o.mask[e] && o.vma) || (e >= o.evl && o.vta))
            fm[b] = 1'b1;
        end
        if (fm != 0) begin
          fi.tag = o.tag;
          fi.rg = 7'(o.vd + r);
          fi.bmask = fm;
          o.fills.push_back(fi);
        end
      end
    end
  endfunction

  // Random op of the current phase
  function automatic agu_op make_op(int idx);
    agu_op o;
    int pick;
    int vlmax;
    o = new();
    o.idx = idx;
    o.ent = 3'(idx % 8);
    o.tag = 6'(idx % 64);
    o.vmask = 7'(64 + idx % 64);
    o.ppn0 = {4'h0, $urandom};
    o.ppn1 = {4'h1, $urandom};
    o.pre0 = 1'($urandom % 2);
    o.pre1 = 1'($urandom % 2);
    o.status0 = o.pre0 ? 2'($urandom % 3) : `OJV_TLB_OK;
    o.status1 = o.pre1 ? 2'($urandom % 3) : `OJV_TLB_OK;
    o.vta = 1'($urandom % 2);
    o.vma = 1'($urandom % 2);
    o.vstart = 0;
    if (mode_kind != KIND_RANDOM) begin
      o.store = 0;
      o.umop = `OJV_UMOP_NORMAL;
      o.eew = 3;
      o.nregs = (mode_kind == KIND_SHORT) ? 1 : 8;
      o.evl = o.nregs * 8;
      o.vm = 1;
      o.base = {$urandom, $urandom};
      o.base[5:0] = (mode_kind == KIND_STREAM_MIS) ? 6'd24 : 6'd0;
    end else begin
      o.store = chance(40);
      pick = $urandom % 10;
      o.eew = $urandom % 4;
      o.vm = 1'($urandom % 2);
      if (pick < 6) begin
        o.umop  = (!o.store && chance(25)) ? `OJV_UMOP_FOF : `OJV_UMOP_NORMAL;
        o.nregs = 1 << ($urandom % 4);
        vlmax   = o.nregs * 64 >> o.eew;
        if (o.nregs == 1 && chance(30)) vlmax = vlmax >> ($urandom % 4);
        if (vlmax < 1) vlmax = 1;
        o.evl = 1 + $urandom % vlmax;
        if (chance(30)) o.evl = vlmax;
      end else if (pick < 8) begin
        o.umop = `OJV_UMOP_WHOLE;
        o.nregs = 1 << ($urandom % 4);
        o.evl = o.nregs * 64 >> o.eew;
        o.vm = 1;
      end else begin
        o.umop = `OJV_UMOP_MASK;
        o.eew = 0;
        o.nregs = 1;
        o.vl = 1 + $urandom % 512;
        o.evl = (o.vl + 7) / 8;
        o.vm = 1;
        o.vta = 1;
      end
      if (chance(40)) o.vstart = $urandom % o.evl;
      o.base = {$urandom, $urandom};
      case ($urandom % 4)
        0: o.base[5:0] = 6'd0;
        1: o.base[11:0] = 12'(4096 - $urandom % 640);
        default: ;
      endcase
    end
    if (o.umop != `OJV_UMOP_MASK) o.vl = o.evl;
    o.limit = o.evl;
    if (o.store && chance(30)) o.limit = o.vstart + $urandom % (o.evl - o.vstart + 1);
    o.vd   = 7'(($urandom % (128 / o.nregs)) * o.nregs);
    o.mask = rand512();
    if (chance(10)) o.mask = '0;
    if (chance(10)) o.mask = '1;

    // Bad granules of a masked store's mask image drop their elements
    o.bad = '0;
    if (o.store && !o.vm && chance(25)) begin
      o.bad[$urandom%(chance(50)?2 : 8)] = 1'b1;
      if (chance(30)) o.bad[$urandom%8] = 1'b1;
    end
    model(o);
    return o;
  endfunction

  // Present an op to the AGU as ord would
  task automatic present(agu_op o);
    logic [`OJV_OP_W-1:0] rec;
    rec = '0;
    rec[`OJV_OP_TAG] = o.tag;
    rec[`OJV_OP_SEQ] = 7'(o.idx);
    rec[`OJV_OP_STORE] = o.store;
    rec[`OJV_OP_MOP] = `OJV_MOP_UNIT;
    rec[`OJV_OP_UMOP] = o.umop;
    rec[`OJV_OP_NF] = (o.umop == `OJV_UMOP_WHOLE) ? 3'(o.nregs - 1) : 3'd0;
    rec[`OJV_OP_EEW] = 2'(o.eew);
    rec[`OJV_OP_DEMUL] = 2'($clog2(o.nregs));
    rec[`OJV_OP_VM] = o.vm;
    rec[`OJV_OP_VTA] = o.vta;
    rec[`OJV_OP_VMA] = o.vma;
    rec[`OJV_OP_EVL] = 10'(o.evl);
    rec[`OJV_OP_VL] = 10'(o.vl);
    rec[`OJV_OP_VSTART] = 10'(o.vstart);
    rec[`OJV_OP_BASE] = o.base;
    rec[`OJV_OP_VD] = o.vd;
    rec[`OJV_OP_VMASK] = o.vmask;
    rec[`OJV_OP_NREGS] = 4'(o.nregs);
    rec[`OJV_OP_NIMG] = (o.store && !o.vm) ? 4'd1 : 4'd0;
    if (o.store) begin
      img[o.ent] = o.mask;
      img_bad[o.ent] = o.bad;
      if (o.bad != 0) err_ops++;
    end else vrf[o.vmask] = o.mask;
    nxt_valid <= 1'b1;
    nxt_ent <= o.ent;
    nxt_pass <= o.store ? `OJV_PASS_PERFORM : `OJV_PASS_LOAD;
    nxt_rec <= rec;
    nxt_ppn0 <= o.ppn0;
    nxt_ppn1 <= o.ppn1;
    nxt_pre0 <= !o.store && o.pre0;
    nxt_pre1 <= !o.store && o.pre1;
    nxt_status0 <= o.store ? `OJV_TLB_OK : o.status0;
    nxt_status1 <= o.store ? `OJV_TLB_OK : o.status1;
    nxt_limit <= 10'(o.limit);
    presented = o;
  endtask

  task automatic withdraw();
    nxt_valid <= 1'b0;
    nxt_rec   <= {`OJV_OP_W{1'bx}};
    presented = null;
  endtask

  function automatic bit hit_by_kill(agu_op o);
    return kill_valid && (o.store ? kill_ent[o.ent] : kill_mask[o.tag]);
  endfunction

  // Compare one line item with the head pass
  task automatic check_item();
    agu_item_t got;
    agu_op o;
    got = {
      lq_kind,
      lq_last,
      lq_ent,
      lq_tag,
      lq_fof,
      lq_va,
      lq_pre,
      lq_ppn,
      lq_status,
      lq_bmask,
      lq_elem,
      lq_reg,
      lq_rel,
      lq_rot
    };
    o = null;
    foreach (live[n]) begin
      if (!live[n].done && !live[n].killed) begin
        o = live[n];
        break;
      end
    end
    if (o == null) begin
      fail($sformatf("line item with no pass outstanding, tag %0d", lq_tag));
      return;
    end
    if (hit_by_kill(o)) begin
      if (lq_last && pass_done_valid) fail("pass_done for a killed pass");
      return;
    end
    if (o.aborted && (lq_kind == `OJV_ITEM_LOAD_END) && lq_last && lq_tag == o.tag) begin
      o.done = 1;
      passed++;
    end else if (o.ipos >= o.items.size() || (o.aborted && o.ipos != o.abort_pos)) begin
      fail($sformatf("extra item for op %0d (tag %0d kind %0d)", o.idx, lq_tag, lq_kind));
      return;
    end else begin
      agu_item_t exp;
      exp = o.items[o.ipos];
      if (o.store) begin
        got.rg = 0;
        exp.rg = 0;
        got.status = 0;
        exp.status = 0;
      end else begin
        if (!exp.pre) begin
          got.ppn = 0;
          exp.ppn = 0;
        end
        got.rel = 0;
        exp.rel = 0;
      end
      if (exp.kind == `OJV_ITEM_LOAD_END || exp.kind == `OJV_ITEM_STORE_END) begin
        got.va   = 0;
        exp.va   = 0;
        got.ppn  = 0;
        exp.ppn  = 0;
        got.elem = 0;
        got.rg   = 0;
        exp.rg   = 0;
        got.rel  = 0;
        exp.rel  = 0;
      end
      if (got !== exp) begin
        fail($sformatf(
             "op %0d item %0d: got kind %0d last %0d va %h bm %h elem %0d reg %0d rel %0d ppn %h, exp kind %0d last %0d va %h bm %h elem %0d reg %0d rel %0d ppn %h",
             o.idx,
             o.ipos,
             got.kind,
             got.last,
             got.va,
             got.bmask,
             got.elem,
             got.rg,
             got.rel,
             got.ppn,
             exp.kind,
             exp.last,
             exp.va,
             exp.bmask,
             exp.elem,
             exp.rg,
             exp.rel,
             exp.ppn
             ));
        o.done = 1;
        return;
      end
      passed++;
      o.ipos++;
      if (lq_last) o.done = 1;
    end
    if (o.done) begin
      if (!pass_done_valid || pass_done_ent != o.ent)
        fail($sformatf("no pass_done for op %0d", o.idx));
      if (o.fpos != o.fills.size())
        fail($sformatf("op %0d ended with %0d of %0d fills taken", o.idx, o.fpos, o.fills.size()));
    end else if (pass_done_valid) begin
      fail("pass_done without a last item");
    end
  endtask

  task automatic check_fill();
    agu_op o;
    o = null;
    if (kill_valid && kill_mask[fl_tag]) return;
    foreach (live[n]) begin
      if (!live[n].killed && live[n].fpos < live[n].fills.size()) begin
        o = live[n];
        break;
      end
    end
    if (o == null) begin
      fail($sformatf("fill with none expected, tag %0d reg %0d", fl_tag, fl_reg));
      return;
    end
    if ({fl_tag, fl_reg, fl_bmask} !== o.fills[o.fpos]) begin
      fail($sformatf(
           "op %0d fill %0d: got reg %0d bm %h, exp reg %0d bm %h",
           o.idx,
           o.fpos,
           fl_reg,
           fl_bmask,
           o.fills[o.fpos].rg,
           o.fills[o.fpos].bmask
           ));
    end else begin
      passed++;
    end
    o.fpos++;
  endtask

  // One cycle of models and scoreboard; everything the DUT sees changes by NBA
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      idle_cycles++;

      // Port A and images
      if (st_p2_valid) begin
        if (!pa_st_rsp_valid) fail("pa_st_rsp_valid missing");
        else if (s_vrfa_data !== vrf[st_p2_reg]) fail("st got wrong port-A data");
      end else if (pa_st_rsp_valid) begin
        fail("pa_st_rsp_valid without a request");
      end
      if (pa_st_req_valid && dut.porta_contend) contend_count++;
      st_p2_valid <= st_p1_valid;
      st_p2_reg   <= st_p1_reg;
      st_p1_valid <= pa_st_req_valid && pa_st_req_ready;
      st_p1_reg   <= pa_st_req_reg;
      s_vrfa_data <= pa_p1_valid ? vrf[pa_p1_reg] : rand512();
      pa_p1_valid <= m_vrfa_valid;
      pa_p1_reg   <= m_vrfa_reg;
      img_rd_data <= img_p1_valid ? img[img_p1_ent] : rand512();
      img_rd_bad  <= img_p1_valid ? img_bad[img_p1_ent] : 8'($urandom);

      // A bad image read is reported one cycle after its data
      err_exp_p2  <= img_p1_valid && (img_bad[img_p1_ent] != 0);
      err_exp_p3  <= err_exp_p2;
      if (agu_err_valid !== err_exp_p3) begin
        fail($sformatf("agu_err_valid %b, want %b", agu_err_valid, err_exp_p3));
      end
      if (agu_err_valid) begin
        err_count++;
        if (agu_err_cause != `OJV_LOG_IMG_DBE || agu_err_line != 0 || agu_err_id_valid)
          fail("image error report with wrong fields");
      end
      if (poison_valid) fail("poison report from a contiguous pass");
      img_p1_valid <= img_rd_valid;
      img_p1_ent   <= img_rd_ent;
      if (img_rd_valid && img_rd_idx != 0) fail("image read of an index other than 0");

      // Abort applies to the position reached before this cycle's transfer
      if (abort_valid) begin
        foreach (live[n]) begin
          if (!live[n].done && !live[n].killed && !live[n].store && live[n].tag == abort_tag) begin
            live[n].aborted   = 1;
            live[n].abort_pos = live[n].ipos;
            aborts_seen++;
          end
        end
      end

      // Outputs
      if (lq_valid && lq_ready) begin
        idle_cycles = 0;
        if (first_item_cycle < 0) first_item_cycle = cycle;
        last_item_cycle = cycle;
        stream_items++;
        check_item();
      end else if (pass_done_valid) begin
        fail("pass_done without a transfer");
      end
      if (fl_valid && fl_ready) begin
        idle_cycles = 0;
        check_fill();
      end

      // Kill
      if (kill_valid) begin
        kills_seen++;
        foreach (live[n]) begin
          if (!live[n].done && !live[n].killed && hit_by_kill(live[n])) begin
            live[n].killed = 1;
            if (live[n].ipos > 0) killed_mid++;
          end
        end
      end
      while (live.size() > 0 && (live[0].killed || (live[0].done && live[0].fpos == live[0].fills.size())))
      void'(live.pop_front());

      // ord
      if (nxt_take) begin
        idle_cycles = 0;
        if (presented == null) fail("take with nothing named");
        else begin
          if (hit_by_kill(presented)) fail("take of a killed pass");
          live.push_back(presented);
          withdraw();
        end
      end else if (presented != null && hit_by_kill(presented)) begin
        presented.killed = 1;
        killed_named++;
        withdraw();
      end
      if (presented == null && running && made < mode_ops && !chance(gap_pct)) begin
        present(make_op(made));
        made++;
      end

      // Random stimulus for the next cycle
      lq_ready <= chance(lq_ready_pct);
      fl_ready <= chance(fl_ready_pct);
      if (!pa_st_req_valid || pa_st_req_ready) begin
        pa_st_req_valid <= chance(st_req_pct);
        pa_st_req_reg   <= 7'($urandom % 64);
      end
      kill_valid <= 1'b0;
      kill_ent   <= '0;
      kill_mask  <= '0;
      if (chance(kill_pct)) begin
        logic [ 7:0] ke;
        logic [63:0] km;
        ke = '0;
        km = '0;
        foreach (live[n]) begin
          if (!live[n].done && !live[n].killed && chance(40)) begin
            if (live[n].store) ke[live[n].ent] = 1'b1;
            else km[live[n].tag] = 1'b1;
          end
        end
        if (presented != null && chance(40)) begin
          if (presented.store) ke[presented.ent] = 1'b1;
          else km[presented.tag] = 1'b1;
        end
        kill_valid <= 1'b1;
        kill_ent   <= ke;
        kill_mask  <= km;
      end
      abort_valid <= 1'b0;
      if (chance(abort_pct)) begin
        foreach (live[n]) begin
          if (!live[n].done && !live[n].killed) begin
            if (!live[n].store && !live[n].aborted && live[n].ipos > 0) begin
              abort_valid <= 1'b1;
              abort_tag   <= live[n].tag;
            end
            break;
          end
        end
      end
      if (idle_cycles > 3000) begin
        fail("no progress for 3000 cycles");
        idle_cycles = 0;
        live.delete();
      end
    end
  end

  task automatic run_phase(string name, int kind, int ops, int lq_pct, int fl_pct, int st_pct,
                           int k_pct, int a_pct, int g_pct);
    int f0;
    f0 = failed;
    mode_kind = kind;
    mode_ops = ops;
    lq_ready_pct = lq_pct;
    fl_ready_pct = fl_pct;
    st_req_pct = st_pct;
    kill_pct = k_pct;
    abort_pct = a_pct;
    gap_pct = g_pct;
    made = 0;
    first_item_cycle = -1;
    stream_items = 0;
    kills_seen = 0;
    aborts_seen = 0;
    killed_mid = 0;
    killed_named = 0;
    running = 1;
    while (made < mode_ops || presented != null || live.size() > 0) @(posedge clk);
    running = 0;
    repeat (4) @(posedge clk);
    $display("%-12s %0d ops, %0d kills (%0d mid-pass, %0d while named), %0d aborts, %0d failures",
             name, ops, kills_seen, killed_mid, killed_named, aborts_seen, failed - f0);
  endtask

  initial begin
    real rate;
    void'($urandom(32'd20261220));
    for (int r = 0; r < 128; r++) vrf[r] = rand512();
    for (int e = 0; e < 8; e++) img[e] = rand512();
    passed = 0;
    failed = 0;
    cycle = 0;
    running = 0;
    presented = null;
    nxt_valid = 1'b0;
    nxt_ent = '0;
    nxt_pass = '0;
    nxt_rec = '0;
    nxt_ppn0 = '0;
    nxt_ppn1 = '0;
    nxt_pre0 = 1'b0;
    nxt_pre1 = 1'b0;
    nxt_status0 = '0;
    nxt_status1 = '0;
    nxt_limit = '0;
    kill_valid = 1'b0;
    kill_ent = '0;
    kill_mask = '0;
    abort_valid = 1'b0;
    abort_tag = '0;
    pa_st_req_valid = 1'b0;
    pa_st_req_reg = '0;
    lq_ready = 1'b0;
    fl_ready = 1'b0;
    s_vrfa_data = '0;
    img_rd_data = '0;
    img_rd_bad = '0;
    foreach (img_bad[e]) img_bad[e] = '0;
    err_exp_p2 = 1'b0;
    err_exp_p3 = 1'b0;
    err_count = 0;
    err_ops = 0;
    pa_p1_valid = 1'b0;
    pa_p1_reg = '0;
    img_p1_valid = 1'b0;
    img_p1_ent = '0;
    st_p1_valid = 1'b0;
    st_p1_reg = '0;
    st_p2_valid = 1'b0;
    st_p2_reg = '0;
    contend_count = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_phase("random", KIND_RANDOM, 1500, 70, 60, 30, 0, 0, 30);
    run_phase("random-full", KIND_RANDOM, 600, 100, 100, 50, 0, 0, 0);
    run_phase("abort", KIND_RANDOM, 1000, 70, 60, 20, 0, 10, 20);
    run_phase("kill", KIND_RANDOM, 1500, 70, 60, 20, 5, 0, 20);
    if (contend_count == 0) fail("no port-A contention seen");

    run_phase("stream", KIND_STREAM, 40, 100, 100, 0, 0, 0, 0);
    rate = real'(stream_items) / real'(last_item_cycle - first_item_cycle + 1);
    $display("LMUL-8 vle64 aligned: %0d items in %0d cycles, %.3f items/cycle", stream_items,
             last_item_cycle - first_item_cycle + 1, rate);
    if (rate < 0.99) fail("aligned stream below one item per cycle");
    else passed++;

    run_phase("stream-mis", KIND_STREAM_MIS, 40, 100, 100, 0, 0, 0, 0);
    rate = real'(stream_items) / real'(last_item_cycle - first_item_cycle + 1);
    $display("LMUL-8 vle64 misaligned: %0d items in %0d cycles, %.3f items/cycle", stream_items,
             last_item_cycle - first_item_cycle + 1, rate);
    if (rate < 0.99) fail("misaligned stream below one item per cycle");
    else passed++;

    run_phase("short", KIND_SHORT, 40, 100, 100, 0, 0, 0, 0);
    rate = real'(stream_items) / real'(last_item_cycle - first_item_cycle + 1);
    $display("LMUL-1 vle64 (one line per op): %.3f items/cycle", rate);

    $display("port-A contention cycles: %0d", contend_count);
    $display("masked stores with bad mask granules: %0d named, %0d image error reports", err_ops,
             err_count);
    if (err_count == 0) fail("no image error report seen");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ojv_agu failed");
    $finish;
  end

endmodule
