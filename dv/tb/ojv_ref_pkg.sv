// Transaction-level reference model of the RVV 1.0 vector memory instructions
// Model arithmetic mixes int with narrow port fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package ojv_ref_pkg;

  localparam int VLENB = 64;
  localparam int NUM_PREGS = 128;

  typedef bit [VLENB*8-1:0] vreg_t;

  // Exception causes
  localparam int CAUSE_ILLEGAL = 2;
  localparam int CAUSE_LD_ACCESS = 5;
  localparam int CAUSE_ST_ACCESS = 7;
  localparam int CAUSE_LD_PAGE = 13;
  localparam int CAUSE_ST_PAGE = 15;
  localparam int CAUSE_HW_ERROR = 19;

  // TLB reply status
  localparam int TLB_OK = 0;
  localparam int TLB_PAGE_FAULT = 1;
  localparam int TLB_ACCESS_FAULT = 2;
  localparam int TLB_MISS = 3;

  // umop encodings
  localparam int UMOP_NORMAL = 0;
  localparam int UMOP_WHOLE = 8;
  localparam int UMOP_MASK = 11;
  localparam int UMOP_FOF = 16;

  // Run identity and result
  string test_name = "none";
  int unsigned seed = 1;
  bit failed = 0;

  function automatic void fail(string msg);
    if (!failed) begin
      failed = 1;
      $display("FAIL %s seed=%0d: %s", test_name, seed, msg);
      $fatal(1);
    end
  endfunction

  function automatic void info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction

  // Page table
  typedef struct packed {
    bit valid;
    bit r;
    bit w;
    bit af;
    bit [35:0] ppn;
  } pte_t;

  pte_t page_table[longint unsigned];

  // One byte a committed store still owes AXI. A store whose elements write one
  // byte several times owes every value in element order; writes may skip the
  // earlier ones (merged in one line) but never the last. Two elements or two
  // stores may carry one value, so a write can match several entries; maybe
  // marks every entry the byte may hold now, and the byte is done once the
  // last entry may be held.
  typedef struct {
    byte unsigned value;
    longint unsigned committed_at;
    int seq;
    bit last;
    bit maybe;
  } pend_t;

  // Micro-op as the core dispatches it
  typedef struct {
    bit store;
    bit [1:0] mop;
    bit [4:0] umop;
    bit [2:0] nf;
    bit [2:0] width;
    bit vm;
    bit [7:0] vtype;
    bit vill;
    int vl;
    int vstart;
    longint unsigned base;
    longint unsigned stride;
    // architectural registers (the core renames them)
    int avd;
    int avs2;
    // physical registers (raw ops give them directly)
    int vd;
    int vs2;
    int vmask;
    int vdold;
    bit raw;
  } op_t;

  typedef struct {
    bit legal;
    bit noop;
    bit whole;
    bit mask_op;
    bit fof;
    bit strided;
    bit indexed;
    int ebytes;
    int ibytes;
    int nfields;
    int rpf;
    int group_regs;
    int idx_regs;
    int evl;
  } dec_t;

  typedef struct {
    bit trap;
    int causes;    // bit c set for every acceptable cause c
    int vstart;
    bit vl_valid;
    int vl;
  } cpl_t;

  // Model and AXI memories: bytes never written read as a hash of their address
  byte unsigned ref_mem[longint unsigned];
  bit [VLENB*8-1:0] axi_mem[longint unsigned];

  // Injected AXI errors per line: 2 SLVERR, 3 DECERR
  bit [1:0] rd_err[longint unsigned];
  bit [1:0] wr_err[longint unsigned];

  // Lines whose read beat the AXI model holds past the read watchdog limit
  int rd_timeout[longint unsigned];

  // Lines whose read beat the AXI model holds for the given number of cycles,
  // below the read watchdog limit
  int rd_hold[longint unsigned];

  // Lines whose B response the AXI model holds for the given number of cycles
  int wr_hold[longint unsigned];

  // Store bytes committed and not yet written over AXI, oldest first
  pend_t pending[longint unsigned][$];

  // SECDED error plans of the reference model. A line in rb_dbe has a double
  // error in the granules set in its byte, in every beat of it that the
  // reassembly buffer takes. The image poison applies to the check pass of the
  // next strided or indexed store: granules of the mask image and of each index
  // image register.
  bit [7:0] rb_dbe[longint unsigned];
  bit img_poison_on = 0;
  bit [7:0] img_poison_mask = 0;
  bit [7:0] img_poison_idx[8];

  // Model functions live in a class so that Verilator compiles each once
  class ojv_ref;
    static function void map_page(longint unsigned vpn, longint unsigned ppn, bit r = 1, bit w = 1,
                                  bit af = 0, bit valid = 1);
      pte_t pte;
      pte.valid = valid;
      pte.r = r;
      pte.w = w;
      pte.af = af;
      pte.ppn = ppn[35:0];
      page_table[vpn] = pte;
    endfunction

    static function int translate(longint unsigned va, bit store, output longint unsigned pa);
      longint unsigned vpn = va >> 12;
      pte_t pte;
      pa = 0;
      if (!page_table.exists(vpn)) return TLB_PAGE_FAULT;
      pte = page_table[vpn];
      if (!pte.valid) return TLB_PAGE_FAULT;
      if (pte.af) return TLB_ACCESS_FAULT;
      if (store ? !pte.w : !pte.r) return TLB_PAGE_FAULT;
      pa = {16'h0, pte.ppn, va[11:0]};
      return TLB_OK;
    endfunction


    static function byte unsigned init_byte(longint unsigned pa);
      longint unsigned x = (pa ^ (longint'(seed) << 40)) * 64'h9E3779B97F4A7C15;
      x = x ^ (x >> 29);
      x = x * 64'hBF58476D1CE4E5B9;
      return x[47:40];
    endfunction

    static function bit [VLENB*8-1:0] init_line(longint unsigned line);
      bit [VLENB*8-1:0] data;
      for (int k = 0; k < VLENB; k++) data[k*8+:8] = init_byte((line << 6) + k);
      return data;
    endfunction

    static function byte unsigned ref_rd(longint unsigned pa);
      if (ref_mem.exists(pa)) return ref_mem[pa];
      return init_byte(pa);
    endfunction

    static function bit [VLENB*8-1:0] axi_rd_line(longint unsigned line);
      if (axi_mem.exists(line)) return axi_mem[line];
      return init_line(line);
    endfunction

    // Preload a byte in both memories (between tests only)
    static function void poke(longint unsigned pa, byte unsigned value);
      bit [VLENB*8-1:0] data = axi_rd_line(pa >> 6);
      data[pa[5:0]*8+:8] = value;
      axi_mem[pa>>6] = data;
      ref_mem[pa] = value;
    endfunction

    static function int lmul_eighths(bit [2:0] vlmul);
      case (vlmul)
        3'd0: return 8;
        3'd1: return 16;
        3'd2: return 32;
        3'd3: return 64;
        3'd5: return 1;
        3'd6: return 2;
        3'd7: return 4;
        default: return 0;
      endcase
    endfunction

    static function int width_bytes(bit [2:0] width);
      case (width)
        3'd0: return 1;
        3'd5: return 2;
        3'd6: return 4;
        3'd7: return 8;
        default: return 0;
      endcase
    endfunction

    // Decode and legality
    static function dec_t decode(op_t op);
      dec_t d;
      bit   ok = 1;
      int   wbytes = width_bytes(op.width);
      int   sew_bytes = 1 << op.vtype[4:3];
      int   lmul8 = lmul_eighths(op.vtype[2:0]);
      int   emul8 = 0;
      int   iemul8 = 0;
      int   irpf = 1;
      d = '{default: 0};
      d.nfields = op.nf + 1;

      if (op.mop == 0) begin
        case (op.umop)
          UMOP_NORMAL: ;
          UMOP_WHOLE: d.whole = 1;
          UMOP_MASK: d.mask_op = 1;
          UMOP_FOF: begin
            d.fof = 1;
            if (op.store) ok = 0;
          end
          default: ok = 0;
        endcase
      end else if (op.mop == 2) d.strided = 1;
      else d.indexed = 1;

      if (wbytes == 0) begin
        ok = 0;
        wbytes = 1;
      end

      if (d.whole) begin
        if (!(op.nf inside {3'd0, 3'd1, 3'd3, 3'd7})) ok = 0;
        if (!op.vm) ok = 0;
        d.ebytes = wbytes;
        d.nfields = 1;
        d.rpf = op.nf + 1;
        d.group_regs = d.rpf;
        d.evl = d.rpf * VLENB / d.ebytes;
      end else if (d.mask_op) begin
        if (op.nf != 0) ok = 0;
        if (!op.vm) ok = 0;
        d.ebytes = 1;
        d.rpf = 1;
        d.group_regs = 1;
        d.evl = (op.vl + 7) / 8;
      end else begin
        if (op.vill) ok = 0;
        if (op.vtype[5]) ok = 0;
        if (lmul8 == 0) begin
          ok = 0;
          lmul8 = 8;
        end
        if (d.indexed) begin
          d.ebytes = sew_bytes;
          emul8 = lmul8;
          d.ibytes = wbytes;
          if ((wbytes * lmul8) < sew_bytes) ok = 0;
          else iemul8 = wbytes * lmul8 / sew_bytes;
          if (iemul8 > 64) ok = 0;
          irpf = (iemul8 > 8) ? iemul8 / 8 : 1;
          d.idx_regs = irpf;
        end else begin
          d.ebytes = wbytes;
          if ((wbytes * lmul8) < sew_bytes) ok = 0;
          else emul8 = wbytes * lmul8 / sew_bytes;
        end
        if (emul8 > 64) ok = 0;
        if (emul8 * d.nfields > 64) ok = 0;
        d.rpf = (emul8 > 8) ? emul8 / 8 : 1;
        d.group_regs = d.rpf * d.nfields;
        d.evl = op.vl;
      end

      if ((op.vd % d.rpf) != 0) ok = 0;
      if (op.vd + d.group_regs - 1 > NUM_PREGS - 1) ok = 0;
      if (d.indexed) begin
        if ((op.vs2 % irpf) != 0) ok = 0;
        if (op.vs2 + d.idx_regs - 1 > NUM_PREGS - 1) ok = 0;
      end

      d.legal = ok;
      d.noop  = ok && (d.evl == 0 || op.vstart >= d.evl);
      if (!ok) begin
        d.group_regs = 0;
        d.idx_regs   = 0;
      end
      return d;
    endfunction

    // Element addresses
    static function longint unsigned index_value(dec_t d, vreg_t idx[8], input int i);
      longint unsigned value = 0;
      int pos = i * d.ibytes;
      for (int b = 0; b < d.ibytes; b++) value[b*8+:8] = idx[(pos+b)/VLENB][((pos+b)%VLENB)*8+:8];
      return value;
    endfunction

    static function longint unsigned elem_va(op_t op, dec_t d, vreg_t idx[8], input int i,
                                             input int f);
      longint unsigned li = longint'(i);
      longint unsigned lf = longint'(f);
      longint unsigned eb = longint'(d.ebytes);
      if (d.whole || d.mask_op) return op.base + li * eb;
      if (d.strided) return op.base + li * op.stride + lf * eb;
      if (d.indexed) return op.base + index_value(d, idx, i) + lf * eb;
      return op.base + (li * longint'(d.nfields) + lf) * eb;
    endfunction

    static function bit elem_active(op_t op, dec_t d, vreg_t mask, input int i);
      if (i < op.vstart || i >= d.evl) return 0;
      if (op.vm) return 1;
      return mask[i];
    endfunction

    // Causes of one element: page faults, TLB access faults, read error lines
    static function int elem_causes(op_t op, dec_t d, vreg_t idx[8], input int i);
      int causes = 0;
      longint unsigned va, pa;
      int status;
      for (int f = 0; f < d.nfields; f++) begin
        va = elem_va(op, d, idx, i, f);
        for (int b = 0; b < d.ebytes; b++) begin
          status = translate(va + longint'(b), op.store, pa);
          if (status == TLB_PAGE_FAULT) causes |= 1 << (op.store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE);
          else if (status == TLB_ACCESS_FAULT)
            causes |= 1 << (op.store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS);
          else if (!op.store && (rd_err.exists(pa >> 6) || rd_timeout.exists(pa >> 6)))
            causes |= 1 << CAUSE_LD_ACCESS;
          else if (!op.store && rb_dbe.exists(pa >> 6) && rb_dbe[pa>>6][pa[5:3]])
            causes |= 1 << CAUSE_HW_ERROR;
        end
      end
      return causes;
    endfunction

    // Lowest faulting active element, -1 when none
    static function int find_fault(op_t op, dec_t d, vreg_t mask, vreg_t idx[8], output int causes);
      causes = 0;
      for (int i = op.vstart; i < d.evl; i++) begin
        if (!elem_active(op, d, mask, i)) continue;
        causes = elem_causes(op, d, idx, i);
        if (causes != 0) return i;
      end
      return -1;
    endfunction

    static function cpl_t expect_cpl(op_t op, dec_t d, vreg_t mask, vreg_t idx[8]);
      cpl_t c;
      int e, causes;
      c = '{default: 0};
      if (!d.legal) begin
        c.trap   = 1;
        c.causes = 1 << CAUSE_ILLEGAL;
        c.vstart = op.vstart;
        return c;
      end
      if (d.noop) return c;
      e = find_fault(op, d, mask, idx, causes);
      if (op.store && img_poison_on && (d.strided || d.indexed)) begin
        int p = poison_elem(op, d, mask);
        if (p >= 0 && (e < 0 || p < e)) begin
          e = p;
          causes = 1 << CAUSE_HW_ERROR;
        end else if (p >= 0 && p == e) causes |= 1 << CAUSE_HW_ERROR;
      end
      if (e < 0) return c;
      if (d.fof && e > 0) begin
        c.vl_valid = 1;
        c.vl = e;
        return c;
      end
      c.trap   = 1;
      c.causes = causes;
      c.vstart = e;
      return c;
    endfunction

    // Lowest element from vstart to evl whose mask bit lies in a poisoned
    // image granule (active or not), or that is active and whose index lies in
    // one; -1 when none
    static function int poison_elem(op_t op, dec_t d, vreg_t mask);
      for (int i = op.vstart; i < d.evl; i++) begin
        if (!op.vm && img_poison_mask[i/64]) return i;
        if (d.indexed) begin
          int pos = i * d.ibytes;
          if (img_poison_idx[pos/VLENB][(pos%VLENB)/8] && elem_active(op, d, mask, i)) return i;
        end
      end
      return -1;
    endfunction

    static function string cpl_str(cpl_t c);
      if (c.trap) return $sformatf("trap causes=%0h vstart=%0d", c.causes, c.vstart);
      if (c.vl_valid) return $sformatf("done vl=%0d", c.vl);
      return "done";
    endfunction

    static function string op_str(op_t op);
      string kind;
      dec_t  d = decode(op);
      if (op.mop == 2) kind = $sformatf("strided stride=%0d", longint'(op.stride));
      else if (op.mop == 1) kind = $sformatf("indexed-unordered ieew=%0d vs2=%0d(p%0d)",
                                             width_bytes(op.width) * 8, op.avs2, op.vs2);
      else if (op.mop == 3) kind = $sformatf("indexed-ordered ieew=%0d vs2=%0d(p%0d)",
                                             width_bytes(op.width) * 8, op.avs2, op.vs2);
      else if (op.umop == UMOP_WHOLE) kind = $sformatf("whole nf+1=%0d", op.nf + 1);
      else if (op.umop == UMOP_MASK) kind = "mask";
      else if (op.umop == UMOP_FOF) kind = "fof";
      else kind = "unit";
      return $sformatf(
          "%s %s eew=%0d nf=%0d vm=%0d vtype=%02h vill=%0d vl=%0d vstart=%0d base=%h vd=%0d(p%0d) legal=%0d evl=%0d",
          op.store ? "st" : "ld",
          kind,
          width_bytes(
              op.width
          ) * 8,
          op.nf,
          op.vm,
          op.vtype,
          op.vill,
          op.vl,
          op.vstart,
          op.base,
          op.avd,
          op.vd,
          d.legal,
          d.evl
      );
    endfunction

    // Load result check at commit. old is the architectural value before the load,
    // snap what the destination group held at dispatch, act what it holds now.
    // Returns "" or a description of the first wrong byte; newv is the new value.
    static function string check_load(op_t op, dec_t d, cpl_t c, vreg_t mask, vreg_t idx[8],
                                      vreg_t old[8], vreg_t snap[8], vreg_t act[8],
                                      output vreg_t newv[8]);
      int e = d.evl;
      bit faulted = 0;
      bit trimmed = 0;
      bit restored = 0;
      for (int r = 0; r < 8; r++) newv[r] = old[r];
      if (!d.legal || d.noop) return "";
      if (c.trap) begin
        e = c.vstart;
        faulted = 1;
        // A trapping indexed load puts the old group back from the element on
        restored = d.indexed && !op.raw;
      end else if (c.vl_valid) begin
        e = c.vl;
        faulted = 1;
        trimmed = 1;
      end

      for (int r = 0; r < d.group_regs; r++) begin
        for (int k = 0; k < VLENB; k++) begin
          int f = r / d.rpf;
          int pos = (r % d.rpf) * VLENB + k;
          int i = pos / d.ebytes;
          int b = pos % d.ebytes;
          byte unsigned o = old[r][k*8+:8];
          byte unsigned s = snap[r][k*8+:8];
          byte unsigned a = act[r][k*8+:8];
          byte unsigned want;
          bit exact = 1;
          bit ok_mem = 0, ok_ones = 0;
          byte unsigned m = 0;
          bit active = 0, agnostic = 0;
          longint unsigned pa;

          if (i < op.vstart) want = o;
          else begin
            if (i < d.evl) begin
              active   = op.vm || mask[i];
              agnostic = !active && op.vtype[7];
            end else agnostic = op.vtype[6] || d.mask_op;
            if (active && translate(elem_va(op, d, idx, i, f) + longint'(b), 0, pa) == TLB_OK) begin
              ok_mem = 1;
              m = ref_rd(pa);
            end
            if (!faulted || i < e) begin
              if (active) want = m;
              else want = agnostic ? 8'hff : o;
            end else if (restored) begin
              want = o;
            end else begin
              exact   = 0;
              ok_ones = agnostic || (trimmed && op.vtype[6]);
            end
          end

          if (exact) begin
            if (a != want)
              return $sformatf(
                  "vd+%0d byte %0d (elem %0d field %0d) = %02h, expected %02h", r, k, i, f, a, want
              );
          end else begin
            if (!(a == o || a == s || (ok_mem && a == m) || (ok_ones && a == 8'hff)))
              return $sformatf(
                  "vd+%0d byte %0d (elem %0d at or above fault %0d) = %02h, allowed old %02h mem %s ones %0d",
                  r,
                  k,
                  i,
                  e,
                  a,
                  o,
                  ok_mem ? $sformatf(
                      "%02h", m
                  ) : "-",
                  ok_ones
              );
          end
          newv[r][k*8+:8] = a;
        end
      end
      return "";
    endfunction

    // Store at commit: the active elements below elim go to the model memory and
    // to the list of bytes the AXI side must write
    static function void apply_store(op_t op, dec_t d, int elim, vreg_t mask, vreg_t idx[8],
                                     vreg_t data[8], input longint unsigned now, input int seq);
      byte unsigned image[longint unsigned][$];
      longint unsigned va, pa;
      pend_t p;
      if (!d.legal || d.noop) return;
      for (int i = op.vstart; i < elim; i++) begin
        if (!elem_active(op, d, mask, i)) continue;
        for (int f = 0; f < d.nfields; f++) begin
          va = elem_va(op, d, idx, i, f);
          for (int b = 0; b < d.ebytes; b++) begin
            int pos = i * d.ebytes + b;
            int r = f * d.rpf + pos / VLENB;
            if (translate(va + longint'(b), 1, pa) != TLB_OK)
              fail($sformatf(
                   "model: store byte below the trap element does not translate (%s)", op_str(op)));
            image[pa].push_back(data[r][(pos%VLENB)*8+:8]);
          end
        end
      end
      foreach (image[a]) begin
        ref_mem[a] = image[a][$];
        foreach (image[a][k]) begin
          p.value = image[a][k];
          p.committed_at = now;
          p.seq = seq;
          p.last = k == image[a].size() - 1;
          p.maybe = 0;
          pending[a].push_back(p);
        end
      end
    endfunction

    // AXI write of value v to byte pa at time at. Owed values may be skipped
    // up to the last one of each store, which must be written, so the write
    // can stand for any equal value that a possible position reaches without
    // passing a store's last value. Returns "" or the error.
    static function string take_write(longint unsigned pa, byte unsigned v, longint unsigned at);
      bit fresh = 1;
      bit reach;
      bit early = 0;
      bit hit[$];
      int hits = 0;
      int expect_at = -1;
      if (!pending.exists(pa) || pending[pa].size() == 0)
        return $sformatf(
            "strobe on byte %h that no committed store still has to write (data %02h)", pa, v
        );
      foreach (pending[pa][j]) if (pending[pa][j].maybe) fresh = 0;
      reach = fresh;
      foreach (pending[pa][j]) begin
        bit take = reach && pending[pa][j].value == v;
        if (reach && expect_at < 0) expect_at = j;
        if (take && pending[pa][j].committed_at >= at) begin
          take  = 0;
          early = 1;
        end
        hit.push_back(take);
        hits += int'(take);
        reach = (reach && !pending[pa][j].last) || pending[pa][j].maybe;
      end
      if (hits == 0) begin
        if (early) return $sformatf("byte %h written before its store committed", pa);
        if (expect_at < 0)
          return $sformatf(
              "strobe on byte %h that no committed store still has to write (data %02h)", pa, v
          );
        return $sformatf(
            "byte %h written with %02h, expected %02h (store seq %0d)",
            pa,
            v,
            pending[pa][expect_at].value,
            pending[pa][expect_at].seq
        );
      end
      foreach (hit[j]) pending[pa][j].maybe = hit[j];
      while (!pending[pa][0].maybe) void'(pending[pa].pop_front());
      return "";
    endfunction

    // Whether a store has yet to write its last value of byte pa
    static function bit owes(longint unsigned pa, output byte unsigned value);
      value = 0;
      if (!pending.exists(pa) || pending[pa].size() == 0) return 0;
      value = pending[pa][$].value;
      return !pending[pa][$].maybe;
    endfunction

    // Bytes a load op may write: group bytes from vstart on (for the VRF monitor)
    static function bit is_prestart(op_t op, dec_t d, int r, int k);
      int pos = (r % d.rpf) * VLENB + k;
      return (pos / d.ebytes) < op.vstart;
    endfunction
  endclass

  function automatic void map_page(longint unsigned vpn, longint unsigned ppn, bit r = 1, bit w = 1,
                                   bit af = 0, bit valid = 1);
    ojv_ref::map_page(vpn, ppn, r, w, af, valid);
  endfunction

  function automatic int translate(longint unsigned va, bit store, output longint unsigned pa);
    return ojv_ref::translate(va, store, pa);
  endfunction

  function automatic byte unsigned init_byte(longint unsigned pa);
    return ojv_ref::init_byte(pa);
  endfunction

  function automatic bit [VLENB*8-1:0] init_line(longint unsigned line);
    return ojv_ref::init_line(line);
  endfunction

  function automatic byte unsigned ref_rd(longint unsigned pa);
    return ojv_ref::ref_rd(pa);
  endfunction

  function automatic bit [VLENB*8-1:0] axi_rd_line(longint unsigned line);
    return ojv_ref::axi_rd_line(line);
  endfunction

  function automatic void poke(longint unsigned pa, byte unsigned value);
    ojv_ref::poke(pa, value);
  endfunction

  function automatic int lmul_eighths(bit [2:0] vlmul);
    return ojv_ref::lmul_eighths(vlmul);
  endfunction

  function automatic int width_bytes(bit [2:0] width);
    return ojv_ref::width_bytes(width);
  endfunction

  function automatic dec_t decode(op_t op);
    return ojv_ref::decode(op);
  endfunction

  function automatic longint unsigned index_value(dec_t d, vreg_t idx[8], input int i);
    return ojv_ref::index_value(d, idx, i);
  endfunction

  function automatic longint unsigned elem_va(op_t op, dec_t d, vreg_t idx[8], input int i,
                                              input int f);
    return ojv_ref::elem_va(op, d, idx, i, f);
  endfunction

  function automatic bit elem_active(op_t op, dec_t d, vreg_t mask, input int i);
    return ojv_ref::elem_active(op, d, mask, i);
  endfunction

  function automatic int elem_causes(op_t op, dec_t d, vreg_t idx[8], input int i);
    return ojv_ref::elem_causes(op, d, idx, i);
  endfunction

  function automatic int find_fault(op_t op, dec_t d, vreg_t mask, vreg_t idx[8],
                                    output int causes);
    return ojv_ref::find_fault(op, d, mask, idx, causes);
  endfunction

  function automatic cpl_t expect_cpl(op_t op, dec_t d, vreg_t mask, vreg_t idx[8]);
    return ojv_ref::expect_cpl(op, d, mask, idx);
  endfunction

  function automatic string cpl_str(cpl_t c);
    return ojv_ref::cpl_str(c);
  endfunction

  function automatic string op_str(op_t op);
    return ojv_ref::op_str(op);
  endfunction

  function automatic string check_load(op_t op, dec_t d, cpl_t c, vreg_t mask, vreg_t idx[8],
                                       vreg_t old[8], vreg_t snap[8], vreg_t act[8],
                                       output vreg_t newv[8]);
    return ojv_ref::check_load(op, d, c, mask, idx, old, snap, act, newv);
  endfunction

  function automatic void apply_store(op_t op, dec_t d, int elim, vreg_t mask, vreg_t idx[8],
                                      vreg_t data[8], input longint unsigned now, input int seq);
    ojv_ref::apply_store(op, d, elim, mask, idx, data, now, seq);
  endfunction

  function automatic bit is_prestart(op_t op, dec_t d, int r, int k);
    return ojv_ref::is_prestart(op, d, r, k);
  endfunction

  function automatic string take_write(longint unsigned pa, byte unsigned v, longint unsigned at);
    return ojv_ref::take_write(pa, v, at);
  endfunction

  function automatic bit owes(longint unsigned pa, output byte unsigned value);
    return ojv_ref::owes(pa, value);
  endfunction

  // Test-side op builders and memory map
  localparam longint unsigned REGION_VA = 64'h0000_0000_4000_0000;
  localparam longint unsigned REGION_PPN = 64'h0000_0000_0008_0000;
  localparam int PAGE = 4096;
  localparam int REGION_PAGES = 24;

  class ojv_gen;
    static function longint unsigned region_ppn(longint unsigned vpn);
      return REGION_PPN + (((vpn - (REGION_VA >> 12)) * 37) & 64'hFFF);
    endfunction
    static function void map_region(longint unsigned va, int pages, bit r = 1, bit w = 1);
      for (int p = 0; p < pages; p++) begin
        longint unsigned vpn = (va >> 12) + longint'(p);
        map_page(vpn, region_ppn(vpn), r, w);
      end
    endfunction
    static function int encode_lmul(int lmul8);
      case (lmul8)
        1: return 5;
        2: return 6;
        4: return 7;
        8: return 0;
        16: return 1;
        32: return 2;
        64: return 3;
        default: return 4;
      endcase
    endfunction
    static function int encode_width(int eew);
      case (eew)
        8: return 0;
        16: return 5;
        32: return 6;
        64: return 7;
        default: return 1;
      endcase
    endfunction
    static function int encode_sew(int sew);
      case (sew)
        8: return 0;
        16: return 1;
        32: return 2;
        default: return 3;
      endcase
    endfunction
    static function op_t mk_op(bit store, int umop, int eew, int sew, int lmul8, int vl, int vstart,
                               bit vm, bit vta, bit vma, longint unsigned base, int avd,
                               int nf = 0);
      op_t op;
      op = '{default: 0};
      op.store = store;
      op.mop = 0;
      op.umop = 5'(umop);
      op.nf = 3'(nf);
      op.width = 3'(encode_width(eew));
      op.vm = vm;
      op.vtype = {vma, vta, 3'(encode_sew(sew)), 3'(encode_lmul(lmul8))};
      op.vl = vl;
      op.vstart = vstart;
      op.base = base;
      op.avd = avd;
      op.avs2 = 8;
      return op;
    endfunction
    static function int vlmax(int sew, int lmul8);
      return lmul8 * 64 / sew;
    endfunction
    // Random op drawn from the kinds this release performs, plus some illegal ones
    static function op_t random_op(longint unsigned region, int region_bytes, int illegal_percent);
      op_t op;
      int kind = $urandom_range(99);
      int sews[4] = '{8, 16, 32, 64};
      int lmuls[7] = '{1, 2, 4, 8, 16, 32, 64};
      int sew = sews[$urandom_range(3)];
      int eew = sews[$urandom_range(3)];
      int lmul8 = lmuls[$urandom_range(6)];
      int umop = UMOP_NORMAL;
      int nf = 0;
      int group, vl, vstart, vmax, avd;
      bit store = $urandom_range(1);
      bit vm = $urandom_range(99) < 60;
      longint unsigned base;
      dec_t d;

      for (int attempt = 0; attempt < 20; attempt++) begin
        op_t probe;
        sew   = sews[$urandom_range(3)];
        eew   = sews[$urandom_range(3)];
        lmul8 = lmuls[$urandom_range(6)];
        probe = mk_op(0, 0, eew, sew, lmul8, 1, 0, 1, 0, 0, 0, 0);
        if (decode(probe).legal) break;
      end
      if (kind < 12) begin
        umop  = UMOP_FOF;
        store = 0;
      end else if (kind < 24) begin
        umop = UMOP_WHOLE;
        nf   = (1 << $urandom_range(3)) - 1;
        vm   = 1;
        if (store) eew = 8;
      end else if (kind < 32) begin
        umop = UMOP_MASK;
        eew  = 8;
        vm   = 1;
      end
      vmax = vlmax(sew, lmul8);
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: vl = vmax;
        4: vl = $urandom_range(3);
        default: vl = $urandom_range(vmax);
      endcase
      case ($urandom_range(
          19
      ))
        0, 1: vstart = (vl > 0) ? $urandom_range(vl - 1) : 0;
        2: vstart = vl + $urandom_range(3);
        default: vstart = 0;
      endcase
      op = mk_op(
          store,
          umop,
          eew,
          sew,
          lmul8,
          vl,
          vstart,
          vm,
          $urandom_range(
              1
          ),
          $urandom_range(
              1
          ),
          0,
          0,
          nf
      );
      op.vd = 0;
      d = decode(op);
      group = (d.group_regs > 0) ? d.group_regs : 1;
      if (group > 8) group = 8;
      avd = ($urandom_range(31) / group) * group;
      if (!vm && !store && avd == 0) avd = group;
      if (avd + group > 32) avd = 32 - group;
      op.avd = avd;
      if (umop == UMOP_WHOLE && store) op.vstart = (vstart < d.evl) ? vstart : 0;

      // Base: line-aligned, element-aligned or any byte
      base = region + longint'($urandom_range(region_bytes - 600));
      case ($urandom_range(
          9
      ))
        0, 1: base = base & ~64'h3F;
        2, 3, 4, 5: base = base & ~longint'(d.ebytes > 0 ? d.ebytes - 1 : 0);
        default: ;
      endcase
      op.base = base;

      // Illegal encodings and unbuilt kinds
      if ($urandom_range(99) < illegal_percent) begin
        case ($urandom_range(
            7
        ))
          0: op.mop = 2;
          1: op.mop = 1 + 2 * $urandom_range(1);
          2: op.width = 3'($urandom_range(1, 4));
          3: op.vill = 1;
          4: op.umop = 5'($urandom_range(1, 7));
          5: op.vtype[2:0] = 3'd4;
          6: begin
            op.umop = UMOP_NORMAL;
            op.nf   = 3'($urandom_range(1, 7));
            op.avd  = 16;
          end
          default: begin
            op.umop = UMOP_WHOLE;
            op.nf   = 3'd2;
          end
        endcase
        op.stride = {$urandom(), $urandom()};

        // A changed encoding can be a legal op with a larger group, which
        // must still fit in the architectural block of its destination
        d = decode(op);
        if (d.legal && op.avd % 8 + d.group_regs > 8) begin
          op.avd = op.avd & ~7;
          if (!op.vm && !op.store && op.avd == 0) op.avd = 8;
        end
      end
      return op;
    endfunction
    static function longint unsigned region_addr(int offset);
      return REGION_VA + longint'(offset);
    endfunction
    // Strided (mop 2), indexed (mop 1 unordered, 3 ordered) or segment op. For
    // indexed ops eew is the index width and the data EEW is sew.
    static function op_t mk_list(bit store, int mop, int eew, int sew, int lmul8, int nf, int vl,
                                 int vstart, bit vm, bit vta, bit vma, longint unsigned base,
                                 longint unsigned stride, int avd, int avs2);
      op_t op = mk_op(store, UMOP_NORMAL, eew, sew, lmul8, vl, vstart, vm, vta, vma, base, avd, nf);
      op.mop = 2'(mop);
      op.stride = (mop == 2) ? stride : 64'h0;
      op.avs2 = avs2;
      return op;
    endfunction
    // Destination of a list op inside one block of v8 to v23, or v0 to v23 when
    // unmasked, aligned to its field size
    static function int pick_list_avd(int rpf, int group, bit masked);
      int block = masked ? $urandom_range(1, 2) : $urandom_range(2);
      int slots = (8 - group) / rpf;
      return block * 8 + rpf * $urandom_range(slots);
    endfunction
    // Random list op over a region: strided, indexed or segment, with indices
    // in v24 (64-bit safe values) or v28 (random bytes)
    static function op_t random_list_op(longint unsigned region, int region_bytes, bit stores);
      int sews[4] = '{8, 16, 32, 64};
      int lmuls[7] = '{1, 2, 4, 8, 16, 32, 64};
      int mops[4] = '{0, 1, 2, 3};
      op_t op;
      dec_t d;
      int vmax, vl, span;
      for (int attempt = 0; attempt < 50; attempt++) begin
        int mop = mops[$urandom_range(3)];
        int eew = sews[$urandom_range(3)];
        int sew = sews[$urandom_range(3)];
        int lmul8 = lmuls[$urandom_range(6)];
        int nf = ($urandom_range(2) == 0) ? $urandom_range(1, 7) : 0;
        bit store = stores && $urandom_range(2) == 0;
        if (mop == 0 && nf == 0) nf = 1;
        op = mk_list(store, mop, eew, sew, lmul8, nf, 1, 0, $urandom_range(99) < 60,
                     $urandom_range(1), $urandom_range(1), region, 0, 0, 24);
        op.vd = 8;
        op.vs2 = 24;
        d = decode(op);
        if (d.legal && d.group_regs <= 8 && d.idx_regs <= 8) break;
      end
      if (op.mop[0] && width_bytes(op.width) <= 2 && d.idx_regs <= 4) op.avs2 = 28;
      vmax = vlmax(8 << op.vtype[4:3], lmul_eighths(op.vtype[2:0]));
      case ($urandom_range(5))
        0, 1: vl = vmax;
        2: vl = $urandom_range(1, 3);
        default: vl = $urandom_range(1, vmax);
      endcase
      op.vl = vl;
      if ($urandom_range(9) == 0) op.vstart = $urandom_range(vl - 1);
      op.avd = pick_list_avd(d.rpf, d.group_regs, !op.vm);

      // Strided ops stay within a third of the region either side of its middle
      if (op.mop == 2) begin
        case ($urandom_range(4))
          0: op.stride = 0;
          1: op.stride = -longint'($urandom_range(1, 300));
          2: op.stride = longint'(d.ebytes * d.nfields);
          default: op.stride = longint'($urandom_range(1, 300));
        endcase
        if (300 * vl > region_bytes / 3) op.stride = longint'(d.ebytes * d.nfields);
        op.base = region + longint'(region_bytes / 2 - region_bytes / 8) +
            longint'($urandom_range(region_bytes / 4));
      end else if (op.mop == 0) begin
        span = d.nfields * d.ebytes * vl + 64;
        op.base = region + longint'($urandom_range(region_bytes - span));
      end else op.base = region + longint'($urandom_range(4096));
      if ($urandom_range(3) == 0) op.base = op.base & ~longint'(d.ebytes - 1);
      return op;
    endfunction
    static function int pick_avd(int group, bit masked_load);
      int avd = ($urandom_range(31) / group) * group;
      if (masked_load && avd == 0) avd = group;
      return avd;
    endfunction
    // Unit-stride op with a random vl and an aligned destination
    static function op_t us_op(bit store, int eew, int sew, int lmul8, bit vm, bit vta, bit vma,
                               longint unsigned base);
      int vmax = vlmax(sew, lmul8);
      int vl = ($urandom_range(3) == 0) ? vmax : $urandom_range(1, vmax);
      int group = (eew * lmul8 / sew > 8) ? eew * lmul8 / sew / 8 : 1;
      return mk_op(
          store,
          UMOP_NORMAL,
          eew,
          sew,
          lmul8,
          vl,
          0,
          vm,
          vta,
          vma,
          base,
          pick_avd(
              group, !store && !vm)
      );
    endfunction
  endclass

  function automatic longint unsigned region_ppn(longint unsigned vpn);
    return ojv_gen::region_ppn(vpn);
  endfunction

  function automatic void map_region(longint unsigned va, int pages, bit r = 1, bit w = 1);
    ojv_gen::map_region(va, pages, r, w);
  endfunction

  function automatic int encode_lmul(int lmul8);
    return ojv_gen::encode_lmul(lmul8);
  endfunction

  function automatic int encode_width(int eew);
    return ojv_gen::encode_width(eew);
  endfunction

  function automatic int encode_sew(int sew);
    return ojv_gen::encode_sew(sew);
  endfunction

  function automatic op_t mk_op(bit store, int umop, int eew, int sew, int lmul8, int vl,
                                int vstart, bit vm, bit vta, bit vma, longint unsigned base,
                                int avd, int nf = 0);
    return ojv_gen::mk_op(store, umop, eew, sew, lmul8, vl, vstart, vm, vta, vma, base, avd, nf);
  endfunction

  function automatic int vlmax(int sew, int lmul8);
    return ojv_gen::vlmax(sew, lmul8);
  endfunction

  function automatic op_t random_op(longint unsigned region, int region_bytes, int illegal_percent);
    return ojv_gen::random_op(region, region_bytes, illegal_percent);
  endfunction

  function automatic longint unsigned region_addr(int offset);
    return ojv_gen::region_addr(offset);
  endfunction

  function automatic op_t mk_list(bit store, int mop, int eew, int sew, int lmul8, int nf, int vl,
                                  int vstart, bit vm, bit vta, bit vma, longint unsigned base,
                                  longint unsigned stride, int avd, int avs2);
    return ojv_gen::mk_list(store, mop, eew, sew, lmul8, nf, vl, vstart, vm, vta, vma, base,
                            stride, avd, avs2);
  endfunction

  function automatic int pick_list_avd(int rpf, int group, bit masked);
    return ojv_gen::pick_list_avd(rpf, group, masked);
  endfunction

  function automatic op_t random_list_op(longint unsigned region, int region_bytes, bit stores);
    return ojv_gen::random_list_op(region, region_bytes, stores);
  endfunction

  function automatic int pick_avd(int group, bit masked_load);
    return ojv_gen::pick_avd(group, masked_load);
  endfunction

  function automatic op_t us_op(bit store, int eew, int sew, int lmul8, bit vm, bit vta, bit vma,
                                longint unsigned base);
    return ojv_gen::us_op(store, eew, sew, lmul8, vm, vta, vma, base);
  endfunction

endpackage
