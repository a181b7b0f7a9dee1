// Unit testbench of ojv_agu_coal and ojv_agu_lfill against a reference splitter and coalescer

`include "ojv_defs.vh"

// One piece of the reference splitter, with its line
typedef struct packed {
  logic [57:0] line;
  logic [28:0] pc;
} coal_piece_t;

typedef struct packed {
  logic [1:0]   kind;
  logic         last;
  logic [2:0]   ent;
  logic [5:0]   tag;
  logic         fof;
  logic [63:0]  va;
  logic [63:0]  bmask;
  logic [9:0]   elem;
  logic [6:0]   rg;
  logic         ord;
  logic         check;
  logic [231:0] pieces;
} coal_item_t;

typedef struct packed {
  logic [3:0]   pvalid;
  logic         last;
  logic [231:0] lines;
  logic [115:0] pcs;
} coal_beat_t;

// A pass of the element engine: its op, piece stream and expected items
class coal_pass;
  int idx;
  bit store;
  int mop;
  int nf;
  int eew;
  int demul;
  int evl;
  int vstart;
  bit vm;
  bit fof;
  bit check;
  logic [511:0] mask;
  logic [63:0] base;
  logic [63:0] stride;
  logic [63:0] index[512];
  logic [2:0] ent;
  logic [5:0] tag;
  logic [6:0] vd;
  coal_piece_t pieces[$];
  coal_beat_t beats[$];
  coal_item_t items[$];
  // Register byte (rel * 64 + byte) of every active field-element byte, to its address
  logic [63:0] byte_va[int];
  int got;
  bit killed;
  bit started;
  bit sent;
  int kill_beat;
  int kill_delay;
endclass

class lfill_op;
  int idx;
  logic [`OJV_OP_W-1:0] rec;
  logic [511:0] mask;
  logic [6:0] fill_reg[$];
  logic [63:0] fill_bmask[$];
  int got;
  bit killed;
  int kill_at;
endclass

module tb_ojv_coal;

  localparam VLEN = 512;
  localparam NUM_OPS = 8;
  localparam MOP_SEG = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Coalescer ports
  logic                 kill_valid;
  logic [  NUM_OPS-1:0] kill_ent;
  logic [         63:0] kill_mask;
  logic                 ps_valid;
  wire                  ps_ready;
  logic [          2:0] ps_ent;
  logic [          5:0] ps_tag;
  logic [          1:0] ps_kind;
  logic                 ps_fof;
  logic                 ps_ord;
  logic                 ps_window;
  logic                 ps_check;
  logic [          6:0] ps_reg;
  logic                 ps_last;
  logic [          3:0] ps_pvalid;
  logic [        231:0] ps_line;
  logic [        115:0] ps_piece;
  wire                  lq_valid;
  logic                 lq_ready;
  wire  [          1:0] lq_kind;
  wire                  lq_last;
  wire  [          2:0] lq_ent;
  wire  [          5:0] lq_tag;
  wire                  lq_fof;
  wire  [         63:0] lq_va;
  wire  [         63:0] lq_bmask;
  wire  [          9:0] lq_elem;
  wire  [          6:0] lq_reg;
  wire                  lq_list;
  wire                  lq_ord;
  wire                  lq_check;
  wire  [        231:0] lq_pieces;
  wire                  coal_busy;

  // Fill generator ports
  logic                 lf_valid;
  wire                  lf_ready;
  logic [`OJV_OP_W-1:0] lf_rec;
  logic [     VLEN-1:0] lf_mask;
  wire                  fl_valid;
  logic                 fl_ready;
  wire  [          5:0] fl_tag;
  wire  [          6:0] fl_reg;
  wire  [         63:0] fl_bmask;
  wire                  lfill_busy;

  ojv_agu_coal #(
      .VLEN   (VLEN),
      .NUM_OPS(NUM_OPS)
  ) u_coal (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill_valid(kill_valid),
      .kill_ent  (kill_ent),
      .kill_mask (kill_mask),
      .ps_valid  (ps_valid),
      .ps_ready  (ps_ready),
      .ps_ent    (ps_ent),
      .ps_tag    (ps_tag),
      .ps_kind   (ps_kind),
      .ps_fof    (ps_fof),
      .ps_ord    (ps_ord),
      .ps_window (ps_window),
      .ps_check  (ps_check),
      .ps_reg    (ps_reg),
      .ps_last   (ps_last),
      .ps_pvalid (ps_pvalid),
      .ps_line   (ps_line),
      .ps_piece  (ps_piece),
      .lq_valid  (lq_valid),
      .lq_ready  (lq_ready),
      .lq_kind   (lq_kind),
      .lq_last   (lq_last),
      .lq_ent    (lq_ent),
      .lq_tag    (lq_tag),
      .lq_fof    (lq_fof),
      .lq_va     (lq_va),
      .lq_bmask  (lq_bmask),
      .lq_elem   (lq_elem),
      .lq_reg    (lq_reg),
      .lq_list   (lq_list),
      .lq_ord    (lq_ord),
      .lq_check  (lq_check),
      .lq_pieces (lq_pieces),
      .busy      (coal_busy)
  );

  ojv_agu_lfill #(
      .VLEN(VLEN)
  ) u_lfill (
      .clk       (clk),
      .rst_n     (rst_n),
      .kill_valid(kill_valid),
      .kill_mask (kill_mask),
      .lf_valid  (lf_valid),
      .lf_ready  (lf_ready),
      .lf_rec    (lf_rec),
      .lf_mask   (lf_mask),
      .fl_valid  (fl_valid),
      .fl_ready  (fl_ready),
      .fl_tag    (fl_tag),
      .fl_reg    (fl_reg),
      .fl_bmask  (fl_bmask),
      .busy      (lfill_busy)
  );

  // Scoreboard
  int       passed;
  int       failed;
  int       cycle;
  int       made;
  int       passes_checked;
  int       passes_killed;
  int       items_seen;
  int       end_items;
  int       split_pieces;
  int       full_lines;
  int       fills_checked;
  int       fill_kills;
  coal_pass live           [$];
  coal_pass cur;
  int       beat_pos;
  int       kill_wait;
  coal_pass kill_after;
  lfill_op  lf_live        [$];
  lfill_op  lf_cur;
  int       lf_made;

  // Phase knobs
  bit       running;
  int       phase_ops;
  int       gap_pct;
  int       ready_pct;
  int       kill_pct;
  int       mode;
  int       first_in_cycle;
  int       last_out_cycle;
  int       stream_elems;
  int       stream_items;

  localparam MODE_RANDOM = 0;
  localparam MODE_PAIRS = 1;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic logic [63:0] rand64();
    return {$urandom, $urandom};
  endfunction

  function automatic logic [511:0] rand512(int density);
    logic [511:0] v;
    for (int b = 0; b < 512; b++) v[b] = chance(density);
    return v;
  endfunction

  task automatic fail(string what);
    failed++;
    if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [28:0] make_pc(int off, int len, int rel, int rby, int elem);
    logic [28:0] pc;
    pc = '0;
    pc[`OJV_PC_VALID] = 1'b1;
    pc[`OJV_PC_OFF] = 6'(off);
    pc[`OJV_PC_LEN] = 3'(len);
    pc[`OJV_PC_REL] = 3'(rel);
    pc[`OJV_PC_RBY] = 6'(rby);
    pc[`OJV_PC_ELEM] = 10'(elem);
    return pc;
  endfunction

  // Reference splitter: field elements in walk order, split at line ends
  function automatic void split(coal_pass p);
    int nbytes;
    nbytes = 1 << p.eew;
    p.pieces.delete();
    p.byte_va.delete();
    for (int i = p.vstart; i < p.evl; i++) begin
      if (!p.vm && !p.mask[i]) continue;
      for (int f = 0; f <= p.nf; f++) begin
        logic [63:0] va;
        int rel;
        int rby;
        int off;
        int first;
        coal_piece_t pc;
        case (p.mop)
          `OJV_MOP_STRIDE: va = p.base + 64'(i) * p.stride + 64'(f << p.eew);
          `OJV_MOP_IDXU, `OJV_MOP_IDXO: va = p.base + p.index[i] + 64'(f << p.eew);
          default: va = p.base + 64'((i * (p.nf + 1) + f) << p.eew);
        endcase
        rel = (f << p.demul) + ((i << p.eew) >> 6);
        rby = (i << p.eew) % 64;
        off = int'(va[5:0]);
        first = (64 - off < nbytes) ? 64 - off : nbytes;
        pc.line = va[63:6];
        pc.pc = make_pc(off, first - 1, rel, rby, i);
        p.pieces.push_back(pc);
        if (first < nbytes) begin
          logic [63:0] va2;
          va2 = va + 64'(first);
          pc.line = va2[63:6];
          pc.pc = make_pc(0, nbytes - first - 1, rel, rby + first, i);
          p.pieces.push_back(pc);
          split_pieces++;
        end
        for (int b = 0; b < nbytes; b++) p.byte_va[rel*64+rby+b] = va + 64'(b);
      end
    end
  endfunction

  // Beats of up to four pieces, valid pieces placed in order with random gaps
  function automatic void make_beats(coal_pass p, bit dense);
    int pos;
    pos = 0;
    p.beats.delete();
    while (pos < p.pieces.size()) begin
      coal_beat_t bt;
      int n;
      int slot;
      bt = '0;
      n  = dense ? 4 : 1 + ($urandom % 4);
      if (!dense && chance(3)) n = 0;
      if (n > p.pieces.size() - pos) n = p.pieces.size() - pos;
      slot = 0;
      for (int k = 0; k < n; k++) begin
        // Leave a gap when the rest still fits
        while (!dense && (4 - slot > n - k) && chance(25)) slot++;
        bt.pvalid[slot] = 1'b1;
        bt.lines[slot*58+:58] = p.pieces[pos].line;
        bt.pcs[slot*29+:29] = p.pieces[pos].pc;
        pos++;
        slot++;
      end
      p.beats.push_back(bt);
    end
    if (p.beats.size() == 0 || chance(20)) begin
      coal_beat_t bt;
      bt = '0;
      p.beats.push_back(bt);
    end
    p.beats[p.beats.size()-1].last = 1'b1;
  endfunction

  function automatic coal_item_t close_line(coal_pass p, logic [57:0] line, logic [28:0] pcs[$]);
    coal_item_t it;
    it = '0;
    it.kind = p.store ? `OJV_ITEM_STORE : `OJV_ITEM_LOAD;
    it.ent = p.ent;
    it.tag = p.tag;
    it.fof = p.fof;
    it.va = {line, 6'd0};
    it.rg = p.vd;
    it.ord = (p.mop == `OJV_MOP_IDXO);
    it.check = p.check;
    it.elem = pcs[0][`OJV_PC_ELEM];
    for (int k = 0; k < pcs.size(); k++) begin
      int off;
      int len;
      it.pieces[k*29+:29] = pcs[k];
      off = pcs[k][`OJV_PC_OFF];
      len = pcs[k][`OJV_PC_LEN];
      for (int b = off; b <= off + len; b++) it.bmask[b] = 1'b1;
    end
    if (pcs.size() == 8) full_lines++;
    return it;
  endfunction

  // Reference coalescer: runs, or unordered indexed windows of four open lines
  function automatic void coalesce(coal_pass p);
    logic [57:0] open_line[$];
    logic [28:0] open_pcs[$][$];
    int window;
    bit win_mode;
    win_mode = (p.mop == `OJV_MOP_IDXU);
    window   = -1;
    p.items.delete();
    foreach (p.pieces[n]) begin
      logic [57:0] line;
      logic [28:0] pc;
      int w;
      int found;
      logic [28:0] one[$];
      line = p.pieces[n].line;
      pc = p.pieces[n].pc;
      w = int'(pc[`OJV_PC_ELEM]) >> 3;
      if (win_mode && w != window) begin
        while (open_line.size() > 0) begin
          p.items.push_back(close_line(p, open_line.pop_front(), open_pcs.pop_front()));
        end
        window = w;
      end
      found = -1;
      foreach (open_line[o]) if (open_line[o] == line) found = o;
      if (found >= 0 && open_pcs[found].size() < 8) begin
        open_pcs[found].push_back(pc);
        continue;
      end
      if (found >= 0) begin
        // A full line closes with every line opened before it
        for (int o = 0; o <= found; o++) begin
          p.items.push_back(close_line(p, open_line.pop_front(), open_pcs.pop_front()));
        end
      end else if (open_line.size() == (win_mode ? 4 : 1)) begin
        p.items.push_back(close_line(p, open_line.pop_front(), open_pcs.pop_front()));
      end
      open_line.push_back(line);
      one.push_back(pc);
      open_pcs.push_back(one);
    end
    while (open_line.size() > 0) begin
      p.items.push_back(close_line(p, open_line.pop_front(), open_pcs.pop_front()));
    end
    if (p.items.size() == 0) begin
      coal_item_t it;
      it = '0;
      it.kind = p.store ? `OJV_ITEM_STORE_END : `OJV_ITEM_LOAD_END;
      it.ent = p.ent;
      it.tag = p.tag;
      it.fof = p.fof;
      it.rg = p.vd;
      it.check = p.check;
      p.items.push_back(it);
    end
    p.items[p.items.size()-1].last = 1'b1;
  endfunction

  // Random op of the element engine
  function automatic coal_pass new_pass(int idx);
    coal_pass p;
    int vlmax;
    int imode;
    logic [63:0] region;
    p = new;
    p.idx = idx;
    p.store = chance(40);
    p.check = p.store && chance(50);
    p.fof = 1'b0;
    p.ent = 3'(idx);
    p.tag = 6'(idx);
    p.vd = 7'($urandom % 120);
    case ($urandom % 4)
      0: p.mop = `OJV_MOP_STRIDE;
      1: p.mop = `OJV_MOP_IDXU;
      2: p.mop = `OJV_MOP_IDXO;
      default: p.mop = MOP_SEG;
    endcase
    p.eew = $urandom % 4;
    p.nf  = chance(50) ? 0 : $urandom % 8;
    if (p.mop == MOP_SEG && p.nf == 0) p.nf = 1 + $urandom % 7;
    p.demul = $urandom % 4;
    while (((p.nf + 1) << p.demul) > 8) p.demul--;
    vlmax = (64 << p.demul) >> p.eew;
    p.evl = chance(30) ? vlmax : 1 + $urandom % vlmax;
    p.vstart = chance(70) ? 0 : $urandom % p.evl;
    p.vm = chance(50);
    p.mask = rand512(chance(20) ? 90 : 50);
    p.base = chance(50) ? rand64() : 64'($urandom % 4096);
    case ($urandom % 5)
      0: p.stride = 64'((p.nf + 1) << p.eew);
      1: p.stride = 64'($urandom % 200);
      2: p.stride = -64'($urandom % 200);
      3: p.stride = 64'd0;
      default: p.stride = rand64();
    endcase
    imode  = $urandom % 4;
    region = rand64();
    for (int i = 0; i < 512; i++) begin
      case (imode)
        0: p.index[i] = 64'($urandom % (1 << 20));
        1: p.index[i] = 64'($urandom % 256);
        2: p.index[i] = rand64();
        default: p.index[i] = {region[63:8], 8'd0} + 64'(((i >> 3) << 7) + ($urandom % 128));
      endcase
    end
    if (chance(15) && p.fof == 0 && !p.store) p.fof = 1'b1;
    split(p);
    make_beats(p, chance(30));
    coalesce(p);
    return p;
  endfunction

  // A perform pass cut at its trap element must give a prefix of the check
  // pass's lines, in the same order, for the page list to line up
  function automatic int prefix_cut(coal_pass p);
    coal_pass q;
    int limit;
    bit ok;
    q = new;
    q.idx = p.idx;
    q.store = p.store;
    q.mop = p.mop;
    q.ent = p.ent;
    q.tag = p.tag;
    q.vd = p.vd;
    limit = p.vstart + $urandom % (p.evl - p.vstart + 1);
    foreach (p.pieces[n]) begin
      if (int'(p.pieces[n].pc[`OJV_PC_ELEM]) < limit) q.pieces.push_back(p.pieces[n]);
    end
    coalesce(q);
    ok = 1'b1;
    if (q.pieces.size() > 0) begin
      if (q.items.size() > p.items.size()) ok = 1'b0;
      foreach (q.items[n]) if (n < p.items.size() && q.items[n].va != p.items[n].va) ok = 1'b0;
    end
    return ok ? -1 : limit;
  endfunction

  // vluxei64 whose every 8 elements fall in two lines
  function automatic coal_pass pairs_pass(int idx, int demul);
    coal_pass p;
    p = new;
    p.idx = idx;
    p.store = 1'b0;
    p.fof = 1'b0;
    p.ent = 3'(idx);
    p.tag = 6'(idx);
    p.vd = 7'(8 * ($urandom % 15));
    p.mop = `OJV_MOP_IDXU;
    p.eew = 3;
    p.nf = 0;
    p.demul = demul;
    p.evl = (64 << demul) >> 3;
    p.vstart = 0;
    p.vm = 1'b1;
    p.mask = '1;
    p.base = {rand64() >> 20, 20'd0};
    for (int w = 0; w < p.evl / 8; w++) begin
      logic [63:0] line_a;
      logic [63:0] line_b;
      line_a = 64'($urandom % 16384) << 6;
      line_b = line_a + 64'(64 * (1 + $urandom % 100));
      for (int e = 0; e < 8; e++) begin
        p.index[w*8+e] = (chance(50) ? line_a : line_b) + 64'(8 * ($urandom % 8));
      end
      // Both lines are used
      p.index[w*8] = line_a + 64'(8 * ($urandom % 8));
      p.index[w*8+1+$urandom%7] = line_b + 64'(8 * ($urandom % 8));
    end
    split(p);
    make_beats(p, 1'b1);
    coalesce(p);
    return p;
  endfunction

  function automatic bit key_hit(coal_pass p, logic [NUM_OPS-1:0] ents, logic [63:0] tags);
    return p.store ? ents[p.ent] : tags[p.tag];
  endfunction

  // Checks of one finished pass against its field elements
  task automatic check_bytes(coal_pass p);
    int seen  [int];
    bit ok;
    int lines;
    ok = 1'b1;
    lines = 0;
    foreach (p.items[n]) begin
      if (p.items[n].kind == `OJV_ITEM_LOAD_END || p.items[n].kind == `OJV_ITEM_STORE_END) continue;
      lines++;
      for (int k = 0; k < 8; k++) begin
        logic [28:0] pc;
        pc = p.items[n].pieces[k*29+:29];
        if (!pc[`OJV_PC_VALID]) continue;
        for (int b = 0; b <= pc[`OJV_PC_LEN]; b++) begin
          int key;
          logic [63:0] va;
          key = int'(pc[`OJV_PC_REL]) * 64 + int'(pc[`OJV_PC_RBY]) + b;
          va  = p.items[n].va + 64'(pc[`OJV_PC_OFF]) + 64'(b);
          if (!p.byte_va.exists(key) || p.byte_va[key] != va) ok = 1'b0;
          if (seen.exists(key)) seen[key]++;
          else seen[key] = 1;
        end
      end
    end
    foreach (p.byte_va[key]) if (!seen.exists(key) || seen[key] != 1) ok = 1'b0;
    if (!ok) fail($sformatf("pass %0d: active bytes not carried exactly once", p.idx));
    else passed++;
  endtask

  int lf_kill_wait;

  // Line stream and piece stream
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      coal_item_t got;
      bit hold_beat;
      bit hold_kill;
      hold_beat = ps_valid && !ps_ready;
      hold_kill = 1'b0;
      fill_side();
      got.kind   = lq_kind;
      got.last   = lq_last;
      got.ent    = lq_ent;
      got.tag    = lq_tag;
      got.fof    = lq_fof;
      got.va     = lq_va;
      got.bmask  = lq_bmask;
      got.elem   = lq_elem;
      got.rg     = lq_reg;
      got.ord    = lq_ord;
      got.check  = lq_check;
      got.pieces = lq_pieces;

      // Item out
      if (lq_valid && lq_ready) begin
        bit dropped;
        dropped = 1'b0;
        if (kill_valid) begin
          foreach (live[n]) begin
            if (!live[n].killed && live[n].ent == lq_ent && live[n].tag == lq_tag && key_hit(
                    live[n], kill_ent, kill_mask
                ))
              dropped = 1'b1;
          end
        end
        if (!dropped) begin
          int found;
          found = -1;
          foreach (live[n]) begin
            if (found < 0 && live[n].ent == lq_ent && live[n].tag == lq_tag &&
                live[n].got < live[n].items.size())
              found = n;
          end
          if (found < 0) begin
            fail($sformatf("item of no live pass (ent %0d tag %0d)", lq_ent, lq_tag));
          end else if (live[found].killed) begin
            fail($sformatf("item of killed pass %0d", live[found].idx));
          end else begin
            coal_item_t exp;
            exp = live[found].items[live[found].got];
            if (got.kind == `OJV_ITEM_LOAD_END || got.kind == `OJV_ITEM_STORE_END) begin
              got.va = '0;
              got.rg = exp.rg;
              got.ord = exp.ord;
              got.pieces = '0;
              end_items++;
            end
            if (!lq_list) fail("lq_list low on a coalescer item");
            if (got !== exp) begin
              fail($sformatf(
                   "pass %0d item %0d: got va %h elem %0d bmask %h last %0d, expected va %h elem %0d bmask %h last %0d",
                   live[found].idx,
                   live[found].got,
                   got.va,
                   got.elem,
                   got.bmask,
                   got.last,
                   exp.va,
                   exp.elem,
                   exp.bmask,
                   exp.last
                   ));
            end
            if (live[found].got > 0 && exp.elem < live[found].items[live[found].got-1].elem &&
                !(got.kind == `OJV_ITEM_LOAD_END || got.kind == `OJV_ITEM_STORE_END))
              fail("items out of element order");
            live[found].got++;
            items_seen++;
            last_out_cycle <= cycle;
            if (live[found].got == live[found].items.size()) begin
              passes_checked++;
              passed++;
              check_bytes(live[found]);
            end
          end
        end
      end

      // Kill of this cycle: the killed passes drop everything not yet out
      if (kill_valid) begin
        foreach (live[n]) begin
          if (live[n].started && live[n].got < live[n].items.size() && key_hit(
                  live[n], kill_ent, kill_mask
              ) && !live[n].killed) begin
            live[n].killed = 1'b1;
            passes_killed++;
          end
        end
        // The engine stops a killed pass at once
        if (cur != null && cur.killed) cur = null;
      end
      for (int n = live.size() - 1; n >= 0; n--) begin
        if (live[n].killed || live[n].got == live[n].items.size()) begin
          if (live[n] != cur) live.delete(n);
        end
      end

      // Beat taken; a beat of a pass killed in this cycle is dropped
      if (ps_valid && ps_ready && cur != null) begin
        if (first_in_cycle < 0) first_in_cycle <= cycle;
        beat_pos++;
        if (beat_pos == cur.beats.size()) begin
          cur.sent = 1'b1;
          if (cur.kill_delay >= 0 && kill_after == null) begin
            kill_after = cur;
            kill_wait  = cur.kill_delay;
          end
          cur = null;
        end
      end

      // Next kill, from the piece stream and from the fill side
      begin
        logic [NUM_OPS-1:0] ke;
        logic [63:0] km;
        bit kv;
        ke = '0;
        km = '0;
        kv = 1'b0;
        if (kill_after != null && kill_wait == 0) begin
          kv = 1'b1;
          if (kill_after.store) ke[kill_after.ent] = 1'b1;
          else km[kill_after.tag] = 1'b1;
          kill_after = null;
        end else if (kill_after != null) begin
          kill_wait--;
        end
        if (cur != null && cur.kill_beat == beat_pos) begin
          kv = 1'b1;
          if (cur.store) ke[cur.ent] = 1'b1;
          else km[cur.tag] = 1'b1;
          cur.started = 1'b1;
          cur = null;
          // A beat already offered stays until the kill removes it
          hold_kill = hold_beat;
        end
        if (lf_kill_wait == 0 && lf_live.size() > 0) begin
          kv = 1'b1;
          km[lf_live[0].rec[`OJV_OP_TAG]] = 1'b1;
        end
        if (lf_kill_wait >= 0) lf_kill_wait--;
        kill_valid <= kv;
        kill_ent   <= ke;
        kill_mask  <= km;
      end

      // Next pass and beat
      if (cur == null && running && made < phase_ops) begin
        if (mode == MODE_PAIRS) cur = pairs_pass(made, (made % 2) ? 3 : 0);
        else cur = new_pass(made);
        if (cur.store) begin
          int cut;
          cut = prefix_cut(cur);
          if (cut >= 0)
            fail($sformatf("pass %0d: lines cut at element %0d are not a prefix", cur.idx, cut));
          else passed++;
        end
        cur.kill_beat  = -1;
        cur.kill_delay = -1;
        if (chance(kill_pct)) begin
          if (chance(60)) cur.kill_beat = $urandom % (cur.beats.size() + 1);
          else cur.kill_delay = $urandom % 6;
        end
        if (mode == MODE_PAIRS) begin
          stream_elems += cur.evl;
          stream_items += cur.items.size();
        end
        live.push_back(cur);
        made++;
        beat_pos = 0;
      end
      if (!hold_kill) ps_valid <= 1'b0;
      if (cur != null && !(cur.kill_beat == beat_pos) && (hold_beat || !chance(gap_pct))) begin
        coal_beat_t bt;
        bt = cur.beats[beat_pos];
        cur.started = 1'b1;
        ps_valid  <= 1'b1;
        ps_ent    <= cur.ent;
        ps_tag    <= cur.tag;
        ps_kind   <= cur.store ? `OJV_ITEM_STORE : `OJV_ITEM_LOAD;
        ps_fof    <= cur.fof;
        ps_ord    <= (cur.mop == `OJV_MOP_IDXO);
        ps_window <= (cur.mop == `OJV_MOP_IDXU);
        ps_check  <= cur.check;
        ps_reg    <= cur.vd;
        ps_last   <= bt.last;
        ps_pvalid <= bt.pvalid;
        ps_line   <= bt.lines;
        ps_piece  <= bt.pcs;
      end
      lq_ready <= chance(ready_pct);
    end
  end

  // Reference fills from the element definitions: register r + (i x EEW) / 64 of field f
  function automatic void fill_model(lfill_op o);
    int eew;
    int demul;
    int nf;
    int evl;
    int vstart;
    bit vm;
    bit vta;
    bit vma;
    logic [63:0] bm[8];
    int nregs;
    eew = o.rec[`OJV_OP_EEW];
    demul = o.rec[`OJV_OP_DEMUL];
    nf = o.rec[`OJV_OP_NF];
    evl = o.rec[`OJV_OP_EVL];
    vstart = o.rec[`OJV_OP_VSTART];
    vm = o.rec[`OJV_OP_VM];
    vta = o.rec[`OJV_OP_VTA];
    vma = o.rec[`OJV_OP_VMA];
    nregs = (nf + 1) << demul;
    for (int r = 0; r < 8; r++) bm[r] = '0;
    for (int f = 0; f <= nf; f++) begin
      for (int i = 0; i < ((64 << demul) >> eew); i++) begin
        bit agn;
        int r;
        agn = (i >= evl) ? vta : (i >= vstart && !vm && !o.mask[i] && vma);
        r   = (f << demul) + ((i << eew) >> 6);
        for (int b = 0; b < (1 << eew); b++) if (agn) bm[r][((i<<eew)%64)+b] = 1'b1;
      end
    end
    o.fill_reg.delete();
    o.fill_bmask.delete();
    if (o.rec[`OJV_OP_STORE]) return;
    for (int r = 0; r < nregs; r++) begin
      if (bm[r] != 0) begin
        o.fill_reg.push_back(o.rec[`OJV_OP_VD] + 7'(r));
        o.fill_bmask.push_back(bm[r]);
      end
    end
  endfunction

  function automatic lfill_op new_lfill(int idx);
    lfill_op o;
    int eew;
    int nf;
    int demul;
    int vlmax;
    int evl;
    o = new;
    o.idx = idx;
    o.rec = '0;
    eew = $urandom % 4;
    nf = chance(50) ? 0 : $urandom % 8;
    demul = $urandom % 4;
    while (((nf + 1) << demul) > 8) demul--;
    vlmax = (64 << demul) >> eew;
    // Fractional EMUL: fewer elements than the one register holds
    if (demul == 0 && chance(30)) vlmax = vlmax >> (1 + $urandom % 3);
    if (vlmax == 0) vlmax = 1;
    evl = chance(30) ? vlmax : 1 + $urandom % vlmax;
    o.rec[`OJV_OP_TAG] = 6'(idx);
    o.rec[`OJV_OP_STORE] = chance(10);
    o.rec[`OJV_OP_MOP] = 2'(1 + $urandom % 3);
    o.rec[`OJV_OP_NF] = 3'(nf);
    o.rec[`OJV_OP_EEW] = 2'(eew);
    o.rec[`OJV_OP_DEMUL] = 2'(demul);
    o.rec[`OJV_OP_VM] = chance(40);
    o.rec[`OJV_OP_VTA] = chance(60);
    o.rec[`OJV_OP_VMA] = chance(60);
    o.rec[`OJV_OP_EVL] = 10'(evl);
    o.rec[`OJV_OP_VL] = 10'(evl);
    o.rec[`OJV_OP_VSTART] = 10'(chance(70) ? 0 : $urandom % evl);
    o.rec[`OJV_OP_VD] = 7'(8 * ($urandom % 15));
    o.rec[`OJV_OP_NREGS] = 4'((nf + 1) << demul);
    o.mask = rand512(chance(20) ? 95 : 50);
    o.kill_at = (kill_pct > 0 && chance(15)) ? $urandom % 6 : -1;
    fill_model(o);
    return o;
  endfunction

  // Fill stream, called from the clocked block above
  task automatic fill_side();
    begin
      if (fl_valid && fl_ready) begin
        if (lf_live.size() == 0) begin
          fail("fill with no op");
        end else if (lf_live[0].killed) begin
          fail($sformatf("fill of killed op %0d", lf_live[0].idx));
        end else if (!(kill_valid && kill_mask[fl_tag])) begin
          begin
            lfill_op o;
            o = lf_live[0];
            if (o.got >= o.fill_reg.size()) begin
              fail($sformatf("extra fill of op %0d reg %0d", o.idx, fl_reg));
            end else if (fl_tag != o.rec[`OJV_OP_TAG] || fl_reg != o.fill_reg[o.got] ||
                         fl_bmask != o.fill_bmask[o.got]) begin
              fail($sformatf(
                   "op %0d fill %0d: got reg %0d bmask %h, expected reg %0d bmask %h",
                   o.idx,
                   o.got,
                   fl_reg,
                   fl_bmask,
                   o.fill_reg[o.got],
                   o.fill_bmask[o.got]
                   ));
              o.got++;
            end else begin
              o.got++;
            end
          end
        end
      end
      if (fl_valid && fl_bmask == '0) fail("fill with no byte");
      if (kill_valid) begin
        foreach (lf_live[n]) begin
          if (kill_mask[lf_live[n].rec[`OJV_OP_TAG]] && !lf_live[n].killed) begin
            lf_live[n].killed = 1'b1;
            fill_kills++;
          end
        end
      end

      // An op is finished when the generator is idle again
      if (lf_live.size() > 0 && !lfill_busy && !lf_valid && lf_live[0] != lf_cur) begin
        lfill_op o;
        o = lf_live.pop_front();
        if (!o.killed) begin
          if (o.got != o.fill_reg.size())
            fail($sformatf("op %0d: %0d fills, expected %0d", o.idx, o.got, o.fill_reg.size()));
          else passed++;
          fills_checked++;
        end
      end

      // Next op
      if (lf_valid && lf_ready) begin
        lf_cur   <= null;
        lf_valid <= 1'b0;
        lf_kill_wait = lf_cur.kill_at;
      end
      if (!lf_valid && lf_cur == null && running && lf_made < phase_ops && lf_live.size() == 0 &&
          mode == MODE_RANDOM && !chance(
              gap_pct
          )) begin
        lfill_op o;
        o = new_lfill(lf_made);
        lf_made++;
        lf_live.push_back(o);
        lf_cur   <= o;
        lf_valid <= 1'b1;
        lf_rec   <= o.rec;
        lf_mask  <= o.mask;
      end
      fl_ready <= chance(ready_pct);
    end
  endtask

  task automatic run_phase(string name, int m, int ops, int gap, int ready, int kills);
    int f0;
    int k0;
    int i0;
    int e0;
    int timeout;
    f0 = failed;
    k0 = passes_killed;
    i0 = items_seen;
    e0 = end_items;
    mode = m;
    phase_ops = ops;
    gap_pct = gap;
    ready_pct = ready;
    kill_pct = kills;
    made = 0;
    lf_made = 0;
    first_in_cycle = -1;
    stream_elems = 0;
    stream_items = 0;
    running = 1;
    timeout = 0;
    while ((made < phase_ops || cur != null || live.size() > 0 || kill_after != null ||
            (mode == MODE_RANDOM && (lf_made < phase_ops || lf_live.size() > 0))) &&
           timeout < 400000) begin
      @(posedge clk);
      timeout++;
    end
    running = 0;
    repeat (4) @(posedge clk);
    if (timeout >= 400000) fail($sformatf("%s: timed out", name));
    if (coal_busy) fail($sformatf("%s: coalescer busy after the last pass", name));
    foreach (live[n]) fail($sformatf("%s: pass %0d never finished", name, live[n].idx));
    live.delete();
    $display("%-10s %0d passes, %0d killed, %0d items, %0d end items, %0d failures", name, ops,
             passes_killed - k0, items_seen - i0, end_items - e0, failed - f0);
  endtask

  initial begin
    real rate;
    void'($urandom(32'd20261221));
    passed = 0;
    failed = 0;
    cycle = 0;
    running = 0;
    cur = null;
    kill_after = null;
    kill_wait = 0;
    lf_cur = null;
    lf_kill_wait = -1;
    beat_pos = 0;
    passes_checked = 0;
    passes_killed = 0;
    items_seen = 0;
    end_items = 0;
    split_pieces = 0;
    full_lines = 0;
    fills_checked = 0;
    fill_kills = 0;
    kill_valid = 1'b0;
    kill_ent = '0;
    kill_mask = '0;
    ps_valid = 1'b0;
    ps_ent = '0;
    ps_tag = '0;
    ps_kind = '0;
    ps_fof = 1'b0;
    ps_ord = 1'b0;
    ps_window = 1'b0;
    ps_check = 1'b0;
    ps_reg = '0;
    ps_last = 1'b0;
    ps_pvalid = '0;
    ps_line = '0;
    ps_piece = '0;
    lq_ready = 1'b0;
    lf_valid = 1'b0;
    lf_rec = '0;
    lf_mask = '0;
    fl_ready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_phase("random", MODE_RANDOM, 1500, 30, 60, 0);
    run_phase("full", MODE_RANDOM, 800, 0, 100, 0);
    run_phase("kill", MODE_RANDOM, 1500, 20, 50, 20);

    run_phase("pairs", MODE_PAIRS, 64, 0, 100, 0);
    rate = real'(stream_elems) / real'(last_out_cycle - first_in_cycle + 1);
    $display(
        "vluxei64, 8 elements in 2 lines: %0d elements, %0d items in %0d cycles, %.2f elements/cycle",
        stream_elems, stream_items, last_out_cycle - first_in_cycle + 1, rate);
    if (stream_items != stream_elems / 4) fail("8-in-2 windows did not give two items each");
    else passed++;
    if (rate < 2.5) fail("8-in-2 gather below 2.5 elements per cycle");
    else passed++;

    $display("%0d split pieces, %0d full lines, %0d fill ops checked, %0d fill kills",
             split_pieces, full_lines, fills_checked, fill_kills);
    if (split_pieces == 0 || full_lines == 0 || end_items == 0 || fill_kills == 0)
      fail("a stimulus class was never produced");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ojv_coal failed");
    $finish;
  end

endmodule
