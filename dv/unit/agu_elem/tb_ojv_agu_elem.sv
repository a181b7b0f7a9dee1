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
  logic                 kill_valid;
  logic [  NUM_OPS-1:0] kill_ent;
  logic [         63:0] kill_mask;
  logic                 abort_valid;
  logic [          5:0] abort_tag;
  logic                 pa_req_valid;
  logic [          6:0] pa_req_reg;
  logic                 pa_req_grant;
  logic [     VLEN-1:0] pa_rsp_data;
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
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_valid  (pass_valid),
      .pass_take   (pass_take),
      .pass_ent    (pass_ent),
      .pass_rec    (pass_rec),
      .pass_limit  (pass_limit),
      .kill_valid  (kill_valid),
      .kill_ent    (kill_ent),
      .kill_mask   (kill_mask),
      .abort_valid (abort_valid),
      .abort_tag   (abort_tag),
      .pa_req_valid(pa_req_valid),
      .pa_req_reg  (pa_req_reg),
      .pa_req_grant(pa_req_grant),
      .pa_rsp_data (pa_rsp_data),
      .lf_valid    (lf_valid),
      .lf_ready    (lf_ready),
      .lf_rec      (lf_rec),
      .lf_mask     (lf_mask),
      .lf_busy     (lf_busy),
      .ri_valid    (ri_valid),
      .ri_tag      (ri_tag),
      .ri_vd       (ri_vd),
      .ri_vdold    (ri_vdold),
      .ri_eew      (ri_eew),
      .ri_demul    (ri_demul),
      .ri_nregs    (ri_nregs),
      .ps_valid    (ps_valid),
      .ps_ready    (ps_ready),
      .ps_ent      (ps_ent),
      .ps_tag      (ps_tag),
      .ps_kind     (ps_kind),
      .ps_fof      (ps_fof),
      .ps_ord      (ps_ord),
      .ps_window   (ps_window),
      .ps_reg      (ps_reg),
      .ps_last     (ps_last),
      .ps_pvalid   (ps_pvalid),
      .ps_line     (ps_line),
      .ps_piece    (ps_piece),
      .busy        (busy),
      .walk_busy   (walk_busy)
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

  always @(negedge clk) begin
    pa_req_grant <= ($urandom % 100) < grant_pct;
    ps_ready <= ($urandom % 100) < ready_pct;
    lf_ready <= !lf_busy && (($urandom % 100) < lf_ready_pct);
  end

  function automatic void fail(string msg);
    failed++;
    if (failed < 20) $display("FAIL %0t: %s", $time, msg);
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
    logic [VLEN-1:0] mask = vrf[p.rec[`OJV_OP_VMASK]];
    int vs2 = p.rec[`OJV_OP_VS2];
    int nb = 1 << eew;
    for (int i = vstart; i < evl; i++) begin
      logic [63:0] seg;
      if (!vm && !mask[i]) continue;
      if (mop == `OJV_MOP_UNIT) seg = base + 64'((i * (nf + 1)) << eew);
      else if (mop == `OJV_MOP_STRIDE) seg = base + 64'(i) * stride;
      else begin
        int byte_at = i << ieew;
        logic [63:0] idx = 0;
        for (int b = 0; b < (1 << ieew); b++) begin
          idx[b*8+:8] = vrf[vs2+(byte_at+b)/64][((byte_at+b)%64)*8+:8];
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

  // Trace with +trace
  bit trace;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && rst_n) begin
      $display(
          "%0t take=%b pv=%b e_valid=%b w_valid=%b seek=%b wseg=%0d lim=%0d req=%b grant=%b ps_valid=%b ps_ready=%b last=%b pv=%b lf_valid=%b lf_ready=%b tag=%0d lfbusy=%b lfid=%0d p3id=%0d ptag=%0d wtag=%0d mreq=%b mhave=%b ireq=%b ihave=%b prep=%b lfd=%b",
          $time, pass_take, pass_valid, dut.e_valid_reg, dut.w_valid_reg, dut.w_seek_reg,
          dut.w_seg_reg, dut.w_lim_reg, pa_req_valid, pa_req_grant, ps_valid, ps_ready, ps_last,
          ps_pvalid, lf_valid, lf_ready, ps_tag, lf_busy, dut.lf_id_reg,
          dut.u_pipe.p3_head_reg[3:1], pass_rec[5:0], dut.w_tag_reg, dut.e_mask_req_reg,
          dut.e_mask_have_reg, dut.e_idx_req_reg, dut.e_idx_have_reg, dut.e_prep_reg,
          dut.e_lf_done_reg);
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
  task automatic run_passes(int count, int kind, int abort_pct, int kill_pct = 0);
    int sent = 0;
    int next_tag = 0;
    while (sent < count) begin
      elem_pass p;
      while (by_tag[next_tag] != null) next_tag = (next_tag + 1) % 64;
      p = make_pass(kind, next_tag[5:0], next_tag[2:0]);
      expect_pieces(p);
      by_tag[next_tag] = p;
      passes.push_back(p);
      @(negedge clk);
      pass_valid = 1'b1;
      pass_rec   = p.rec;
      pass_ent   = p.ent;
      pass_limit = p.rec[`OJV_OP_EVL];
      wait_take();
      pass_valid = 1'b0;
      if (($urandom % 100) < abort_pct) begin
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
          kill_mask  = 64'd1 << p.tag;
          @(negedge clk);
          kill_valid = 1'b0;
          kill_mask = '0;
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
    pass_valid = 1'b0;
    pass_rec = '0;
    pass_ent = '0;
    pass_limit = '0;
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

    run_passes(300, `OJV_MOP_STRIDE, 0);
    $display("strided     %0d pieces checked, %0d failures", checked, failed);
    run_passes(300, `OJV_MOP_IDXU, 0);
    $display("indexed     %0d pieces checked, %0d failures", checked, failed);
    run_passes(300, `OJV_MOP_UNIT, 0);
    $display("segment     %0d pieces checked, %0d failures", checked, failed);
    run_passes(600, -1, 0);
    $display("mixed       %0d pieces checked, %0d failures", checked, failed);
    run_passes(300, -1, 30);
    $display("abort       %0d pieces checked, %0d failures", checked, failed);
    run_passes(300, -1, 0, 30);
    $display("kill        %0d pieces checked, %0d failures", checked, failed);
    run_short(64, 1'b0, rate);
    $display("vluxei64 LMUL 1, 8 elements, unmasked: %0.3f elements/cycle at the piece stream",
             rate);
    run_short(64, 1'b1, rate);
    $display("vluxei64 LMUL 1, 8 elements, masked: %0.3f elements/cycle at the piece stream", rate);

    $display("%0d passed, %0d failed", checked, failed);
    $finish;
  end

endmodule
