// Unit testbench of ojv_agu_elem: random list passes against a piece-level model

`include "ojv_defs.vh"

typedef struct packed {
  logic [57:0] line;
  logic [5:0]  off;
  logic [2:0]  len;
  logic [2:0]  rel;
  logic [5:0]  rby;
  logic [9:0]  elem;
} elem_piece_t;

class elem_pass;
  logic [`OJV_OP_W-1:0] rec;
  logic [2:0] ent;
  logic [5:0] tag;
  elem_piece_t exp[$];
  int got;
  bit last_seen;
  bit aborted;
  bit killed;
  bit store;
  bit check;
  int limit;
  int poison_exp;
  bit poison_seen;
  bit reads[9];
  int lf_taken;
endclass

module tb_ojv_agu_elem;

  localparam VLEN = 512;
  localparam NUM_OPS = 8;
  localparam PCW = `OJV_PC_W;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;

  logic                 pass_valid;
  logic                 pass_take;
  logic [          2:0] pass_ent;
  logic [`OJV_OP_W-1:0] pass_rec;
  logic [          9:0] pass_limit;
  logic                 pass_check;
  logic                 kill_valid;
  logic [  NUM_OPS-1:0] kill_ent;
  logic [         63:0] kill_mask;
  logic                 abort_valid;
  logic [          5:0] abort_tag;
  logic                 pa_req_valid;
  logic [          6:0] pa_req_reg;
  logic                 pa_req_grant;
  logic [     VLEN-1:0] pa_rsp_data;
  logic                 img_rd_valid;
  logic [          2:0] img_rd_ent;
  logic [          3:0] img_rd_idx;
  logic [     VLEN-1:0] img_rd_data;
  logic [  VLEN/64-1:0] img_rd_bad;
  logic                 poison_valid;
  logic [          2:0] poison_ent;
  logic [          9:0] poison_elem;
  logic                 img_err_valid;
  logic                 lf_valid;
  logic                 lf_ready;
  logic [`OJV_OP_W-1:0] lf_rec;
  logic [     VLEN-1:0] lf_mask;
  logic                 lf_busy;
  logic                 ri_valid;
  logic [          5:0] ri_tag;
  logic [          6:0] ri_vd;
  logic [          6:0] ri_vdold;
  logic [          1:0] ri_eew;
  logic [          1:0] ri_demul;
  logic [          3:0] ri_nregs;
  logic                 ps_valid;
  logic                 ps_ready;
  logic [          2:0] ps_ent;
  logic [          5:0] ps_tag;
  logic [          1:0] ps_kind;
  logic                 ps_fof;
  logic                 ps_ord;
  logic                 ps_window;
  logic [          6:0] ps_reg;
  logic                 ps_last;
  logic [          3:0] ps_pvalid;
  logic [     4*58-1:0] ps_line;
  logic [    4*PCW-1:0] ps_piece;
  logic                 busy;
  logic                 walk_busy;

  always #5 clk = ~clk;

  ojv_agu_elem #(
      .VLEN   (VLEN),
      .NUM_OPS(NUM_OPS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pass_valid   (pass_valid),
      .pass_take    (pass_take),
      .pass_ent     (pass_ent),
      .pass_rec     (pass_rec),
      .pass_limit   (pass_limit),
      .pass_check   (pass_check),
      .kill_valid   (kill_valid),
      .kill_ent     (kill_ent),
      .kill_mask    (kill_mask),
      .abort_valid  (abort_valid),
      .abort_tag    (abort_tag),
      .pa_req_valid (pa_req_valid),
      .pa_req_reg   (pa_req_reg),
      .pa_req_grant (pa_req_grant),
      .pa_rsp_data  (pa_rsp_data),
      .img_rd_valid (img_rd_valid),
      .img_rd_ent   (img_rd_ent),
      .img_rd_idx   (img_rd_idx),
      .img_rd_data  (img_rd_data),
      .img_rd_bad   (img_rd_bad),
      .poison_valid (poison_valid),
      .poison_ent   (poison_ent),
      .poison_elem  (poison_elem),
      .img_err_valid(img_err_valid),
      .lf_valid     (lf_valid),
      .lf_ready     (lf_ready),
      .lf_rec       (lf_rec),
      .lf_mask      (lf_mask),
      .lf_busy      (lf_busy),
      .lf_fl_valid  (1'b0),
      .lf_fl_tag    (6'd0),
      .ri_valid     (ri_valid),
      .ri_tag       (ri_tag),
      .ri_vd        (ri_vd),
      .ri_vdold     (ri_vdold),
      .ri_eew       (ri_eew),
      .ri_demul     (ri_demul),
      .ri_nregs     (ri_nregs),
      .ps_valid     (ps_valid),
      .ps_ready     (ps_ready),
      .ps_ent       (ps_ent),
      .ps_tag       (ps_tag),
      .ps_kind      (ps_kind),
      .ps_fof       (ps_fof),
      .ps_ord       (ps_ord),
      .ps_window    (ps_window),
      .ps_reg       (ps_reg),
      .ps_last      (ps_last),
      .ps_pvalid    (ps_pvalid),
      .ps_line      (ps_line),
      .ps_piece     (ps_piece),
      .busy         (busy),
      .walk_busy    (walk_busy)
  );

  // VRF contents seen through port A
  logic [VLEN-1:0] vrf[128];
  logic [6:0] rd_pipe0;
  logic [6:0] rd_pipe1;
  logic rd_valid0;
  logic rd_valid1;

  int grant_pct = 80;
  int ready_pct = 80;
  int lf_ready_pct = 70;
  int failed = 0;
  int checked = 0;
  int beats = 0;
  int busy_cycles = 0;
  int lf_count = 0;
  bit lf_quick = 0;
  logic [5:0] lf_tag_q;
  elem_pass passes[$];
  elem_pass by_tag[64];

  always @(posedge clk) begin
    rd_valid1 <= rd_valid0;
    rd_pipe1  <= rd_pipe0;
    rd_valid0 <= pa_req_valid && pa_req_grant;
    rd_pipe0  <= pa_req_reg;
  end
  always @* begin
    pa_rsp_data = rd_valid1 ? vrf[rd_pipe1] : {16{32'hdead_beef}};
  end

  // Operand images in st by op-table entry, with their bad granules
  logic [VLEN-1:0] img[8][9];
  logic [VLEN/64-1:0] img_bad[8][9];
  logic img_p0_valid;
  logic img_p1_valid;
  logic [2:0] img_p0_ent;
  logic [2:0] img_p1_ent;
  logic [3:0] img_p0_idx;
  logic [3:0] img_p1_idx;
  logic err_exp_reg;
  elem_pass by_ent[8];
  int err_seen = 0;
  int poison_seen = 0;

  always @(posedge clk) begin
    img_p1_valid <= img_p0_valid;
    img_p1_ent   <= img_p0_ent;
    img_p1_idx   <= img_p0_idx;
    img_p0_valid <= rst_n && img_rd_valid;
    img_p0_ent   <= img_rd_ent;
    img_p0_idx   <= img_rd_idx;
  end

  // Bad bits are all ones outside a read, so a landing that is not an image
  // read must ignore them
  always @* begin
    img_rd_data = img_p1_valid ? img[img_p1_ent][img_p1_idx] : {16{32'hfeed_f00d}};
    img_rd_bad  = img_p1_valid ? img_bad[img_p1_ent][img_p1_idx] : '1;
  end

  // Image reads: each image at most once per pass, and a perform-pass read
  // that returns a bad granule is reported in the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      err_exp_reg <= 1'b0;
    end else begin
      elem_pass q;
      err_exp_reg <= 1'b0;
      if (img_rd_valid) begin
        q = by_ent[img_rd_ent];
        if (q == null || !q.store) begin
          fail($sformatf("image read of entry %0d with no store pass", img_rd_ent));
        end else if (img_rd_idx > 8) begin
          fail($sformatf("image read of index %0d", img_rd_idx));
        end else begin
          if (q.reads[img_rd_idx])
            fail($sformatf("entry %0d read image %0d twice in one pass", img_rd_ent, img_rd_idx));
          q.reads[img_rd_idx] = 1;
        end
      end
      if (img_p1_valid) begin
        q = by_ent[img_p1_ent];
        err_exp_reg <= (q != null) && !q.check && (img_bad[img_p1_ent][img_p1_idx] != 0);
      end
      if (img_err_valid !== err_exp_reg) begin
        fail($sformatf("img_err_valid %b, want %b", img_err_valid, err_exp_reg));
      end
      if (img_err_valid) err_seen++;
      if (poison_valid) begin
        q = by_ent[poison_ent];
        poison_seen++;
        if (q == null || !q.check) begin
          fail($sformatf("poison of entry %0d with no check pass", poison_ent));
        end else if (q.poison_seen) begin
          fail($sformatf("tag %0d: second poison report", q.tag));
        end else if (q.poison_exp < 0 || poison_elem != q.poison_exp) begin
          fail($sformatf(
               "tag %0d: poison at element %0d, want %0d", q.tag, poison_elem, q.poison_exp));
        end
        if (q != null) q.poison_seen = 1;
      end
    end
  end

  // Fill generator stand-in: busy for a few cycles after each start
  always @(posedge clk) begin
    if (!rst_n) begin
      lf_count <= 0;
    end else if (lf_valid && lf_ready) begin
      lf_count <= lf_quick ? 0 : 1 + ($urandom % 6);
      lf_tag_q <= lf_rec[`OJV_OP_TAG];
    end else if (lf_count > 0) begin
      lf_count <= lf_count - 1;
    end
  end
  assign lf_busy = (lf_count > 0);

  // The fill generator takes each live pass once, with its mask register
  always @(posedge clk) begin
    if (rst_n && lf_valid && lf_ready) begin
      elem_pass p;
      p = by_tag[lf_rec[`OJV_OP_TAG]];
      if (p != null && !p.killed) begin
        p.lf_taken++;
        if (p.lf_taken > 1) fail($sformatf("tag %0d offered to the fill generator twice", p.tag));
        if (!p.store && !p.rec[`OJV_OP_VM] && lf_mask != vrf[p.rec[`OJV_OP_VMASK]])
          fail($sformatf("tag %0d: lf_mask is not its mask register", p.tag));
      end
    end
  end

  always @(negedge clk) begin
    pa_req_grant <= ($urandom % 100) < grant_pct;
    ps_ready <= ($urandom % 100) < ready_pct;
    lf_ready <= !lf_busy && (($urandom % 100) < lf_ready_pct);
  end

  // Cycle watchdog: a stalled engine takes no pass and sends no beat
  int idle_cycles = 0;
  always @(posedge clk) begin
    if (!rst_n || pass_take || (ps_valid && ps_ready)) idle_cycles <= 0;
    else idle_cycles <= idle_cycles + 1;
    if (idle_cycles == 50000) begin
      fail("no pass taken and no beat sent for 50,000 cycles");
      $display("%0d passed, %0d failed", checked, failed);
      $finish;
    end
  end

  // A walker that repeats one group keeps sending beats, so the watchdog
  // above never fires. We also end the run when an offered pass waits that long.
  int offer_cycles = 0;
  always @(posedge clk) begin
    if (!rst_n || !pass_valid || pass_take) offer_cycles <= 0;
    else offer_cycles <= offer_cycles + 1;
    if (offer_cycles == 50000) begin
      fail("pass offered for 50,000 cycles and not taken");
      $display("%0d passed, %0d failed", checked, failed);
      $finish;
    end
  end

  // Flushed, so the first failures survive a run stopped from outside
  function automatic void fail(string msg);
    failed++;
    if (failed < 20) begin
      $display("FAIL %0t: %s", $time, msg);
      $fflush;
    end
  endfunction

  // Expected pieces of one pass, in walk order
  function automatic void expect_pieces(elem_pass p);
    logic [1:0] mop = p.rec[`OJV_OP_MOP];
    int nf = p.rec[`OJV_OP_NF];
    int eew = p.rec[`OJV_OP_EEW];
    int ieew = p.rec[`OJV_OP_IEEW];
    int demul = p.rec[`OJV_OP_DEMUL];
    int evl = p.rec[`OJV_OP_EVL];
    int vstart = p.rec[`OJV_OP_VSTART];
    bit vm = p.rec[`OJV_OP_VM];
    logic [63:0] base = p.rec[`OJV_OP_BASE];
    logic [63:0] stride = p.rec[`OJV_OP_STRIDE];
    logic [VLEN-1:0] mask = p.store ? img[p.ent][0] : vrf[p.rec[`OJV_OP_VMASK]];
    int vs2 = p.rec[`OJV_OP_VS2];
    int nb = 1 << eew;
    int lim = (p.store && p.limit < evl) ? p.limit : evl;
    int first_idx = vm ? 0 : 1;
    p.exp.delete();
    p.poison_exp = -1;
    for (int i = vstart; i < lim; i++) begin
      logic [63:0] seg;
      bit active = vm || mask[i];
      bit poisoned = 0;
      if (p.store) begin
        int ib = i << ieew;
        poisoned = (!vm && img_bad[p.ent][0][i/64]) ||
            (mop[0] && active && img_bad[p.ent][first_idx+ib/64][(ib%64)/8]);
      end
      if (poisoned && p.check && p.poison_exp < 0) p.poison_exp = i;
      if (!active || poisoned) continue;
      if (mop == `OJV_MOP_UNIT) seg = base + 64'((i * (nf + 1)) << eew);
      else if (mop == `OJV_MOP_STRIDE) seg = base + 64'(i) * stride;
      else begin
        int byte_at = i << ieew;
        logic [63:0] idx = 0;
        for (int b = 0; b < (1 << ieew); b++) begin
          if (p.store) idx[b*8+:8] = img[p.ent][first_idx+(byte_at+b)/64][((byte_at+b)%64)*8+:8];
          else idx[b*8+:8] = vrf[vs2+(byte_at+b)/64][((byte_at+b)%64)*8+:8];
        end
        seg = base + idx;
      end
      for (int f = 0; f <= nf; f++) begin
        logic [63:0] a = seg + 64'(f << eew);
        elem_piece_t pc;
        int off = a[5:0];
        int rel = (f << demul) + ((i << eew) >> 6);
        int rby = (i << eew) % 64;
        pc.line = a[63:6];
        pc.off  = off;
        pc.rel  = rel;
        pc.rby  = rby;
        pc.elem = i;
        if (off + nb > 64) begin
          pc.len = 63 - off;
          p.exp.push_back(pc);
          pc.line = a[63:6] + 1;
          pc.off  = 0;
          pc.len  = off + nb - 65;
          pc.rby  = rby + 64 - off;
          p.exp.push_back(pc);
        end else begin
          pc.len = nb - 1;
          p.exp.push_back(pc);
        end
      end
    end
  endfunction

  // Random legal list load
  function automatic elem_pass make_pass(int kind, logic [5:0] tag, logic [2:0] ent);
    elem_pass p = new;
    int mop, nf, eew, ieew, demul, max_e, evl, vstart;
    bit vm;
    logic [63:0] base, stride;
    p.rec = '0;
    mop   = (kind >= 0) ? kind : $urandom % 4;
    eew   = $urandom % 4;
    if (mop == `OJV_MOP_UNIT) nf = 1 + $urandom % 7;
    else nf = ($urandom % 3 == 0) ? $urandom % 8 : 0;
    demul = 0;
    while (((nf + 1) << (demul + 1)) <= 8 && ($urandom % 2)) demul++;
    max_e = (64 >> eew) << demul;
    ieew  = $urandom % 4;
    if (mop[0] && ((max_e << ieew) > 512)) max_e = 512 >> ieew;
    evl = 1 + $urandom % max_e;
    vstart = ($urandom % 4 == 0) ? $urandom % evl : 0;
    vm = $urandom % 2;
    base = {$urandom, $urandom};
    if ($urandom % 2) base[63:20] = '0;
    case ($urandom % 5)
      0: stride = 64'(1 << eew);
      1: stride = 0;
      2: stride = -64'($urandom % 300);
      3: stride = 64'($urandom % 4096);
      default: stride = {$urandom, $urandom};
    endcase
    p.tag = tag;
    p.ent = ent;
    p.rec[`OJV_OP_TAG] = tag;
    p.rec[`OJV_OP_MOP] = mop;
    p.rec[`OJV_OP_UMOP] = `OJV_UMOP_NORMAL;
    p.rec[`OJV_OP_NF] = nf;
    p.rec[`OJV_OP_EEW] = eew;
    p.rec[`OJV_OP_IEEW] = mop[0] ? ieew : 0;
    p.rec[`OJV_OP_DEMUL] = demul;
    p.rec[`OJV_OP_VM] = vm;
    p.rec[`OJV_OP_EVL] = evl;
    p.rec[`OJV_OP_VL] = evl;
    p.rec[`OJV_OP_VSTART] = vstart;
    p.rec[`OJV_OP_BASE] = base;
    p.rec[`OJV_OP_STRIDE] = stride;
    p.rec[`OJV_OP_VD] = 7'd64;
    p.rec[`OJV_OP_VS2] = 7'd8 * ($urandom % 8);
    p.rec[`OJV_OP_VMASK] = 7'd100 + $urandom % 20;
    p.rec[`OJV_OP_VDOLD] = 7'd72;
    p.rec[`OJV_OP_NREGS] = (nf + 1) << demul;
    return p;
  endfunction

  // Random list store pass: captured images copied from the VRF, and now and
  // then one or two bad granules in the images the pass reads
  function automatic elem_pass make_store(int kind, logic [5:0] tag, logic [2:0] ent, bit check);
    elem_pass p = make_pass(kind, tag, ent);
    int first_idx;
    int nimg;
    int evl;
    p.store = 1;
    p.check = check;
    p.rec[`OJV_OP_STORE] = 1'b1;
    first_idx = p.rec[`OJV_OP_VM] ? 0 : 1;
    if (!p.rec[`OJV_OP_VM]) img[ent][0] = vrf[p.rec[`OJV_OP_VMASK]];
    for (int r = 0; r < 8; r++) img[ent][first_idx+r] = vrf[p.rec[`OJV_OP_VS2]+r];
    for (int r = 0; r < 9; r++) img_bad[ent][r] = '0;
    nimg = first_idx + (p.rec[`OJV_OP_MOP] & 2'd1 ? 8 : 0);
    if (nimg > 0 && ($urandom % 100) < 40) begin
      int n = 1 + $urandom % 2;
      for (int b = 0; b < n; b++) img_bad[ent][$urandom%nimg][$urandom%(VLEN/64)] = 1'b1;
    end
    evl = p.rec[`OJV_OP_EVL];
    p.limit = evl;
    if (!check && ($urandom % 100) < 30) begin
      p.limit = p.rec[`OJV_OP_VSTART] + $urandom % (evl - p.rec[`OJV_OP_VSTART] + 1);
    end
    return p;
  endfunction

  // Trace with +trace
  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && rst_n) begin
      $display(
          "%0t take=%b pv=%b e_valid=%b w_valid=%b seek=%b wseg=%0d lim=%0d req=%b grant=%b ps_valid=%b ps_ready=%b last=%b pv=%b lf_valid=%b lf_ready=%b tag=%0d lfbusy=%b lfid=%0d p3id=%0d ptag=%0d wtag=%0d mreq=%b mhave=%b ireq=%b ihave=%b prep=%b lfd=%b",
          $time, pass_take, pass_valid, dut.u_setup.e_valid_reg, dut.u_walk.w_valid_reg,
          dut.u_walk.w_seek_reg, dut.u_walk.w_seg_reg, dut.u_walk.w_lim_reg, pa_req_valid,
          pa_req_grant, ps_valid, ps_ready, ps_last, ps_pvalid, lf_valid, lf_ready, ps_tag, lf_busy,
          dut.u_setup.lf_id_reg, dut.u_pipe.p3_head_reg[3:1], pass_rec[5:0], dut.u_walk.w_tag_reg,
          dut.u_setup.e_mask_req_reg, dut.u_setup.e_mask_have_reg, dut.u_setup.e_idx_req_reg,
          dut.u_setup.e_idx_have_reg, dut.u_setup.e_prep_reg, dut.u_setup.e_lf_done_reg);
    end
  end

  // Piece stream check
  always @(posedge clk) begin
    if (rst_n && ps_valid && ps_ready) begin
      elem_pass p;
      p = by_tag[ps_tag];
      beats++;
      if (p == null) begin
        fail($sformatf("beat of unknown tag %0d", ps_tag));
      end else if (!p.killed) begin
        if (ps_last && lf_busy && lf_tag_q == ps_tag) fail("last beat while fills are pending");
        if (!ps_last && ps_pvalid == 0) fail("empty beat that is not the last");
        if (ps_kind != (p.store ? `OJV_ITEM_STORE : `OJV_ITEM_LOAD)) fail("wrong beat kind");
        for (int k = 0; k < 4; k++) begin
          logic [PCW-1:0] pw;
          pw = ps_piece[k*PCW+:PCW];
          if (ps_pvalid[k]) begin
            elem_piece_t g;
            g.line = ps_line[k*58+:58];
            g.off  = pw[`OJV_PC_OFF];
            g.len  = pw[`OJV_PC_LEN];
            g.rel  = pw[`OJV_PC_REL];
            g.rby  = pw[`OJV_PC_RBY];
            g.elem = pw[`OJV_PC_ELEM];
            if (p.aborted) begin
              if (p.got < p.exp.size() && g != p.exp[p.got]) p.got = p.exp.size();
            end else if (p.got >= p.exp.size()) begin
              fail($sformatf("tag %0d: extra piece elem %0d", ps_tag, g.elem));
            end else if (g != p.exp[p.got]) begin
              fail($sformatf(
                   "tag %0d piece %0d: got line %h off %0d len %0d rel %0d rby %0d elem %0d, want line %h off %0d len %0d rel %0d rby %0d elem %0d",
                   ps_tag,
                   p.got,
                   g.line,
                   g.off,
                   g.len,
                   g.rel,
                   g.rby,
                   g.elem,
                   p.exp[p.got].line,
                   p.exp[p.got].off,
                   p.exp[p.got].len,
                   p.exp[p.got].rel,
                   p.exp[p.got].rby,
                   p.exp[p.got].elem
                   ));
            end else begin
              checked++;
            end
            p.got++;
          end
        end
        if (ps_last) begin
          if (!p.aborted && p.got != p.exp.size())
            fail($sformatf("tag %0d: last beat after %0d of %0d pieces", ps_tag, p.got, p.exp.size()
                 ));
          if (p.last_seen) fail($sformatf("tag %0d: second last beat", ps_tag));
          if (!p.store && !p.aborted && p.lf_taken != 1)
            fail($sformatf("tag %0d: last beat of a load never taken by the fill generator", ps_tag));
          if (p.check && p.poison_exp >= 0 && !p.poison_seen)
            fail($sformatf("tag %0d: last beat without the poison report", ps_tag));
          p.last_seen = 1;
          by_tag[ps_tag] = null;
        end
      end
    end
  end

  // Hold the named pass until the cycle it is taken; called at a negative edge
  task automatic wait_take();
    forever begin
      #1;
      if (pass_take) break;
      @(negedge clk);
    end
    @(negedge clk);
  endtask

  // ord stand-in: names passes in order, one ahead
  task automatic run_passes(int count, int kind, int abort_pct, int kill_pct = 0,
                            int store_pct = 0);
    int sent = 0;
    int next_tag = 0;
    while (sent < count) begin
      elem_pass p;
      while (by_tag[next_tag] != null) next_tag = (next_tag + 1) % 64;
      if (($urandom % 100) < store_pct) begin
        p = make_store(kind, next_tag[5:0], next_tag[2:0], 1'($urandom % 2));
        by_ent[p.ent] = p;
      end else begin
        p = make_pass(kind, next_tag[5:0], next_tag[2:0]);
      end
      expect_pieces(p);
      by_tag[next_tag] = p;
      passes.push_back(p);
      @(negedge clk);
      pass_valid = 1'b1;
      pass_rec   = p.rec;
      pass_ent   = p.ent;
      pass_limit = p.store ? p.limit : p.rec[`OJV_OP_EVL];
      pass_check = p.check;
      wait_take();
      pass_valid = 1'b0;
      if (!p.store && ($urandom % 100) < abort_pct) begin
        repeat ($urandom % 12) @(negedge clk);
        if (by_tag[p.tag] == p) begin
          p.aborted   = 1;
          abort_valid = 1'b1;
          abort_tag   = p.tag;
          @(negedge clk);
          abort_valid = 1'b0;
        end
      end
      if (($urandom % 100) < kill_pct) begin
        repeat ($urandom % 12) @(negedge clk);
        if (by_tag[p.tag] == p) begin
          p.killed   = 1;
          kill_valid = 1'b1;
          if (p.store) kill_ent = 8'd1 << p.ent;
          else kill_mask = 64'd1 << p.tag;
          @(negedge clk);
          kill_valid = 1'b0;
          kill_mask = '0;
          kill_ent = '0;
          by_tag[p.tag] = null;
        end
      end
      sent++;
      next_tag = (next_tag + 1) % 64;
    end
    fork
      begin
        while (busy || ps_valid) @(posedge clk);
      end
      begin
        repeat (100000) @(posedge clk);
        fail("timeout waiting for the engine to drain");
      end
    join_any
    disable fork;
    foreach (passes[i]) begin
      if (!passes[i].last_seen && !passes[i].killed)
        fail($sformatf("tag %0d: no last beat", passes[i].tag));
    end
    passes.delete();
  endtask

  // One pass alone, until the engine has drained
  task automatic run_one(elem_pass p);
    by_tag[p.tag] = p;
    if (p.store) by_ent[p.ent] = p;
    passes.push_back(p);
    @(negedge clk);
    pass_valid = 1'b1;
    pass_rec   = p.rec;
    pass_ent   = p.ent;
    pass_limit = p.store ? p.limit : p.rec[`OJV_OP_EVL];
    pass_check = p.check;
    wait_take();
    pass_valid = 1'b0;
    while (busy || ps_valid) @(posedge clk);
    repeat (4) @(posedge clk);
    if (!p.last_seen) fail($sformatf("tag %0d: no last beat", p.tag));
    passes.delete();
  endtask

  // Store pass of the directed poison cases, images cleared to a known state
  function automatic elem_pass poison_pass(logic [1:0] mop, int eew, int ieew, int evl, int vstart,
                                           bit vm, bit check, int tag);
    elem_pass p = new;
    p.tag = 6'(tag);
    p.ent = 3'(tag % 8);
    p.store = 1;
    p.check = check;
    p.limit = evl;
    p.rec = '0;
    p.rec[`OJV_OP_TAG] = p.tag;
    p.rec[`OJV_OP_STORE] = 1'b1;
    p.rec[`OJV_OP_MOP] = mop;
    p.rec[`OJV_OP_EEW] = 2'(eew);
    p.rec[`OJV_OP_IEEW] = 2'(ieew);
    p.rec[`OJV_OP_DEMUL] = 2'd3;
    p.rec[`OJV_OP_VM] = vm;
    p.rec[`OJV_OP_EVL] = 10'(evl);
    p.rec[`OJV_OP_VL] = 10'(evl);
    p.rec[`OJV_OP_VSTART] = 10'(vstart);
    p.rec[`OJV_OP_BASE] = 64'h8000;
    p.rec[`OJV_OP_STRIDE] = 64'd24;
    p.rec[`OJV_OP_VD] = 7'd64;
    p.rec[`OJV_OP_VS2] = 7'd8;
    p.rec[`OJV_OP_NREGS] = 4'd8;
    for (int r = 0; r < 9; r++) begin
      img[p.ent][r] = vrf[1+2*r];
      img_bad[p.ent][r] = '0;
    end
    if (!vm) img[p.ent][0] = '1;
    return p;
  endfunction

  // Run the check pass of a case, then its perform pass, which must drop the
  // poisoned elements and report every bad image read
  task automatic poison_case(string name, elem_pass chk, int want, int reads_bad);
    elem_pass prf = new;
    int errs;
    expect_pieces(chk);
    if (chk.poison_exp != want)
      fail($sformatf("%s: model poisons element %0d, expected %0d", name, chk.poison_exp, want
           ));
    run_one(chk);
    if (want >= 0 && !chk.poison_seen) fail($sformatf("%s: no poison report", name));
    prf.tag = chk.tag + 6'd1;
    prf.ent = chk.ent;
    prf.store = 1;
    prf.check = 0;
    prf.limit = chk.limit;
    prf.rec = chk.rec;
    prf.rec[`OJV_OP_TAG] = prf.tag;
    expect_pieces(prf);
    errs = err_seen;
    run_one(prf);
    if (err_seen - errs != reads_bad)
      fail($sformatf("%s: %0d image error reports, want %0d", name, err_seen - errs, reads_bad));
    $display("%-28s poison at %0d, perform pass %0d pieces, %0d error reports", name,
             chk.poison_exp, prf.exp.size(), err_seen - errs);
  endtask

  task automatic run_poison_directed();
    elem_pass p;

    // Mask granule 1 (elements 64 to 127) of a strided store, from vstart 70;
    // elements 64 to 80 are masked off and 70 still counts
    p = poison_pass(`OJV_MOP_STRIDE, 0, 0, 200, 70, 1'b0, 1'b1, 40);
    for (int i = 64; i <= 80; i++) img[p.ent][0][i] = 1'b0;
    img_bad[p.ent][0] = 8'b0000_0010;
    poison_case("mask granule", p, 70, 1);

    // Index granule 5 of vsuxei64: element 5
    p = poison_pass(`OJV_MOP_IDXU, 3, 3, 8, 0, 1'b1, 1'b1, 42);
    img_bad[p.ent][0] = 8'b0010_0000;
    poison_case("index granule", p, 5, 1);

    // Index granules 5 and 7 of a masked vsuxei64 with element 5 masked off:
    // a bad index counts only for an active element, so element 7
    p = poison_pass(`OJV_MOP_IDXU, 3, 3, 8, 0, 1'b0, 1'b1, 44);
    img[p.ent][0][5] = 1'b0;
    img_bad[p.ent][1] = 8'b1010_0000;
    poison_case("index granule, masked off", p, 7, 1);

    // Lowest of two: mask granule 3 (elements 192 to 255) and index granule 4
    // of index register 1 (elements 96 to 103) of vsuxei8, with 96 to 99
    // masked off, so element 100
    p = poison_pass(`OJV_MOP_IDXU, 0, 0, 300, 0, 1'b0, 1'b1, 46);
    for (int i = 96; i <= 99; i++) img[p.ent][0][i] = 1'b0;
    img_bad[p.ent][0] = 8'b0000_1000;
    img_bad[p.ent][2] = 8'b0001_0000;
    poison_case("lowest of two", p, 100, 2);

    // A bad granule that no element reads is still reported in a perform pass
    p = poison_pass(`OJV_MOP_IDXU, 3, 3, 4, 0, 1'b1, 1'b1, 48);
    img_bad[p.ent][0] = 8'b1000_0000;
    poison_case("unused granule", p, -1, 1);
  endtask

  // Back-to-back short gathers: vluxei64 at LMUL 1, eight elements
  task automatic run_short(int count, bit masked, output real rate);
    int first_cycle = -1;
    int cycles = 0;
    int next_tag = 0;
    int elems = 0;
    grant_pct = 100;
    ready_pct = 100;
    lf_ready_pct = 100;
    lf_quick = 1;
    fork
      begin
        forever begin
          @(posedge clk);
          cycles++;
          if (ps_valid && first_cycle < 0) first_cycle = cycles;
        end
      end
      begin
        @(negedge clk);
        for (int n = 0; n < count; n++) begin
          elem_pass p = new;
          p.tag = next_tag[5:0];
          p.ent = next_tag[2:0];
          p.rec = '0;
          p.rec[`OJV_OP_TAG] = p.tag;
          p.rec[`OJV_OP_MOP] = `OJV_MOP_IDXU;
          p.rec[`OJV_OP_EEW] = 2'd3;
          p.rec[`OJV_OP_IEEW] = 2'd3;
          p.rec[`OJV_OP_VM] = !masked;
          p.rec[`OJV_OP_EVL] = 10'd8;
          p.rec[`OJV_OP_BASE] = 64'h1000;
          p.rec[`OJV_OP_VD] = 7'd64;
          p.rec[`OJV_OP_VS2] = 7'd16 + n % 8;
          p.rec[`OJV_OP_VMASK] = 7'd127;
          p.rec[`OJV_OP_NREGS] = 4'd1;
          expect_pieces(p);
          elems += 8;
          by_tag[p.tag] = p;
          passes.push_back(p);
          pass_valid = 1'b1;
          pass_rec   = p.rec;
          pass_ent   = p.ent;
          pass_limit = 10'd8;
          wait_take();
          next_tag = (next_tag + 1) % 64;
        end
        pass_valid = 1'b0;
        while (busy || ps_valid) @(posedge clk);
      end
    join_any
    disable fork;
    rate = real'(elems) / real'(cycles - first_cycle + 1);
    foreach (passes[i]) if (!passes[i].last_seen) fail("short pass without last beat");
    passes.delete();
    grant_pct = 80;
    ready_pct = 80;
    lf_ready_pct = 70;
    lf_quick = 0;
  endtask

  initial begin
    real rate;
    string phase_name[8] = '{
        "strided",
        "indexed",
        "segment",
        "mixed",
        "abort",
        "kill",
        "list stores",
        "store kill"
    };
    int phase_count[8] = '{300, 300, 300, 600, 300, 300, 400, 300};
    int phase_kind[8] = '{`OJV_MOP_STRIDE, `OJV_MOP_IDXU, `OJV_MOP_UNIT, -1, -1, -1, -1, -1};
    int phase_abort[8] = '{0, 0, 0, 0, 30, 0, 0, 0};
    int phase_kill[8] = '{0, 0, 0, 0, 0, 30, 0, 20};
    int phase_store[8] = '{0, 0, 0, 0, 0, 0, 100, 50};
    pass_valid = 1'b0;
    pass_rec   = '0;
    pass_ent   = '0;
    pass_limit = '0;
    pass_check = 1'b0;
    foreach (img[e, r]) begin
      img[e][r] = '0;
      img_bad[e][r] = '0;
    end
    kill_valid = 1'b0;
    kill_ent = '0;
    kill_mask = '0;
    abort_valid = 1'b0;
    abort_tag = '0;
    foreach (vrf[r]) for (int w = 0; w < 16; w++) vrf[r][w*32+:32] = $urandom;
    // Small indices in part of the index registers, so lines are shared
    for (int r = 0; r < 32; r++)
    if (r % 2) for (int b = 0; b < 64; b++) vrf[r][b*8+:8] = $urandom % 4;
    for (int r = 16; r < 24; r++)
    for (int w = 0; w < 8; w++) vrf[r][w*64+:64] = 64'((w % 4) * 8 + (w / 4) * 4096);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Each phase runs through the one call of run_passes below, because every
    // call of a task is inlined by Verilator
    for (int phase = 0; phase < 8; phase++) begin
      run_passes(phase_count[phase], phase_kind[phase], phase_abort[phase], phase_kill[phase],
                 phase_store[phase]);
      if (phase != 6)
        $display("%-12s%0d pieces checked, %0d failures", phase_name[phase], checked, failed);
      else
        $display(
            "%-12s%0d pieces checked, %0d poison reports, %0d image errors, %0d failures",
            phase_name[phase],
            checked,
            poison_seen,
            err_seen,
            failed
        );
    end
    run_poison_directed();
    if (poison_seen == 0 || err_seen == 0) fail("no poison or image error seen");
    run_short(64, 1'b0, rate);
    $display("vluxei64 LMUL 1, 8 elements, unmasked: %0.3f elements/cycle at the piece stream",
             rate);
    run_short(64, 1'b1, rate);
    $display("vluxei64 LMUL 1, 8 elements, masked: %0.3f elements/cycle at the piece stream", rate);

    $display("%0d passed, %0d failed", checked, failed);
    $finish;
  end

endmodule
