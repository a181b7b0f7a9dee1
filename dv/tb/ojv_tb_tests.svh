// Tests of ojv_tb_top, one task each

// ---------------------------------------------------------------------------
// Port probes on a cycle count of their own, for tests that time a response
// ---------------------------------------------------------------------------

typedef struct {
  int id;
  longint unsigned line;
  longint unsigned at;
} probe_xfer_t;

typedef struct {
  longint unsigned vpn;
  int status;
  longint unsigned at;
} probe_tlb_t;

typedef struct {
  int reg_num;
  bit [63:0] be;
  vreg_t data;
  longint unsigned at;
} probe_write_t;

bit probe_on = 0;
longint unsigned probe_cycle = 0;
longint unsigned probe_irq_at = 0;
probe_xfer_t probe_ar[$];
probe_xfer_t probe_r[$];
probe_xfer_t probe_aw[$];
probe_xfer_t probe_b[$];
probe_tlb_t probe_tlb[$];
probe_write_t probe_vrfw[$];
longint unsigned probe_tlb_asked[$];

always @(posedge clk) begin
  probe_cycle++;
  if (!rst_n) probe_tlb_asked.delete();
  else begin
    // A reply answers the oldest request, which came at least a cycle earlier
    if (s_tlb_valid && probe_tlb_asked.size() != 0) begin
      automatic longint unsigned vpn = probe_tlb_asked.pop_front();
      if (probe_on) probe_tlb.push_back('{vpn: vpn, status: s_tlb_status, at: probe_cycle});
    end
    if (m_tlb_valid) probe_tlb_asked.push_back(m_tlb_vpn);

    if (probe_on) begin
      if (m_axi_arvalid && m_axi_arready)
        probe_ar.push_back('{id: m_axi_arid, line: m_axi_araddr >> 6, at: probe_cycle});
      if (m_axi_rvalid && m_axi_rready) probe_r.push_back('{id: m_axi_rid, line: 0, at: probe_cycle});
      if (m_axi_awvalid && m_axi_awready)
        probe_aw.push_back('{id: m_axi_awid, line: m_axi_awaddr >> 6, at: probe_cycle});
      if (m_axi_bvalid && m_axi_bready) probe_b.push_back('{id: m_axi_bid, line: 0, at: probe_cycle});
      if (m_vrfw_valid)
        probe_vrfw.push_back('{reg_num: m_vrfw_reg, be: m_vrfw_be, data: m_vrfw_data, at: probe_cycle});
      if (irq && probe_irq_at == 0) probe_irq_at = probe_cycle;
    end
  end
end

function automatic void probe_start();
  probe_ar.delete();
  probe_r.delete();
  probe_aw.delete();
  probe_b.delete();
  probe_tlb.delete();
  probe_vrfw.delete();
  probe_irq_at = 0;
  probe_on = 1;
endfunction

function automatic void probe_stop();
  probe_on = 0;
endfunction

// First AR (AW) of a line and the cycles to its R (B); 0 when either is missing
function automatic int probe_response(bit write, longint unsigned line, output longint unsigned start_at);
  probe_xfer_t requests[$] = write ? probe_aw : probe_ar;
  probe_xfer_t responses[$] = write ? probe_b : probe_r;
  start_at = 0;
  foreach (requests[k]) begin
    if (requests[k].line != line) continue;
    start_at = requests[k].at;
    foreach (responses[j])
      if (responses[j].id == requests[k].id && responses[j].at > start_at)
        return int'(responses[j].at - start_at);
    return 0;
  end
  return 0;
endfunction

// Cycle of the first TLB reply for a page, 0 when there was none
function automatic longint unsigned probe_tlb_reply(longint unsigned vpn);
  foreach (probe_tlb[n]) if (probe_tlb[n].vpn == vpn) return probe_tlb[n].at;
  return 0;
endfunction

// Loads or stores over every EEW, LMUL 1/2, 1 and 8, fractional EMUL, both masks and policies
task automatic test_us(bit store, bit with_vstart, int misalign);
  int eews [4] = '{8, 16, 32, 64};
  int lmuls[3] = '{4, 8, 64};
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  for (int round = 0; round < 2; round++) begin
    foreach (eews[i]) begin
      foreach (lmuls[j]) begin
        for (int policy = 0; policy < 4; policy++) begin
          for (int vm = 0; vm < 2; vm++) begin
            int eew = eews[i];
            int sew = (round == 1 && eew < 64) ? eew * 2 : eew;
            longint unsigned base = region_addr($urandom_range(REGION_PAGES * PAGE - 600));
            op_t op;
            if (misalign == 0) base = base & ~longint'(eew / 8 - 1);
            else if (misalign == 2) base = (base & ~64'h3F) | longint'(eew / 8) | 64'h1;
            op = us_op(
                store && ($urandom_range(
                    3
                ) != 0),
                eew,
                sew,
                lmuls[j],
                vm,
                policy[0],
                policy[1],
                base
            );
            if (!store && $urandom_range(3) == 0) op.store = 1;
            if (with_vstart && op.vl > 1) op.vstart = $urandom_range(1, op.vl - 1);
            push(op);
          end
        end
      end
    end
  end
endtask

// Ops crossing a page boundary at every element size
task automatic test_page_cross();
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  for (int n = 0; n < 64; n++) begin
    int eews[4] = '{8, 16, 32, 64};
    int eew = eews[n%4];
    int lmul8 = (n % 3 == 0) ? 64 : 8;
    longint unsigned boundary = region_addr(PAGE * (1 + $urandom_range(REGION_PAGES - 3)));
    longint unsigned base = boundary - longint'($urandom_range(1, lmul8 * 8 - 1));
    op_t op = us_op(
        $urandom_range(
            1
        ),
        eew,
        eew,
        lmul8,
        $urandom_range(
            1
        ),
        $urandom_range(
            1
        ),
        $urandom_range(
            1
        ),
        base
    );
    op.vl = vlmax(eew, lmul8);
    push(op);
  end
endtask

// Second page faults: the trap binds to the lowest active element on it
task automatic test_second_page_fault(int kind);
  longint unsigned page0 = REGION_VA + 4 * PAGE;
  longint unsigned page1 = page0 + PAGE;
  vreg_t mask;
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  case (kind)
    0: map_page(page1 >> 12, region_ppn(page1 >> 12), 1, 1, 0, 0);
    1: map_page(page1 >> 12, region_ppn(page1 >> 12), 1, 1, 1, 1);
    default: map_page(page1 >> 12, region_ppn(page1 >> 12), 1, 0, 0, 1);
  endcase
  for (int pass = 0; pass < 6; pass++) begin
    // pass 0: unmasked; 1: first elements on page 1 masked off; 2: every element on page 1
    // masked off; 3+: random masks
    for (int n = 0; n < 16; n++) begin
      int eews[4] = '{8, 16, 32, 64};
      int eew = eews[n%4];
      int vmax = vlmax(eew, 64);
      int boundary_elem = $urandom_range(1, vmax - 1);
      longint unsigned base = page1 - longint'(boundary_elem * eew / 8) - longint'((n / 4) % 2);
      op_t op = mk_op(
          n % 2 == 1,
          UMOP_NORMAL,
          eew,
          eew,
          64,
          vmax,
          0,
          pass == 0,
          $urandom_range(
              1
          ),
          $urandom_range(
              1
          ),
          base,
          8 * $urandom_range(
              1, 3)
      );
      if (kind == 2) op.store = 1;
      if (pass == 1 || pass == 2) begin
        mask = random_vreg();
        for (int i = 0; i < vmax; i++) begin
          if (i >= boundary_elem && (pass == 2 || i < boundary_elem + 3)) mask[i] = 0;
          if (pass == 1 && i == boundary_elem - 1 && $urandom_range(1)) mask[i] = 0;
        end
        wait_ops_done();
        set_arch(0, mask);
      end else if (pass >= 3) begin
        wait_ops_done();
        set_arch(0, random_vreg());
        op.vm = 0;
        op.vstart = $urandom_range(3) == 0 ? $urandom_range(boundary_elem) : 0;
      end
      push(op);
      wait_ops_done();
    end
  end
endtask

// Read errors on chosen lines
task automatic test_read_error();
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  for (int n = 0; n < 48; n++) begin
    int eews[4] = '{8, 16, 32, 64};
    int eew = eews[n%4];
    longint unsigned base = region_addr($urandom_range(REGION_PAGES * PAGE - 600));
    longint unsigned pa;
    op_t op = us_op(0, eew, eew, 64, $urandom_range(1), $urandom_range(1), $urandom_range(1), base);
    op.vl = vlmax(eew, 64);
    if (n % 3 == 0) op.umop = UMOP_FOF;
    void'(translate(base + longint'($urandom_range(op.vl * eew / 8 - 1)), 0, pa));
    wait_ops_done();
    rd_err.delete();
    rd_err[pa>>6] = (n % 2) ? 2'd2 : 2'd3;
    push(op);
    push(us_op(1, eew, eew, 8, 1, 0, 0, base));
    wait_ops_done();
  end
  drain();
  rd_err.delete();
endtask

// Fault-only-first: fault on element 0, on the last element, in the middle
task automatic test_fof();
  longint unsigned hole = REGION_VA + 8 * PAGE;
  map_region(REGION_VA, REGION_PAGES);
  map_page(hole >> 12, 0, 0, 0, 0, 0);
  quick_models();
  for (int n = 0; n < 48; n++) begin
    int eews[4] = '{8, 16, 32, 64};
    int eew = eews[n%4];
    int lmul8 = (n % 8 < 4) ? 64 : 8;
    int vmax = vlmax(eew, lmul8);
    int where = n % 3;
    int fault_elem = (where == 0) ? 0 : (where == 1) ? vmax - 1 : $urandom_range(1, vmax - 1);
    longint unsigned base = hole - longint'(fault_elem * eew / 8);
    op_t op = mk_op(
        0,
        UMOP_FOF,
        eew,
        eew,
        lmul8,
        vmax,
        0,
        1,
        n % 2,
        $urandom_range(
            1
        ),
        base,
        8 * $urandom_range(
            1, 3)
    );
    if (lmul8 == 8) op.avd = $urandom_range(1, 31);
    if (n >= 24 && where != 0) begin
      op.base = op.base - 1;
      op.vm   = 0;
    end
    push(op);
  end
endtask

// Whole-register loads and stores
task automatic test_whole();
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  for (int n = 0; n < 64; n++) begin
    int nfs[4] = '{0, 1, 3, 7};
    int eews[4] = '{8, 16, 32, 64};
    int nf = nfs[n%4];
    bit store = (n / 4) % 2;
    int eew = store ? 8 : eews[(n/8)%4];
    longint unsigned base = region_addr($urandom_range(REGION_PAGES * PAGE - 600));
    op_t op;
    if (n % 3 == 0) base = base & ~64'h3F;
    op = mk_op(store, UMOP_WHOLE, eew, 64, 8, 0, 0, 1, 0, 0, base, pick_avd(nf + 1, 0), nf);
    op.vtype = 8'($urandom());
    op.vill = $urandom_range(1);
    op.vl = $urandom_range(512);
    if (n % 5 == 0) op.vstart = $urandom_range(1, (nf + 1) * 64 / (eew / 8) - 1);
    push(op);
  end
endtask

// vlm.v and vsm.v, then masked ops under the loaded mask
task automatic test_mask();
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  for (int n = 0; n < 48; n++) begin
    longint unsigned base = region_addr($urandom_range(REGION_PAGES * PAGE - 600));
    op_t op = mk_op(
        n % 3 == 2,
        UMOP_MASK,
        8,
        8 << (n % 4),
        8 << ($urandom_range(
            3
        )),
        0,
        0,
        1,
        0,
        0,
        base,
        (n % 2) ? 0 : $urandom_range(
            1, 31)
    );
    op.vl = $urandom_range(1, 512);
    if (n % 7 == 0) op.vstart = $urandom_range(1, (op.vl + 7) / 8);
    op.vtype[7:6] = 2'($urandom());
    push(op);
    push(us_op(0, 32, 32, 8, 0, 0, 0, region_addr($urandom_range(REGION_PAGES * PAGE - 600))));
  end
endtask

// Every illegal rule
task automatic test_illegal();
  op_t op;
  op_t list[$];
  bit [4:0] bad_umops[6] = '{5'd1, 5'd9, 5'd10, 5'd12, 5'd17, 5'd31};
  longint unsigned base = region_addr(PAGE + 64);
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  redispatch_percent = 100;

  op = mk_op(0, UMOP_NORMAL, 32, 32, 8, 16, 0, 1, 0, 0, base, 8);
  op.vill = 1;
  list.push_back(op);
  for (int w = 1; w <= 4; w++) begin
    op = mk_op(w % 2, UMOP_NORMAL, 32, 32, 8, 16, 3, 1, 0, 0, base, 8);
    op.width = 3'(w);
    list.push_back(op);
  end
  op = mk_op(0, UMOP_NORMAL, 8, 8, 8, 16, 0, 1, 0, 0, base, 8);
  op.vtype[5:3] = 3'd4;  // SEW 128 is reserved
  list.push_back(op);
  list.push_back(mk_op(0, UMOP_NORMAL, 64, 8, 64, 16, 0, 1, 0, 0, base, 8));  // EMUL 64
  list.push_back(mk_op(1, UMOP_NORMAL, 64, 16, 32, 16, 0, 1, 0, 0, base, 8));  // EMUL 16
  list.push_back(mk_op(0, UMOP_NORMAL, 8, 64, 1, 1, 0, 1, 0, 0, base, 8));  // EMUL 1/64
  list.push_back(mk_op(1, UMOP_NORMAL, 8, 32, 1, 1, 0, 1, 0, 0, base, 8));  // EMUL 1/32
  op = mk_op(0, UMOP_NORMAL, 32, 32, 8, 16, 0, 1, 0, 0, base, 8);
  op.vtype[2:0] = 3'd4;  // reserved vlmul
  list.push_back(op);
  list.push_back(mk_op(0, UMOP_NORMAL, 32, 32, 32, 16, 0, 1, 0, 0, base, 16, 2));  // EMUL x nf 12
  for (int nf = 0; nf < 8; nf++) begin
    if (nf inside {0, 1, 3, 7}) continue;
    list.push_back(mk_op(nf % 2, UMOP_WHOLE, 8, 8, 8, 16, 0, 1, 0, 0, base, 16, nf));
  end
  list.push_back(mk_op(0, UMOP_WHOLE, 8, 8, 8, 16, 0, 0, 0, 0, base, 16, 0));  // masked
  list.push_back(mk_op(1, UMOP_WHOLE, 8, 8, 8, 16, 0, 0, 0, 0, base, 16, 1));
  list.push_back(mk_op(0, UMOP_MASK, 8, 8, 8, 16, 0, 1, 0, 0, base, 16, 1));  // nf 1
  list.push_back(mk_op(1, UMOP_MASK, 8, 8, 8, 16, 0, 0, 0, 0, base, 16, 0));  // masked
  foreach (bad_umops[i]) begin
    op = mk_op(i % 2, 0, 8, 8, 8, 16, 0, 1, 0, 0, base, 16);
    op.umop = bad_umops[i];
    list.push_back(op);
  end
  list.push_back(mk_op(1, UMOP_FOF, 8, 8, 8, 16, 0, 1, 0, 0, base, 16));  // store fof
  list.push_back(mk_op(0, UMOP_NORMAL, 32, 32, 16, 16, 0, 1, 0, 0, base, 9));  // vd odd, EMUL 2
  list.push_back(mk_op(1, UMOP_NORMAL, 64, 16, 16, 16, 0, 1, 0, 0, base, 10));  // EMUL 8 at v10
  list.push_back(mk_op(0, UMOP_WHOLE, 8, 8, 8, 16, 0, 1, 0, 0, base, 18, 3));  // nf+1 4 at v18
  // raw: a segment group running past register 127
  op = mk_op(0, UMOP_NORMAL, 8, 8, 8, 16, 0, 1, 0, 0, base, 0, 1);
  op.raw = 1;
  op.vd = 127;
  op.vs2 = 0;
  op.vmask = 0;
  list.push_back(op);

  foreach (list[i]) begin
    if (decode(list[i]).legal && !list[i].raw) begin
      op_t probe = list[i];
      probe.vd  = probe.avd;
      probe.vs2 = probe.avs2;
      if (decode(probe).legal)
        fail($sformatf("tb: illegal test op %0d is legal: %s", i, op_str(list[i])));
    end
    push(list[i]);
  end
  drain();
  if (traps != list.size())
    fail($sformatf("expected %0d illegal traps, saw %0d", list.size(), traps));
endtask

// vl = 0 and vstart >= vl touch nothing
task automatic test_noop();
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  for (int n = 0; n < 32; n++) begin
    longint unsigned base = region_addr($urandom_range(REGION_PAGES * PAGE - 600));
    op_t op = us_op(n % 2, 32, 32, 8, n % 4 < 2, 1, 1, base);
    case (n % 4)
      0: op.vl = 0;
      1: op.vstart = op.vl + $urandom_range(5);
      2: begin
        op.umop = UMOP_MASK;
        op.width = 0;
        op.vm = 1;
        op.vl = $urandom_range(1, 64);
        op.vstart = (op.vl + 7) / 8 + $urandom_range(2);
      end
      default: begin
        op.umop = UMOP_WHOLE;
        op.width = 0;
        op.nf = 0;
        op.vm = 1;
        op.vstart = 64 + $urandom_range(10);
      end
    endcase
    push(op);
  end
  drain();
  if (u_axi.ar_count != 0 || u_axi.aw_count != 0) fail("no-op ops reached AXI");
endtask

// A store and a younger load of the same bytes, also through two aliased pages
task automatic test_store_load(bit alias_pages);
  longint unsigned va_a = REGION_VA + 2 * PAGE;
  longint unsigned va_b = REGION_VA + 40 * PAGE;
  map_region(REGION_VA, REGION_PAGES);
  map_page(va_b >> 12, region_ppn(va_a >> 12));
  map_page((va_b >> 12) + 1, region_ppn((va_a >> 12) + 1));
  quick_models();
  commit_max_delay = 20;
  for (int n = 0; n < 48; n++) begin
    int eews[4] = '{8, 16, 32, 64};
    int eew = eews[n%4];
    int offset = $urandom_range(2 * PAGE - 600);
    longint unsigned st_base = va_a + longint'(offset);
    longint unsigned ld_base = (alias_pages ? va_b : va_a) + longint'(offset) +
        longint'($urandom_range(
        2
    ) == 0 ? $urandom_range(
        64
    ) : 0);
    op_t st = us_op(1, eew, eew, 8 << $urandom_range(3), $urandom_range(1), 0, 0, st_base);
    op_t ld = us_op(0, eew, eew, 8 << $urandom_range(3), 1, $urandom_range(1), 0, ld_base);
    if (alias_pages && n % 2) begin
      st.base = st.base - va_a + va_b;
      ld.base = ld.base - va_b + va_a;
    end
    push(st);
    push(ld);
  end
endtask

// A load fills the page cache for a read-only page; a store to it must fault
task automatic test_ro_store();
  longint unsigned ro = REGION_VA + 6 * PAGE;
  map_region(REGION_VA, REGION_PAGES);
  map_page(ro >> 12, region_ppn(ro >> 12), 1, 0);
  quick_models();
  redispatch_percent = 100;
  for (int n = 0; n < 16; n++) begin
    longint unsigned base = ro + longint'($urandom_range(PAGE - 600));
    push(us_op(0, 64, 64, 8, 1, 0, 0, base));
    push(us_op(1, 64, 64, 8, 1, 0, 0, base));
    push(us_op(1, 32, 32, 8, 1, 0, 0, base - PAGE));
  end
  drain();
  if (traps != 16) fail($sformatf("expected 16 store page faults, saw %0d traps", traps));
endtask

// Kill with reads outstanding; the killed tags come back within 6 cycles
task automatic test_kill_inflight();
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  u_axi.rd_min_latency = 200;
  u_axi.rd_max_latency = 400;
  redispatch_percent   = 100;
  check_kill_latency   = 1;
  for (int round = 0; round < 6; round++) begin
    int waited = 0;
    // LMUL 8, so that the loads rename whole blocks and run side by side
    for (int n = 0; n < 8; n++)
    push(us_op(0, 64, 64, 64, 1, 1, 1, region_addr($urandom_range(REGION_PAGES * PAGE - 600))));
    while (u_axi.reads_outstanding < 6) begin
      @(posedge clk);
      if (++waited > 5000) fail("tb: fewer than 6 reads outstanding for 5000 cycles");
    end
    repeat ($urandom_range(20)) @(posedge clk);
    kill_request_seq = rob[0].seq;
    while (kill_request_seq >= 0) @(posedge clk);
    repeat (10) @(posedge clk);
    if (kills != round + 1) fail("kill was not issued");
    wait_ops_done();
  end
  drain();
  info($sformatf("longest kill to accept: %0d cycles", max_kill_latency));
endtask

// Kill while an AR waits for arready
task automatic test_kill_arready_low();
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  redispatch_percent = 0;
  for (int round = 0; round < 4; round++) begin
    u_axi.ar_hold_low = 1;
    for (int n = 0; n < 6; n++)
    push(us_op(0, 32, 32, 8, 1, 0, 0, region_addr($urandom_range(REGION_PAGES * PAGE - 600))));
    while (!m_axi_arvalid) @(posedge clk);
    repeat (5 + $urandom_range(10)) @(posedge clk);
    kill_request_seq = rob[0].seq;
    while (kill_request_seq >= 0) @(posedge clk);
    repeat (30) @(posedge clk);
    u_axi.ar_hold_low = 0;
    wait_ops_done();
    push(us_op(0, 32, 32, 8, 1, 0, 0, region_addr($urandom_range(REGION_PAGES * PAGE - 600))));
  end
endtask

// A committed store's tag is reused by a younger load that is then killed
task automatic test_store_tag_reuse();
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  u_axi.aw_ready_percent = 20;
  u_axi.wr_min_latency = 40;
  u_axi.wr_max_latency = 80;
  redispatch_percent = 0;
  for (int n = 0; n < 16; n++) begin
    longint unsigned base = region_addr($urandom_range(REGION_PAGES * PAGE - 600));
    int store_tag;
    push(us_op(1, 64, 64, 64, 1, 0, 0, base));
    while (rob.size() == 0 || !rob[0].accepted) @(posedge clk);
    store_tag = rob[0].tag;
    push(us_op(0, 64, 64, 64, 1, 0, 0, base), 1 + $urandom_range(4), 1);
    while (!(rob.size() != 0 && !rob[0].op.store && rob[0].accepted)) @(posedge clk);
    if (rob[0].tag != store_tag) fail("tb: the load did not reuse the store's tag");
    wait_ops_done();
  end
  drain();
  if (kills != 16) fail($sformatf("expected 16 kills, saw %0d", kills));
endtask

// Fence after traffic; a page remapped after the fence must be seen
task automatic test_fence();
  longint unsigned va = REGION_VA + 3 * PAGE;
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  for (int round = 0; round < 4; round++) begin
    int tlb_before;
    for (int n = 0; n < 20; n++)
    push(us_op(
         $urandom_range(
             1
         ),
         32,
         32,
         8,
         1,
         0,
         0,
         region_addr(
             $urandom_range(REGION_PAGES * PAGE - 600))
         ));
    push(us_op(0, 64, 64, 8, 1, 0, 0, va));
    drain();
    map_page(va >> 12, REGION_PPN + 64'h1000 + longint'(round));
    tlb_before = u_tlb.requests_total;
    push(us_op(0, 64, 64, 8, 1, 0, 0, va));
    drain();
    if (u_tlb.requests_total == tlb_before) fail("no TLB request for a page after the fence");
  end
endtask

// BRESP errors are logged and raise irq
task automatic test_bresp_error();
  bit swap = $test$plusargs("swap_bresp");
  logic [31:0] data;
  bit slverr;
  longint unsigned pa;
  longint unsigned base = region_addr(5 * PAGE + 128);
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  u_apb.write(12'h014, 32'h1, slverr);
  void'(translate(base, 1, pa));
  wr_err[pa>>6] = swap ? 2'd3 : 2'd2;
  wr_err[(pa>>6)+2] = swap ? 2'd2 : 2'd3;
  push(mk_op(1, UMOP_NORMAL, 64, 64, 32, 32, 0, 1, 0, 0, base, 8));
  drain();
  if (!irq) fail("irq low after a BRESP error");
  u_apb.read(12'h010, data, slverr);
  if (data[0] != 1) fail($sformatf("IRQ_STATUS = %h after a BRESP error", data));
  u_apb.read(12'h030, data, slverr);
  if (data[2:0] != 2) fail($sformatf("ELOG_STATUS = %h, expected 2 entries", data));
  for (int k = 0; k < 2; k++) begin
    logic [31:0] lo, hi, cause;
    longint unsigned line0 = pa & ~64'h3F;
    longint unsigned got;
    u_apb.read(12'h034, cause, slverr);
    u_apb.read(12'h038, lo, slverr);
    u_apb.read(12'h03C, hi, slverr);
    got = {16'h0, hi[15:0], lo};
    u_apb.read(12'h030, data, slverr);
    info($sformatf("error log: status %h cause %0d address %h", data, cause[3:0], got));
    if (!((cause[3:0] == (swap ? 2 : 1) && got == line0) ||
          (cause[3:0] == (swap ? 1 : 2) && got == line0 + 128)))
      fail($sformatf(
           "error log entry %0d: cause %0d address %h, expected cause %0d at %h or %0d at %h",
           k,
           cause[3:0],
           got,
           swap ? 2 : 1,
           line0,
           swap ? 1 : 2,
           line0 + 128
           ));
    u_apb.write(12'h040, 0, slverr);
  end
  u_apb.read(12'h030, data, slverr);
  if (data[2:0] != 0) fail($sformatf("ELOG_STATUS = %h after two pops", data));
  u_apb.write(12'h010, 32'h3, slverr);
  @(posedge clk);
  if (irq) fail("irq still high after IRQ_STATUS was cleared");
endtask

// Register map reset values and access rules
task automatic test_apb_regs();
  logic [11:0] zero_regs[6] = '{12'h010, 12'h014, 12'h020, 12'h024, 12'h028, 12'h030};
  logic [31:0] data;
  bit slverr;
  u_apb.read(12'h000, data, slverr);
  if (data != 32'h4F4A5610 || slverr) fail($sformatf("ID = %h", data));
  u_apb.read(12'h004, data, slverr);
  if (data != {8'd32, 8'd64, 16'd512}) fail($sformatf("CONFIG = %h", data));
  u_apb.read(12'h008, data, slverr);
  if (data != 32'h1000) fail($sformatf("RD_WDOG = %h", data));
  u_apb.read(12'h00C, data, slverr);
  if (data != 32'h1000) fail($sformatf("WR_WDOG = %h", data));
  u_apb.write(12'h008, 32'h0000_0345, slverr);
  u_apb.read(12'h008, data, slverr);
  if (data[15:0] != 16'h0345) fail($sformatf("RD_WDOG reads %h after writing 345", data));
  u_apb.write(12'h008, 32'h1000, slverr);
  u_apb.write(12'h00C, 32'h0000_0678, slverr);
  u_apb.read(12'h00C, data, slverr);
  if (data[15:0] != 16'h0678) fail($sformatf("WR_WDOG reads %h after writing 678", data));
  u_apb.write(12'h00C, 32'h1000, slverr);
  // A pop of the empty log and counter clears leave every status at zero
  u_apb.write(12'h040, 32'h0, slverr);
  u_apb.write(12'h020, 32'h0, slverr);
  u_apb.write(12'h024, 32'h0, slverr);
  u_apb.write(12'h028, 32'h0, slverr);
  foreach (zero_regs[i]) begin
    u_apb.read(zero_regs[i], data, slverr);
    if (data != 0 || slverr)
      fail($sformatf("register %h reads %h after reset", zero_regs[i], data));
  end
  u_apb.read(12'h0FC, data, slverr);
  if (!slverr || data != 0) fail("unlisted address: no pslverr or nonzero data");
  u_apb.write(12'h0FC, 32'hFFFF_FFFF, slverr);
  if (!slverr) fail("write to an unlisted address: no pslverr");
  if (irq) fail("irq high after reset");
endtask

// Every register right after reset, against the documented reset values
task automatic test_reg_reset_values();
  logic [11:0] addrs[14] = '{
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h020,
      12'h024, 12'h028, 12'h030, 12'h034, 12'h038, 12'h03C, 12'h040
  };
  logic [31:0] values[14] = '{
      32'h4F4A_5610, 32'h2040_0200, 32'h0000_1000, 32'h0000_1000, 32'h0, 32'h0, 32'h0,
      32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0
  };
  string names[14] = '{
      "ID", "CONFIG", "RD_WDOG", "WR_WDOG", "IRQ_STATUS", "IRQ_ENABLE", "CE_RB",
      "CE_SD", "CE_OI", "ELOG_STATUS", "ELOG_CAUSE", "ELOG_ADDR_LO", "ELOG_ADDR_HI", "ELOG_POP"
  };
  logic [31:0] data;
  bit slverr;
  if (irq) fail("irq high after reset");
  foreach (addrs[i]) begin
    u_apb.read(addrs[i], data, slverr);
    if (slverr) fail($sformatf("%s (%h): pslverr on a read after reset", names[i], addrs[i]));
    if (data != values[i])
      fail($sformatf("%s (%h) reads %h after reset, documented %h", names[i], addrs[i], data,
                     values[i]));
  end
endtask

// Error log through BRESP errors: fill, overflow, clear, refill, pop
task automatic elog_check_status(logic [31:0] want, string when);
  logic [31:0] data;
  bit slverr;
  u_apb.read(12'h030, data, slverr);
  if (data != want) fail($sformatf("%s: ELOG_STATUS = %h, expected %h", when, data, want));
endtask

task automatic elog_check_irq(logic [31:0] want, string when);
  logic [31:0] data;
  bit slverr;
  u_apb.read(12'h010, data, slverr);
  if (data != want) fail($sformatf("%s: IRQ_STATUS = %h, expected %h", when, data, want));
endtask

// Read the oldest entry and pop it
task automatic elog_pop_head(output longint unsigned pa, output logic [31:0] cause);
  logic [31:0] lo, hi;
  bit slverr;
  u_apb.read(12'h034, cause, slverr);
  u_apb.read(12'h038, lo, slverr);
  u_apb.read(12'h03C, hi, slverr);
  pa = {16'h0, hi[15:0], lo};
  if (hi[31:16] != 0 || lo[5:0] != 0 || cause[31:17] != 0 || cause[15:14] != 0 || cause[7:4] != 0)
    fail($sformatf("log entry with reserved bits set (cause %h, address %h %h)", cause, hi, lo));
  u_apb.write(12'h040, 0, slverr);
  if (slverr) fail("pslverr on ELOG_POP");
endtask

task automatic test_elog_fill(bit check_id);
  logic [31:0] data, cause;
  bit slverr;
  longint unsigned pa, first, second;
  longint unsigned err_lines[$];
  longint unsigned base = region_addr(6 * PAGE);
  longint unsigned base2 = region_addr(7 * PAGE);
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  u_apb.write(12'h014, 32'h2, slverr);

  // Six failing lines of eight: four logged, two dropped
  void'(translate(base, 1, pa));
  first = pa >> 6;
  for (int k = 0; k < 8; k++) begin
    if (k == 2 || k == 5) continue;
    wr_err[first+k] = (k % 2) ? 2'd3 : 2'd2;
    err_lines.push_back(first + k);
  end
  push(mk_op(1, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 0, 0, base, 8));
  drain();
  elog_check_status(32'h0002_0104, "six errors");
  elog_check_irq(32'h3, "six errors");
  if (!irq) fail("irq low with the overflow bit enabled and set");

  // Clearing the overflow bit clears the dropped count and nothing else
  u_apb.write(12'h010, 32'h2, slverr);
  elog_check_status(32'h0000_0004, "overflow cleared");
  elog_check_irq(32'h1, "overflow cleared");
  @(posedge clk);
  if (irq) fail("irq high with only the disabled bit set");

  // Five pops; after the first, two more errors: one logged, one dropped
  for (int p = 0; p < 5; p++) begin
    bit found = 0;
    if (p == 1) begin
      elog_check_status(32'h0000_0003, "after one pop");
      void'(translate(base2, 1, pa));
      second = pa >> 6;
      wr_err[second] = 2'd2;
      wr_err[second+1] = 2'd3;
      err_lines.push_back(second);
      err_lines.push_back(second + 1);
      push(mk_op(1, UMOP_NORMAL, 64, 64, 16, 16, 0, 1, 0, 0, base2, 8));
      drain();
      elog_check_status(32'h0001_0104, "two more errors");
      elog_check_irq(32'h3, "two more errors");
    end
    elog_pop_head(pa, cause);
    foreach (err_lines[i]) begin
      if (err_lines[i] == pa >> 6) begin
        int want = wr_err[pa>>6] == 2'd2 ? 1 : 2;
        found = 1;
        if (cause[3:0] != want)
          fail($sformatf("pop %0d: cause %0d for the line at %h, expected %0d", p, cause[3:0], pa,
                         want));
        if (check_id && (!cause[16] || cause[13:8] != u_axi.aw_id_of_line[pa>>6]))
          fail($sformatf("pop %0d: ID %0d valid %0d for the line at %h, expected write %0d", p,
                         cause[13:8], cause[16], pa, u_axi.aw_id_of_line[pa>>6]));
        err_lines.delete(i);
        break;
      end
    end
    if (!found) fail($sformatf("pop %0d: entry at %h is not a failing line not yet popped", p, pa));
  end

  // The dropped count and overflow stay until cleared
  elog_check_status(32'h0001_0100, "log empty");
  if (err_lines.size() != 3)
    fail($sformatf("%0d failing lines left out of the log, expected 3", err_lines.size()));
  u_apb.read(12'h034, data, slverr);
  if (data != 0) fail($sformatf("ELOG_CAUSE = %h with the log empty", data));
  u_apb.read(12'h038, data, slverr);
  if (data != 0) fail($sformatf("ELOG_ADDR_LO = %h with the log empty", data));
  u_apb.read(12'h03C, data, slverr);
  if (data != 0) fail($sformatf("ELOG_ADDR_HI = %h with the log empty", data));

  // A pop of the empty log changes nothing
  u_apb.write(12'h040, 0, slverr);
  elog_check_status(32'h0001_0100, "pop of the empty log");

  u_apb.write(12'h010, 32'h7, slverr);
  elog_check_status(32'h0000_0000, "all cleared");
  elog_check_irq(32'h0, "all cleared");
  @(posedge clk);
  if (irq) fail("irq high after IRQ_STATUS was cleared");
endtask

// Random mixes
task automatic test_random(int ops, bit faults, bit kill_mode, bit stress);
  longint unsigned alias_va = REGION_VA + longint'(REGION_PAGES * PAGE);
  map_region(REGION_VA, REGION_PAGES);
  if (stress) stress_models();
  else quick_models();
  // Two pages seen under a second name
  map_page(alias_va >> 12, region_ppn((REGION_VA >> 12) + 3));
  map_page((alias_va >> 12) + 1, region_ppn((REGION_VA >> 12) + 10));
  if (faults) begin
    map_page((REGION_VA >> 12) + 7, 0, 0, 0, 0, 0);
    map_page((REGION_VA >> 12) + 13, region_ppn((REGION_VA >> 12) + 13), 1, 1, 1);
    map_page((REGION_VA >> 12) + 17, region_ppn((REGION_VA >> 12) + 17), 1, 0);
    for (int n = 0; n < 6; n++) begin
      longint unsigned pa;
      void'(translate(region_addr($urandom_range(REGION_PAGES * PAGE - 1)), 0, pa));
      if (pa != 0) rd_err[pa>>6] = 2'($urandom_range(2, 3));
    end
    u_axi.hold_percent = 2;
  end
  if (kill_mode) begin
    kill_per_mille = 15;
    kill_presented_draws = 1;
  end
  for (int n = 0; n < ops; n++) begin
    op_t op = random_op(REGION_VA, (REGION_PAGES + 2) * PAGE, 4);
    push(op);
  end
endtask

// Reset in mid-traffic, then every port in the first cycle after reset
task automatic test_reset_traffic();
  logic [31:0] data;
  bit slverr;
  map_region(REGION_VA, REGION_PAGES);
  stress_models();
  u_axi.ar_ready_percent = 100;
  u_axi.aw_ready_percent = 100;
  u_axi.w_ready_percent  = 100;
  for (int round = 0; round < 3; round++) begin
    for (int n = 0; n < 60; n++) push(random_op(REGION_VA, REGION_PAGES * PAGE, 2));
    repeat (300 + $urandom_range(600)) @(posedge clk);
    for (int n = 0; n < 20; n++) push(random_op(REGION_VA, REGION_PAGES * PAGE, 2));
    first_cycle_accesses = 1;
    reset_request = 2 + $urandom_range(4);
    @(reset_exit_ev);
    u_apb.read(12'h000, data, slverr);
    if (data != 32'h4F4A5610) fail($sformatf("ID = %h in the first access after reset", data));
    if (!first_cycle_dispatch) fail("tb: no op offered in the first cycle after reset");
    drain();
  end
endtask

// Streams: lines per cycle from the first AR (AW) to the last R (B)
task automatic test_perf(bit store, bit misaligned);
  int ops = 96;
  longint unsigned base = region_addr(0) + (misaligned ? 64'd8 : 64'd0);
  real figure;
  string name = {store ? "vse64" : "vle64", "_lmul8_", misaligned ? "misaligned" : "aligned"};
  map_region(REGION_VA, 16);
  u_axi.rd_min_latency = 60;
  u_axi.rd_max_latency = 60;
  u_axi.wr_min_latency = 20;
  u_axi.wr_max_latency = 20;
  u_tlb.min_latency = 2;
  u_tlb.max_latency = 2;
  u_tlb.first_miss_per_page = 1;
  disp_gap_percent = 0;
  commit_max_delay = 0;
  u_axi.perf_clear();
  for (int n = 0; n < ops; n++)
    push(mk_op(store, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 1, 1, base + longint'((n % 64) * 512), 8));
  drain();
  if (store) figure = real'(u_axi.w_count) / real'(u_axi.last_b - u_axi.first_aw + 1);
  else figure = real'(u_axi.r_count) / real'(u_axi.last_r - u_axi.first_ar + 1);
  $display("PERF %s %0.3f target 0.9", name, figure);
  if (figure < 0.9) fail($sformatf("%s: %0.3f lines per cycle, target 0.9", name, figure));
endtask

// Read watchdog: a held beat is an access fault, and the late beat is dropped
task automatic test_read_timeout();
  bit slverr;
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  redispatch_percent = 100;
  u_apb.write(12'h008, 32'd100, slverr);
  for (int n = 0; n < 24; n++) begin
    int eews[4] = '{8, 16, 32, 64};
    int eew = eews[n%4];
    longint unsigned base = region_addr($urandom_range(REGION_PAGES * PAGE - 600));
    longint unsigned pa;
    op_t op = us_op(0, eew, eew, 64, $urandom_range(1), $urandom_range(1), $urandom_range(1), base);
    op.vl = vlmax(eew, 64);
    if (n % 4 == 3) op.umop = UMOP_FOF;
    void'(translate(base + longint'($urandom_range(op.vl * eew / 8 - 1)), 0, pa));
    wait_ops_done();
    rd_timeout.delete();
    rd_timeout[pa>>6] = 400;
    push(op);
    push(us_op(0, eew, eew, 8, 1, 0, 0, base + 64'd4096));
    wait_ops_done();
    drain();
  end
  rd_timeout.delete();
  u_apb.write(12'h008, 32'h1000, slverr);
endtask

// Stores that send nothing: trapped at their first element, or every element masked off
task automatic test_store_nothing();
  longint unsigned hole = REGION_VA + 9 * PAGE;
  map_region(REGION_VA, REGION_PAGES);
  map_page(hole >> 12, 0, 0, 0, 0, 0);
  quick_models();
  redispatch_percent = 100;
  for (int n = 0; n < 16; n++) begin
    op_t st;
    if (n % 2 == 0) begin
      st = us_op(1, 32, 32, 8, 1, 0, 0, hole + longint'($urandom_range(PAGE - 600)));
      st.vstart = $urandom_range(3);
    end else begin
      wait_ops_done();
      set_arch(0, '0);
      st = us_op(1, 32, 32, 8, 0, 0, 0, region_addr($urandom_range(REGION_PAGES * PAGE - 600)));
    end
    push(st);
    push(us_op(0, 64, 64, 8, 1, 0, 0, region_addr($urandom_range(REGION_PAGES * PAGE - 600))));
    push(us_op(1, 64, 64, 8, 1, 0, 0, st.base));
  end
  drain();
endtask

// Kill in the cycle of the killed op's last read beat, then reuse the tag at once
task automatic test_kill_last_beat();
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  u_axi.rd_min_latency = 40;
  u_axi.rd_max_latency = 60;
  redispatch_percent   = 100;
  for (int n = 0; n < 24; n++) begin
    longint unsigned base = region_addr($urandom_range(REGION_PAGES * PAGE - 600)) & ~64'h3F;
    int id = -1;
    push(us_op(0, 64, 64, 8, 1, $urandom_range(1), $urandom_range(1), base));
    while (u_axi.reads_outstanding == 0) @(posedge clk);
    for (int i = 0; i < 64; i++) if (u_axi.reads[i].busy) id = i;
    // Offsets -1, 0 and +1 put the kill one cycle before the beat, with it and after it
    kill_request_at  = u_axi.reads[id].due + longint'(n % 3) - 1;
    kill_request_seq = rob[0].seq;
    while (kill_request_seq >= 0) @(posedge clk);
    wait_ops_done();
  end
  kill_request_at = 0;
endtask

// A killed load's TLB miss is still out when the fence is raised: the fence
// waits for the reply, and a page remapped after it is translated again
task automatic test_fence_after_killed_miss();
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  redispatch_percent = 0;
  for (int round = 0; round < 4; round++) begin
    longint unsigned va = REGION_VA + longint'((5 + round) * PAGE) +
        (longint'($urandom_range(PAGE - 600)) & ~64'h7);
    longint unsigned vpn = va >> 12;
    int requests_before, target;

    // Miss, then kill while the reply is out
    u_tlb.min_latency = 200;
    u_tlb.max_latency = 200;
    push(us_op(0, 64, 64, 8, 1, 0, 0, va));
    while (u_tlb.requests.size() == 0) @(posedge clk);
    repeat ($urandom_range(1, 30)) @(posedge clk);
    if (u_tlb.requests.size() == 0 || rob.size() == 0)
      fail("tb: the TLB reply or the completion came before the kill");
    kill_request_seq = rob[0].seq;
    while (kill_request_seq >= 0) @(posedge clk);

    // Fence while the reply is still out; ready is checked every cycle
    fence_ready_strict = 1;
    target = fence_done + 1;
    fence_request++;
    while (fence_done < target) @(posedge clk);
    fence_ready_strict = 0;
    if (u_tlb.requests.size() != 0 || fence_accept_at < last_tlb_reply_at)
      fail($sformatf(
           "fence accepted at cycle %0d before the TLB reply of the killed load (cycle %0d)",
           fence_accept_at,
           last_tlb_reply_at
           ));
    info($sformatf(
         "round %0d: TLB reply at cycle %0d, fence accepted at cycle %0d",
         round,
         last_tlb_reply_at,
         fence_accept_at
         ));

    // Remap after the fence; the load must see the new frame
    map_page(vpn, REGION_PPN + 64'h2000 + longint'(round));
    u_tlb.min_latency = 2;
    u_tlb.max_latency = 2;
    requests_before = u_tlb.requests_total;
    push(us_op(0, 64, 64, 8, 1, 0, 0, va));
    drain();
    if (u_tlb.requests_total == requests_before)
      fail("no TLB request for the remapped page after the fence");
  end
endtask

// A checked store keeps its physical pages: a remap without a fence between
// completion and commit must not move its bytes, and it is not translated again
task automatic test_store_remap_before_perform();
  int eews[4] = '{8, 16, 32, 64};
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  for (int round = 0; round < 8; round++) begin
    int eew = eews[round%4];
    bit evict = round % 2;
    bit crossing = round >= 4;
    longint unsigned page = REGION_VA + longint'((2 + (round % 4) * 3) * PAGE);
    longint unsigned base;
    longint unsigned vpns[$];
    longint unsigned new_ppns[$];
    longint unsigned done_at;
    int aw_before, spins;
    op_t st;

    if (crossing) base = page + PAGE - 64'd8 * longint'($urandom_range(1, 15));
    else base = page + (longint'($urandom_range(PAGE - 600)) & ~longint'(eew / 8 - 1));
    st = mk_op(1, UMOP_NORMAL, eew, eew, 16, vlmax(eew, 16), 0, 1, 0, 0, base, 2 * $urandom_range(15));
    vpns.push_back(base >> 12);
    if (((base + longint'(st.vl * eew / 8) - 1) >> 12) != (base >> 12))
      vpns.push_back((base >> 12) + 1);

    wait_ops_done();
    commit_hold = 1;
    push(st);
    while (!(rob.size() != 0 && rob[0].completed)) @(posedge clk);
    if (rob[0].got.trap) fail("tb: the store to remap trapped");
    done_at = now;
    tlb_log.delete();
    log_tlb = 1;

    // Younger loads on other pages can push the store's pages out of the page cache
    if (evict) begin
      for (int n = 0; n < 10; n++)
      push(us_op(0, 64, 64, 8, 1, 0, 0, REGION_VA + longint'((14 + n) * PAGE) + 64'd256));
      spins = 0;
      while ((program_ops.size() != 0 || rob[rob.size()-1].completed == 0) && spins < 4000) begin
        @(posedge clk);
        spins++;
      end
      if (spins >= 4000) info("younger loads did not all complete before the store's commit");
    end

    // Remap without a fence, then commit
    foreach (vpns[j]) begin
      new_ppns.push_back(REGION_PPN + 64'h3000 + longint'(round * 2 + j));
      map_page(vpns[j], new_ppns[j]);
    end
    aw_before = u_axi.aw_count;
    commit_hold = 0;
    drain();
    log_tlb = 0;

    foreach (tlb_log[n])
    foreach (vpns[j])
    if (tlb_log[n].vpn == vpns[j])
      fail($sformatf(
           "TLB request for page %h of a checked store at cycle %0d (completed at %0d)",
           vpns[j],
           tlb_log[n].at,
           done_at
           ));
    if (u_axi.aw_count == aw_before) fail("the committed store sent no write");
    info($sformatf(
         "round %0d: store to pages %p completed at cycle %0d, %0d writes, %0d TLB requests after it",
         round,
         vpns,
         done_at,
         u_axi.aw_count - aw_before,
         tlb_log.size()
         ));
    foreach (new_ppns[j])
    for (int l = 0; l < 64; l++)
    if (axi_mem.exists((new_ppns[j] << 6) + longint'(l)))
      fail($sformatf("write to line %h of the new frame", ((new_ppns[j] << 6) + longint'(l)) << 6));
  end
endtask

// A contiguous load checked while older stores wait for their B keeps what its
// check found. Its pages are pushed out of the page cache and the page table
// is changed before its pass: a remapped page must still read the old frame,
// and a page that faulted at the check must still fault after it is mapped.
task automatic test_checked_load(bit fault_at_check);
  int eews[4] = '{8, 16, 32, 64};
  int hold = 1500;
  longint unsigned page_st = REGION_VA + 2 * PAGE;
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  u_tlb.min_latency  = 2;
  u_tlb.max_latency  = 2;
  redispatch_percent = 0;
  for (int round = 0; round < 8; round++) begin
    int eew = eews[round%4];
    int ebytes = eew / 8;
    int vmax = vlmax(eew, 8);
    bit crossing = fault_at_check || round >= 4;
    bit fof = fault_at_check && round >= 4;
    bit masked = fault_at_check && round % 2 == 1;
    bit vta = $urandom_range(1);
    bit vma = $urandom_range(1);
    int block = 40 + 4 * round + (fault_at_check ? 40 : 0);
    longint unsigned page0 = REGION_VA + longint'(block * PAGE);
    longint unsigned page1 = page0 + PAGE;
    longint unsigned alias_page = page0 + 2 * PAGE;
    longint unsigned frame0 = REGION_PPN + 64'h2100 + longint'(block * 2);
    longint unsigned new_frames[2] = '{region_ppn(page_st >> 12), region_ppn((page_st >> 12) + 1)};
    longint unsigned vpns[$];
    longint unsigned ld_base, st_base, hold_line, pa;
    longint unsigned checked_at, remapped_at;
    int split = 0, ld_seq, ld_idx, spins;
    bit all_seen, all_done;
    vreg_t mask;
    op_t st_x, st_z, ld;

    wait_ops_done();
    drain();
    wr_hold.delete();

    // Load L on page 0, or across pages 0 and 1; S2 writes 8 of its page-0
    // bytes through an alias, so L waits for the B of S2
    map_page(page0 >> 12, frame0);
    map_page(alias_page >> 12, frame0);
    if (fault_at_check) map_page(page1 >> 12, 0, 0, 0, 0, 0);
    else map_page(page1 >> 12, frame0 + 1);
    if (crossing) begin
      split   = masked ? $urandom_range(1, vmax - 2) : $urandom_range(1, vmax - 1);
      ld_base = page1 - longint'(split * ebytes);
      st_base = alias_page + PAGE - 64'd8;
    end else begin
      ld_base = page0 + 64'd64 * longint'($urandom_range(PAGE / 64 - 1));
      st_base = alias_page + (ld_base & 64'hFFF) + 64'd8 * longint'($urandom_range(7));
    end
    vpns.push_back(page0 >> 12);
    if (crossing) vpns.push_back(page1 >> 12);
    ld =
        mk_op(0, fof ? UMOP_FOF : UMOP_NORMAL, eew, eew, 8, vmax, 0, !masked, vta, vma, ld_base, 8);
    st_z = mk_op(1, UMOP_NORMAL, 64, 64, 8, 1, 0, 1, 0, 0, st_base, 24);
    void'(translate(st_base, 1, pa));
    hold_line = pa >> 6;
    wr_hold[hold_line] = hold;

    // S writes the frame that page 0 is remapped to, at the line L would read
    // there, and is still in the op table when L is checked
    st_x = mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0,
                 page_st + ((ld_base & 64'hFFF) & ~64'h3F), 16);
    if (!fault_at_check) begin
      void'(translate(st_x.base, 1, pa));
      wr_hold[pa>>6] = hold;
    end

    if (masked) begin
      mask = random_vreg();
      mask[split] = 0;
      mask[split+1] = 1;
      set_arch(0, mask);
    end

    tlb_log.delete();
    log_tlb = 1;
    u_axi.b_log.delete();
    u_axi.log_events = 1;
    ld_seq = seq_next + (fault_at_check ? 1 : 2);
    if (!fault_at_check) push(st_x);
    push(st_z);
    push(ld);

    // Check of L: one TLB request per page, answered
    spins = 0;
    do begin
      @(posedge clk);
      spins++;
      all_seen = 1;
      foreach (vpns[j]) begin
        bit seen = 0;
        foreach (tlb_log[n]) if (tlb_log[n].vpn == vpns[j]) seen = 1;
        if (!seen) all_seen = 0;
      end
    end while (!(all_seen && u_tlb.requests.size() == 0) && spins < 1000);
    if (spins >= 1000)
      fail($sformatf(
           "round %0d: no TLB request for the pages %p of the load while older stores were in the op table",
           round,
           vpns
           ));
    checked_at = now;
    ld_idx = rob_find_seq(ld_seq);
    if (ld_idx < 0 || !rob[ld_idx].accepted)
      fail($sformatf("tb: round %0d: the load is not held after its check", round));
    snapshot_pages(ld_idx);

    // Six younger loads over twelve other pages push L's pages out of the page cache
    for (int n = 0; n < 6; n++) begin
      longint unsigned fill_va = REGION_VA + longint'((8 + 2 * n) * PAGE) - 64'd32;
      push(mk_op(0, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, fill_va, 16 + 8 * (n % 2)));
    end
    spins = 0;
    do begin
      @(posedge clk);
      spins++;
      all_done = program_ops.size() == 0;
      foreach (rob[i]) if (rob[i].seq > ld_seq && !rob[i].completed) all_done = 0;
    end while (!all_done && spins < 1000);
    if (spins >= 1000)
      fail($sformatf("tb: round %0d: the younger loads did not complete while L was held", round));
    foreach (u_axi.b_log[n])
    if (u_axi.b_log[n].line == hold_line)
      fail($sformatf("tb: round %0d: the B of S2 came before the page-table change", round));
    ld_idx = rob_find_seq(ld_seq);
    if (ld_idx < 0 || rob[ld_idx].completed)
      fail($sformatf(
           "round %0d: the load completed before the B of an older store to its bytes", round));

    // Page-table change without a fence
    if (fault_at_check) map_page(page1 >> 12, frame0 + 1);
    else foreach (vpns[j]) map_page(vpns[j], new_frames[j]);
    remapped_at = now;
    drain();
    log_tlb = 0;
    u_axi.log_events = 0;

    foreach (tlb_log[n])
    foreach (vpns[j])
    if (tlb_log[n].vpn == vpns[j] && tlb_log[n].at > checked_at)
      fail($sformatf(
           "round %0d: TLB request for page %h of the checked load at cycle %0d (checked by cycle %0d, page table changed at cycle %0d)",
           round,
           vpns[j],
           tlb_log[n].at,
           checked_at,
           remapped_at
           ));
    info($sformatf(
         "round %0d: %s load, masked %0d, eew %0d, split %0d, checked by cycle %0d, page table changed at cycle %0d",
         round,
         fof ? "fault-only-first" : "normal",
         masked,
         eew,
         split,
         checked_at,
         remapped_at
         ));
  end
  wr_hold.delete();
endtask

// A store trapped at element 1 performs element 0 on line L; a younger load of L
// (directly or through an alias page) waits for that write's B and sees its data
task automatic test_store_trap_partial_load(bit alias_pages);
  int eews[4] = '{8, 16, 32, 64};
  longint unsigned page_a = REGION_VA + 4 * PAGE;
  longint unsigned page_b = page_a + PAGE;
  longint unsigned page_alias = REGION_VA + 30 * PAGE;
  map_region(REGION_VA, REGION_PAGES);
  map_page(page_b >> 12, 0, 0, 0, 0, 0);
  map_page(page_alias >> 12, region_ppn(page_a >> 12));
  quick_models();
  redispatch_percent = 100;
  for (int round = 0; round < 8; round++) begin
    int eew = eews[round%4];
    int ebytes = eew / 8;
    longint unsigned st_base = page_b - longint'(ebytes);
    longint unsigned ld_base = (alias_pages ? page_alias : page_a) + PAGE - 64;
    longint unsigned pa, line;
    longint unsigned b_at = 0;
    longint unsigned first_ar = 0;
    int ars = 0;
    op_t st, ld;

    void'(translate(st_base, 1, pa));
    line = pa >> 6;
    wait_ops_done();
    drain();
    wr_hold.delete();
    wr_hold[line] = 50;
    u_axi.ar_log.delete();
    u_axi.b_log.delete();
    u_axi.log_events = 1;

    st = mk_op(1, UMOP_NORMAL, eew, eew, 8, vlmax(eew, 8), 0, 1, 0, 0, st_base, 2 * $urandom_range(3));
    ld = mk_op(0, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, ld_base, 8 + $urandom_range(7));
    // The second half straddles into the faulting page, so the load traps as well
    if (round >= 4) ld.base = ld_base + 64'd64 - 64'd8 * longint'($urandom_range(1, 7));
    push(st);
    push(ld, -1, round % 2);
    drain();
    u_axi.log_events = 0;

    foreach (u_axi.b_log[n])
    if (u_axi.b_log[n].line == line && b_at == 0) b_at = u_axi.b_log[n].at;
    if (b_at == 0) fail($sformatf("no B for line %h, which holds element 0 of the store", line << 6));
    foreach (u_axi.ar_log[n]) begin
      if (u_axi.ar_log[n].line != line) continue;
      ars++;
      if (first_ar == 0) first_ar = u_axi.ar_log[n].at;
      if (u_axi.ar_log[n].at < b_at)
        fail($sformatf(
             "AR for line %h at cycle %0d, before the B of the store's write at cycle %0d",
             line << 6,
             u_axi.ar_log[n].at,
             b_at
             ));
    end
    if (ars == 0) fail($sformatf("no AR for line %h from the load", line << 6));
    info($sformatf(
         "round %0d: B of line %h at cycle %0d, %0d ARs of it, the first at cycle %0d",
         round,
         line << 6,
         b_at,
         ars,
         first_ar
         ));
  end
  wr_hold.delete();
endtask

// Watchdog timeout on line 0 and a page fault on a later page: the access
// fault on line 0 wins, line 0 is never written and its late beat is dropped
task automatic test_late_fault_after_timeout();
  int eews[4] = '{8, 16, 32, 64};
  longint unsigned page_a = REGION_VA + 6 * PAGE;
  longint unsigned page_b = page_a + PAGE;
  bit slverr;
  map_region(REGION_VA, REGION_PAGES);
  map_page(page_b >> 12, 0, 0, 0, 0, 0);
  quick_models();
  redispatch_percent = 100;
  u_apb.write(12'h008, 32'd100, slverr);
  for (int round = 0; round < 4; round++) begin
    int eew = eews[round];
    int ebytes = eew / 8;
    longint unsigned base = page_b - 64'd256;
    longint unsigned pa, line0;
    op_t op = mk_op(0, UMOP_NORMAL, eew, eew, 64, vlmax(eew, 64), 0, round < 2, 1, 1, base, 8);
    entry_t e;

    void'(translate(base, 0, pa));
    line0 = pa >> 6;
    wait_ops_done();
    if (!op.vm) begin
      vreg_t mask = random_vreg();
      mask[0] = 1;
      set_arch(0, mask);
    end
    rd_timeout.delete();
    rd_timeout[line0] = 400;
    push(op);
    while (!(rob.size() != 0 && rob[0].completed)) @(posedge clk);
    e = rob[0];

    // No byte of an element on line 0 may have been written, except the
    // all-ones fill of a masked-off element, which needs no memory data
    for (int i = 0; i < 64 / ebytes; i++) begin
      int r = e.op.vd + (i * ebytes) / 64;
      bit fill = !e.op.vm && !ref_arch[0][i];
      for (int b = 0; b < ebytes; b++)
      if (written[r][(i*ebytes+b)%64] && !(fill && vrf[r][((i*ebytes+b)%64)*8+:8] == 8'hFF))
        fail($sformatf(
             "VRF write of element %0d (p%0d byte %0d) from the timed-out line %h",
             i,
             r,
             (i * ebytes + b) % 64,
             line0 << 6
             ));
    end
    drain();
  end
  rd_timeout.delete();
  u_apb.write(12'h008, 32'h1000, slverr);
endtask

// P1 the other way round: the TLB holds its reply for the faulting page past
// the read watchdog bound, so a lower element's timeout is recorded first and
// the page fault of a higher element reaches wb after it. The lowest element
// must still win.
task automatic test_timeout_then_late_fault();
  int eews[4] = '{8, 16, 32, 64};
  longint unsigned page_a = REGION_VA + 6 * PAGE;
  longint unsigned page_b = page_a + PAGE;
  int beats_before_reply = 0;
  list_models();
  map_page(page_b >> 12, 0, 0, 0, 0, 0);
  redispatch_percent = 0;
  for (int round = 0; round < 16; round++) begin
    int kind = round % 4;
    int limit = 64 + $urandom_range(96);
    int bound = limit + limit / 4 + 8;
    int reply_latency = bound + 80 + $urandom_range(80);
    bit beat_first = (round / 4) % 2 == 0;
    int eew = eews[$urandom_range(3)];
    int ebytes = eew / 8;
    int timed_elem, fault_elem, delay;
    longint unsigned pa, timed_line, ar_at, reply_at, beat_at;
    vreg_t mask = random_vreg();
    op_t op;
    entry_t e;

    wait_ops_done();
    drain();
    reg_wr(REG_RD_WDOG, 32'(limit));

    // Unit-stride (normal or fault-only-first) over the last four lines of
    // page a into page b, one of those lines timing out
    if (kind < 2) begin
      int line_k = $urandom_range(3);
      op = mk_op(0, kind ? UMOP_FOF : UMOP_NORMAL, eew, eew, 64, vlmax(eew, 64), 0, round % 3 != 2,
                 $urandom_range(1), $urandom_range(1), page_b - 64'd256, 8);
      timed_elem = line_k * 64 / ebytes;
      fault_elem = 256 / ebytes;
      void'(translate(op.base + 64'd64 * longint'(line_k), 0, pa));
    end else begin
      // Gather, unordered or ordered: elements below the timed one on another
      // line of page a, the fault on page b, the rest anywhere on page a
      longint unsigned values[$];
      timed_elem = $urandom_range(2);
      fault_elem = timed_elem + 1 + $urandom_range(3);
      for (int i = 0; i < 8; i++) begin
        longint unsigned v;
        if (i < timed_elem) v = 64'd1024 + 64'd8 * longint'(i);
        else if (i == timed_elem) v = 64'd512 + 64'd8 * longint'($urandom_range(7));
        else if (i == fault_elem) v = longint'(PAGE) + 64'd8 * longint'($urandom_range(400));
        else if (i < fault_elem) v = ($urandom_range(1) ? 64'd512 : 64'd2048) + 64'd8 * longint'(i);
        else v = 64'd8 * longint'($urandom_range(500));
        values.push_back(v);
      end
      set_indices(24, 8, values);
      op = mk_list(0, (kind == 2) ? 1 : 3, 64, (eew < 32) ? 64 : eew, 8, 0, 8, 0, round % 3 != 2,
                   $urandom_range(1), $urandom_range(1), page_a, 0, 8, 24);
      void'(translate(page_a + values[timed_elem], 0, pa));
    end
    if (!op.vm) begin
      mask[timed_elem] = 1;
      mask[fault_elem] = 1;
      set_arch(0, mask);
    end
    timed_line = pa >> 6;
    rd_timeout.delete();
    rd_timeout[timed_line] = beat_first ? bound + 10 : reply_latency + 200;
    u_tlb.page_latency.delete();
    u_tlb.page_latency[page_b>>12] = reply_latency;

    probe_start();
    push(op);
    while (!(rob.size() != 0 && rob[0].completed)) @(posedge clk);
    e = rob[0];
    wait_ops_done();
    drain();
    probe_stop();
    u_tlb.page_latency.delete();

    // The model must name the timeout, and the fault must have come after it
    if (e.op.umop == UMOP_FOF && timed_elem > 0) begin
      if (e.expected.trap || !e.expected.vl_valid || e.expected.vl != timed_elem)
        fail($sformatf("tb: round %0d: the model expects %s, not a trim at %0d", round,
                       cpl_str(e.expected), timed_elem));
    end else if (!e.expected.trap || e.expected.vstart != timed_elem ||
                 e.expected.causes != (1 << CAUSE_LD_ACCESS))
      fail($sformatf("tb: round %0d: the model expects %s, not an access fault at %0d", round,
                     cpl_str(e.expected), timed_elem));
    delay = probe_response(0, timed_line, ar_at);
    reply_at = probe_tlb_reply(page_b >> 12);
    if (ar_at == 0 || delay == 0) fail($sformatf("tb: round %0d: no AR or no late beat of line %h",
                                                 round, timed_line << 6));
    if (reply_at <= ar_at + longint'(bound) + 16)
      fail($sformatf("tb: round %0d: TLB reply for page b at cycle %0d, AR of the timed line at %0d with bound %0d",
                     round, reply_at, ar_at, bound));
    beat_at = ar_at + longint'(delay);
    if (beat_at < reply_at) beats_before_reply++;

    // A unit-stride load writes no byte of an element on the timed-out line,
    // except the all-ones fill of a masked-off element
    if (kind < 2)
      for (int i = timed_elem; i < timed_elem + 64 / ebytes; i++) begin
        int r = e.op.vd + (i * ebytes) / 64;
        bit fill = !e.op.vm && !mask[i];
        for (int b = 0; b < ebytes; b++)
          if (written[r][(i*ebytes+b)%64] && !(fill && vrf[r][((i*ebytes+b)%64)*8+:8] == 8'hFF))
            fail($sformatf("round %0d: VRF write of element %0d (p%0d byte %0d) from the timed-out line %h",
                           round, i, r, (i * ebytes + b) % 64, timed_line << 6));
      end
    info($sformatf("round %0d: %s, timeout at element %0d (AR at %0d, bound %0d), page fault at element %0d replied at %0d, late beat at %0d",
                   round, op_str(e.op), timed_elem, ar_at, bound, fault_elem, reply_at, beat_at));
  end
  if (beats_before_reply == 0 || beats_before_reply == 16)
    fail($sformatf("tb: the late beat came before the fault in %0d of 16 rounds", beats_before_reply));
  rd_timeout.delete();
  reg_wr(REG_RD_WDOG, 32'h1000);
endtask

// A younger load is killed at offsets swept across an older one-line load's
// completion; the older load must still complete once and commit
task automatic test_kill_meets_completion();
  int rounds = 200;
  int max_offset = 40;
  int quiet = 8;
  longint unsigned slow_va = REGION_VA + 20 * PAGE;
  int met = 0;
  int spread[int];
  int delay_min = 1000, delay_max = 0;
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  u_axi.rd_min_latency = 4;
  u_axi.rd_max_latency = 4;
  u_tlb.min_latency = 2;
  u_tlb.max_latency = 2;
  redispatch_percent = 0;

  // Beats of the younger load are held, so it has not completed when its kill comes
  for (int l = 0; l < 2 * PAGE / 64; l++) begin
    longint unsigned pa;
    void'(translate(slow_va + longint'(l * 64), 0, pa));
    rd_timeout[pa>>6] = 150;
  end

  for (int round = 0; round < rounds; round++) begin
    int offset = round % (max_offset + 1);
    int start = $urandom_range(63);
    int lmul8 = 8 << $urandom_range(3);
    int group = lmul8 / 8;
    longint unsigned a_base = region_addr(64 * $urandom_range(16 * PAGE / 64 - 1) + start);
    longint unsigned b_base = slow_va + (longint'($urandom_range(PAGE)) & ~64'h7);
    int a_vl = $urandom_range(1, 64 - start);
    int a_avd = 8 + $urandom_range(7);
    int b_avd = 16 + ($urandom_range(15) / group) * group;
    bit vta = $urandom_range(1);
    bit vma = $urandom_range(1);
    op_t a = mk_op(0, UMOP_NORMAL, 8, 8, 8, a_vl, 0, 1, vta, vma, a_base, a_avd);
    op_t b = mk_op(0, UMOP_NORMAL, 64, 64, lmul8, vlmax(64, lmul8), 0, 1, 0, 0, b_base, b_avd);
    int a_seq, b_seq, i, delta;
    int a_tag = -1, b_tag = -1, a_cpls = 0, quiet_left = quiet;
    int commits_before;
    longint unsigned a_acc = 0, a_cpl = 0, kill_cyc = 0, cyc, round_start = now;
    bit a_seen = 0, a_gone = 0;

    wait_ops_done();
    a_seq = seq_next;
    b_seq = seq_next + 1;
    commits_before = commits;
    push(a);
    push(b);

    // Sample the ports at the falling edge, so cyc is the edge that takes them
    forever begin
      @(negedge clk);
      cyc = now + 1;

      // Tags, dispatch of A and the kill request for B
      i   = rob_find_seq(a_seq);
      if (i >= 0) begin
        a_seen = 1;
        a_tag  = rob[i].tag;
        if (rob[i].accepted && a_acc == 0) begin
          a_acc = rob[i].accepted_at;
          kill_request_at = a_acc + longint'(offset) - 1;
          kill_request_seq = b_seq;
        end
      end else if (a_seen) a_gone = 1;
      i = rob_find_seq(b_seq);
      if (i >= 0) b_tag = rob[i].tag;

      // Kill, completions
      if (s_kill_valid && b_tag >= 0 && s_kill_tag == b_tag && kill_cyc == 0 && i >= 0)
        kill_cyc = cyc;
      if (m_cpl_valid && a_tag >= 0 && m_cpl_tag == a_tag) begin
        a_cpls++;
        a_cpl = cyc;
        if (a_cpls > 1)
          fail($sformatf(
               "round %0d: older load tag %0d completed again at cycle %0d", round, a_tag, cyc));
      end
      if (m_cpl_valid && b_tag >= 0 && m_cpl_tag == b_tag && cyc != kill_cyc)
        fail($sformatf(
             "round %0d: killed load tag %0d completed at cycle %0d (kill at cycle %0d)",
             round,
             b_tag,
             cyc,
             kill_cyc
             ));

      if (a_acc != 0 && a_cpls == 0 && cyc > a_acc + 400)
        fail($sformatf(
             "round %0d: older load tag %0d accepted at cycle %0d has not completed after 400 cycles (younger tag %0d killed at cycle %0d, offset %0d)",
             round,
             a_tag,
             a_acc,
             b_tag,
             kill_cyc,
             offset
             ));
      if (cyc > round_start + 2000)
        fail($sformatf("round %0d: not finished after 2000 cycles", round));

      // Done once A is committed and B is gone, after a quiet stretch
      if (a_gone && kill_cyc != 0 && i < 0) begin
        if (quiet_left == 0) break;
        quiet_left--;
      end
    end

    if (a_cpls != 1 || commits != commits_before + 1)
      fail($sformatf(
           "round %0d: older load tag %0d completed %0d times and %0d ops committed, expected 1 and 1",
           round,
           a_tag,
           a_cpls,
           commits - commits_before
           ));
    if (kill_cyc == a_cpl || kill_cyc + 1 == a_cpl) met++;
    delta = int'(longint'(kill_cyc) - longint'(a_cpl));
    if (spread.exists(delta)) spread[delta]++;
    else spread[delta] = 1;
    if (int'(a_cpl - a_acc) < delay_min) delay_min = int'(a_cpl - a_acc);
    if (int'(a_cpl - a_acc) > delay_max) delay_max = int'(a_cpl - a_acc);
  end

  drain();
  rd_timeout.delete();
  kill_request_at = 0;
  info($sformatf(
       "older load completes %0d to %0d cycles after dispatch; %0d rounds with the kill in its completion cycle or the one before",
       delay_min,
       delay_max,
       met
       ));
  foreach (spread[d])
    if (d >= -3 && d <= 3)
      info($sformatf("kill %0d cycles after the completion: %0d rounds", d, spread[d]));
  if (met == 0)
    fail("no kill came in the cycle of the older load's completion or the cycle before");
endtask

// ---------------------------------------------------------------------------
// Ops killed in their accept cycle
// ---------------------------------------------------------------------------

// Pages 16 to 23 of the region are used only by ops killed in their accept
// cycle, so any TLB request, AR or AW to them comes from a removed op
localparam int REMOVED_FIRST_PAGE = 16;
localparam int REMOVED_PAGES = 8;

bit removed_watch = 0;
int removed_seq = -1;
int removed_tag = -1;
int removed_block = -1;
bit removed_block_held = 0;
bit removed_next_at_once = 0;
longint unsigned removed_kill_at = 0;
longint unsigned removed_next_at = 0;
longint unsigned removed_tag_cpls[$];
string removed_what = "";

function automatic bit removed_page(longint unsigned vpn);
  longint unsigned first = (REGION_VA >> 12) + REMOVED_FIRST_PAGE;
  return vpn >= first && vpn < first + REMOVED_PAGES;
endfunction

function automatic bit removed_frame(longint unsigned ppn);
  for (int p = 0; p < REMOVED_PAGES; p++)
    if (region_ppn((REGION_VA >> 12) + REMOVED_FIRST_PAGE + p) == ppn) return 1;
  return 0;
endfunction

function automatic longint unsigned removed_base(int round);
  return region_addr(PAGE * (REMOVED_FIRST_PAGE + round % REMOVED_PAGES) +
                     $urandom_range(PAGE - 600));
endfunction

// Sampled at the falling edge, so cycle is the edge that takes the ports
always @(negedge clk) begin
  automatic longint unsigned cycle = now + 1;
  automatic int i;
  if (rst_n && removed_watch) begin
    // Requests for the pages of removed ops
    if (m_tlb_valid && removed_page(m_tlb_vpn))
      fail($sformatf("%s: TLB request for page %h of a removed op at cycle %0d (last kill at %0d)",
                     removed_what, m_tlb_vpn << 12, cycle, removed_kill_at));
    if (m_axi_arvalid && removed_frame(m_axi_araddr >> 12))
      fail($sformatf("%s: AR of line %h of a removed op at cycle %0d (last kill at %0d)",
                     removed_what, m_axi_araddr, cycle, removed_kill_at));
    if (m_axi_awvalid && removed_frame(m_axi_awaddr >> 12))
      fail($sformatf("%s: AW of line %h of a removed op at cycle %0d (last kill at %0d)",
                     removed_what, m_axi_awaddr, cycle, removed_kill_at));

    // The op to remove: its tag and destination block, then its accept
    if (removed_seq >= 0 && removed_kill_at == 0) begin
      i = rob_find_seq(removed_seq);
      if (i >= 0 && !rob[i].accepted) begin
        removed_tag   = rob[i].tag;
        removed_block = rob[i].renamed ? rob[i].new_block : -1;
        if (s_disp_valid && s_disp_ready && s_disp_tag == removed_tag) begin
          if (!(s_kill_valid && s_kill_tag == removed_tag))
            fail($sformatf("tb: %s: tag %0d accepted at cycle %0d without its kill", removed_what,
                           removed_tag, cycle));
          removed_kill_at = cycle;
        end
      end
    end else if (removed_seq >= 0 && cycle > removed_kill_at) begin
      // The freed destination block stays unallocated, so any write to it is the removed op's
      if (removed_block >= 0 && !removed_block_held) begin
        block_refs[removed_block]++;
        removed_block_held = 1;
      end
      if (m_vrfw_valid && removed_block >= 0 && m_vrfw_reg / 8 == removed_block)
        fail($sformatf("%s: VRF write to p%0d (be %h) of the removed tag %0d at cycle %0d, kill at %0d",
                       removed_what, m_vrfw_reg, m_vrfw_be, removed_tag, cycle, removed_kill_at));

      // The new op with the same tag, and its only completion
      if (m_cpl_valid && m_cpl_tag == removed_tag) begin
        if (removed_next_at == 0)
          fail($sformatf("%s: completion of tag %0d at cycle %0d, after its kill at %0d and before a new op took the tag",
                         removed_what, removed_tag, cycle, removed_kill_at));
        if (removed_tag_cpls.size() != 0)
          fail($sformatf("%s: second completion of tag %0d at cycle %0d (first at %0d, kill at %0d, new op accepted at %0d)",
                         removed_what, removed_tag, cycle, removed_tag_cpls[0], removed_kill_at,
                         removed_next_at));
        removed_tag_cpls.push_back(cycle);
      end
      if (s_disp_valid && s_disp_ready && s_disp_tag == removed_tag && removed_next_at == 0)
        removed_next_at = cycle;
      if (removed_next_at_once && cycle == removed_kill_at + 1 && removed_next_at != cycle)
        fail($sformatf("%s: new op with tag %0d not accepted in the cycle after the kill (cycle %0d: valid %0d ready %0d tag %0d)",
                       removed_what, removed_tag, cycle, s_disp_valid, s_disp_ready, s_disp_tag));
    end
  end
end

// Dispatch removed, killed in its accept cycle, then next on the same tag
task automatic removed_start(string what, op_t removed, op_t next, bit next_at_once);
  @(negedge clk);
  removed_what = what;
  removed_tag = -1;
  removed_block = -1;
  removed_block_held = 0;
  removed_kill_at = 0;
  removed_next_at = 0;
  removed_tag_cpls.delete();
  removed_next_at_once = next_at_once;
  removed_seq = seq_next + program_ops.size();
  push(removed, KILL_AT_ACCEPT);
  push(next);
  removed_watch = 1;
endtask

task automatic removed_wait_accepts(int limit);
  int waited = 0;
  while (removed_kill_at == 0 || removed_next_at == 0) begin
    @(negedge clk);
    if (++waited > limit)
      fail($sformatf("%s: kill cycle %0d, new op with tag %0d accepted at %0d, after %0d cycles",
                     removed_what, removed_kill_at, removed_tag, removed_next_at, limit));
  end
  if (rob_find_seq(removed_seq) >= 0) fail("tb: removed op still in the core model");
endtask

// Every op committed and a quiet stretch; the tag completed once, for the new op
task automatic removed_finish(op_t removed, int limit, int quiet);
  int waited = 0;
  while (rob.size() != 0 || program_ops.size() != 0) begin
    @(negedge clk);
    if (++waited > limit)
      fail($sformatf("%s: %0d ops held %0d cycles after the kill at cycle %0d", removed_what,
                     rob.size(), limit, removed_kill_at));
  end
  repeat (quiet) @(negedge clk);
  if (removed_tag_cpls.size() != 1 || removed_tag_cpls[0] <= removed_next_at)
    fail($sformatf("%s: %0d completions of tag %0d after the kill at cycle %0d (first at %0d), new op accepted at %0d",
                   removed_what, removed_tag_cpls.size(), removed_tag, removed_kill_at,
                   removed_tag_cpls.size() != 0 ? removed_tag_cpls[0] : 0, removed_next_at));

  // Memory under a removed store keeps its first contents
  if (removed.store)
    for (int k = 0; k < 512; k++) begin
      longint unsigned pa;
      bit [511:0] line;
      if (translate(removed.base + longint'(k), 1, pa) != TLB_OK) continue;
      line = axi_rd_line(pa >> 6);
      if (line[pa[5:0]*8+:8] != init_byte(pa))
        fail($sformatf("%s: byte %h under the removed store changed", removed_what, pa));
    end
  if (removed_block_held) block_release(removed_block, $sformatf("hold after %s", removed_what));
  removed_block_held = 0;
  removed_seq = -1;
endtask

// Four uncommitted LMUL-8 stores need all 32 data slots, then a fence: the
// slots and op-table entry of a removed store must be back
task automatic removed_store_resources();
  int waited = 0;
  int done = 0;
  commit_hold = 1;
  for (int k = 0; k < 4; k++)
    push(mk_op(1, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 0, 0,
               region_addr(PAGE * (4 * k + $urandom_range(2)) + 64 * $urandom_range(40)), 8 * k));
  while (done < 4) begin
    @(negedge clk);
    done = 0;
    foreach (rob[j]) if (rob[j].completed) done++;
    if (++waited > 3000)
      fail($sformatf("%s: %0d of 4 stores that need all 32 data slots completed in %0d cycles",
                     removed_what, done, waited));
  end
  commit_hold = 0;
  removed_fence(3000);
endtask

task automatic removed_fence(int limit);
  int waited = 0;
  longint unsigned at;
  while (rob.size() != 0 || program_ops.size() != 0) begin
    @(posedge clk);
    if (++waited > limit)
      fail($sformatf("%s: %0d ops still held after %0d cycles", removed_what, rob.size(), limit));
  end
  wm_fence(limit - waited, removed_what, at);
endtask

// Eight uncommitted stores fill the op table, then count ops are offered
// behind them
task automatic removed_fill_table(int count, string what);
  int waited = 0;
  commit_hold = 1;
  for (int k = 0; k < 8; k++)
    push(mk_op(1, UMOP_NORMAL, 8, 8, 8, 64, 0, 1, 0, 0,
               region_addr(PAGE * k + 64 * $urandom_range(50)), k % 2 ? 0 : 24 + k));
  while (rob.size() != 8 || !rob[7].completed) begin
    @(negedge clk);
    if (++waited > 3000) fail($sformatf("%s: the eight stores did not complete", what));
  end
  for (int k = 0; k < count; k++)
    push(mk_op(k % 3 == 2, UMOP_NORMAL, 8, 8, 8, 64, 0, 1, 0, 0,
               region_addr(PAGE * (8 + k % 7) + 64 * $urandom_range(50)),
               k % 3 == 2 ? 0 : (k % 3 == 0 ? 8 : 16)));
endtask

function automatic int removed_waiting();
  int count = 0;
  foreach (rob[j]) if (j >= 8 && rob[j].accepted) count++;
  return count;
endfunction

// Ops the LSU takes in behind a full op table, found from s_disp_ready
task automatic removed_capacity(output int capacity);
  int idle = 0;
  int waited = 0;
  removed_what = "behind a full op table";
  removed_fill_table(12, removed_what);
  capacity = -1;
  while (idle < 50) begin
    @(negedge clk);
    if (removed_waiting() != capacity) begin
      capacity = removed_waiting();
      idle = 0;
    end else idle++;
    if (++waited > 3000) fail("tb: the ops behind a full op table did not settle");
  end
  if (s_disp_ready || !s_disp_valid)
    fail($sformatf("s_disp_ready %0d with %0d ops taken in behind a full op table and one offered",
                   s_disp_ready, capacity));
  if (capacity < 8)
    fail($sformatf("%0d ops taken in behind a full op table, with 8 queue entries", capacity));
  info($sformatf("%0d ops taken in behind a full op table", capacity));
  commit_hold = 0;
  removed_fence(5000);
endtask

// Illegal ops and ops that complete at once as done, on architectural block 3
function automatic op_t removed_at_once_op(int n, bit store, longint unsigned base);
  op_t op = mk_op(store, UMOP_NORMAL, 32, 32, 8, 16, 0, 1, 0, 0, base, 24);
  case (n % 6)
    0: op.vill = 1;
    1: op.width = 3'd1;
    2: op = mk_op(store, UMOP_NORMAL, 32, 32, 16, 16, 0, 1, 0, 0, base, 25);  // odd group, EMUL 2
    3: op.vl = 0;
    4: op.vstart = op.vl + $urandom_range(5);
    default: begin
      op.umop = UMOP_WHOLE;
      op.width = 0;
      op.vstart = 64 + $urandom_range(10);
    end
  endcase
  return op;
endfunction

// Older ops held over the kill: loads on blocks 1 and 2 with slow reads, and a
// store from block 0, all uncommitted until the kill
task automatic removed_push_older(int count);
  for (int k = 0; k < count; k++) begin
    longint unsigned base = region_addr($urandom_range(16 * PAGE - 600));
    case ($urandom_range(2))
      0: push(mk_op(0, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 1, 1, base, 8));
      1: push(mk_op(0, UMOP_NORMAL, 16, 16, 8, 32, 0, 1, 1, 1, base, 16));
      default: push(mk_op(1, UMOP_NORMAL, 32, 32, 8, 16, 0, 1, 0, 0, base, $urandom_range(7)));
    endcase
  end
endtask

// kind 0: unit-stride loads and stores, alone or behind held ops
// kind 1: illegal ops and ops that complete at once
// kind 2: the op takes the last free entry of the dispatch queue
task automatic test_kill_at_accept(int kind);
  int rounds = (kind == 2) ? 8 : 24;
  int capacity = 0;
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  redispatch_percent = 0;
  check_kill_latency = 1;
  set_arch(0, random_vreg());
  if (kind == 2) removed_capacity(capacity);
  for (int round = 0; round < rounds; round++) begin
    bit store = round % 2;
    bit held = (kind != 2) && (round / 2) % 2;
    longint unsigned base = removed_base(round);
    longint unsigned next_base = region_addr($urandom_range(16 * PAGE - 600));
    op_t removed, next;
    string what, where = "";

    // The removed op: vle8.v or vse8.v with vl = 64 first, then other shapes
    if (kind == 1) removed = removed_at_once_op(round / 2, store, base);
    else if (round < 8 || kind == 2) removed = mk_op(store, UMOP_NORMAL, 8, 8, 8, 64, 0, 1, 0, 0, base, 24);
    else begin
      removed = us_op(store, 8 << (round % 4), 8 << (round % 4), 8 << $urandom_range(3),
                      $urandom_range(1), $urandom_range(1), $urandom_range(1), base);
      removed.avd = 24 + removed.avd % 8;
      if (round % 3 == 0) removed.base = removed.base & ~64'h3F;
    end

    // The new op on the same tag
    case ((round / 2) % 4)
      0, 1: next = mk_op(store, UMOP_NORMAL, 8, 8, 8, 64, 0, 1, 0, 0, next_base, 24 + $urandom_range(7));
      2: next = mk_op(!store, UMOP_NORMAL, 32, 32, 16, 32, 0, 1, 1, 1, next_base, 24);
      default: next = (kind == 1) ? removed_at_once_op(round + 3, !store, next_base) :
          mk_op(store, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, next_base, 24 + $urandom_range(7));
    endcase
    if (held) where = " behind held ops";
    if (kind == 2) where = " into the last queue entry";
    what = $sformatf("round %0d: %s killed in its accept cycle%s", round, op_str(removed), where);
    removed_fence(3000);

    if (kind == 2) begin
      int waited = 0;
      int offered = 0;

      // All but one of the places behind a full op table taken
      removed_fill_table(capacity - 1, what);
      while (removed_waiting() != capacity - 1) begin
        @(negedge clk);
        if (++waited > 3000)
          fail($sformatf("%s: %0d of %0d ops taken in behind a full op table", what,
                         removed_waiting(), capacity - 1));
      end
      repeat (10) @(negedge clk);
      foreach (rob[j])
        if (j >= 8 && rob[j].completed)
          fail($sformatf("tb: %s: waiting tag %0d completed while the op table was full", what,
                         rob[j].tag));
      if (!s_disp_ready)
        fail($sformatf("%s: s_disp_ready low with %0d ops waiting, one fewer than found before",
                       what, capacity - 1));

      // The new op takes the last place, so the op offered behind it must wait
      removed_start(what, removed, next, 0);
      push(mk_op(1, UMOP_NORMAL, 8, 8, 8, 64, 0, 1, 0, 0,
                 region_addr($urandom_range(16 * PAGE - 600)), $urandom_range(7)));
      while (removed_kill_at == 0 || removed_next_at == 0) begin
        @(negedge clk);
        if (++waited > 3100)
          fail($sformatf("%s: kill cycle %0d, new op with tag %0d accepted at %0d", what,
                         removed_kill_at, removed_tag, removed_next_at));
      end
      repeat (30) begin
        if (s_disp_valid && s_disp_ready && s_disp_tag != removed_tag)
          fail($sformatf("%s: op accepted at cycle %0d with %0d ops waiting", what, now + 1,
                         capacity));
        if (s_disp_valid && s_disp_tag != removed_tag) offered++;
        @(negedge clk);
      end
      if (offered == 0) fail($sformatf("tb: %s: no op offered behind the new op", what));
      commit_hold = 0;
    end else begin
      if (held) begin
        int waited = 0;
        u_axi.rd_min_latency = 80;
        u_axi.rd_max_latency = 160;
        commit_hold = 1;
        removed_push_older(1 + $urandom_range(2));

        // Right behind the older ops, or once they are accepted, or later still
        if ((round / 4) % 3 != 2)
          while (program_ops.size() != 0 || !rob[rob.size()-1].accepted) begin
            @(negedge clk);
            if (++waited > 3000) fail($sformatf("%s: the older ops were not accepted", what));
          end
        if ((round / 4) % 3 == 1) repeat ($urandom_range(1, 40)) @(negedge clk);
      end
      removed_start(what, removed, next, 1);
      removed_wait_accepts(3000);
      if (held) begin
        foreach (rob[j])
          if (rob[j].seq < removed_seq && !rob[j].accepted)
            fail($sformatf("tb: %s: an older op was not held at the kill", what));
        commit_hold = 0;
      end
    end
    removed_finish(removed, 5000, 200);
    quick_models();
    if (store) removed_store_resources();
    else removed_fence(3000);
  end
  removed_watch = 0;
  info($sformatf("%0d ops killed in their accept cycle", kills_at_accept));
  if (kills_at_accept != rounds) fail($sformatf("tb: %0d kills in the accept cycle, expected %0d",
                                                kills_at_accept, rounds));
endtask

// ---------------------------------------------------------------------------
// Strided, indexed and segment ops
// ---------------------------------------------------------------------------

// Index group starting at architectural register first (no op in flight)
function automatic void set_indices(int first, int ibytes, longint unsigned values[$]);
  vreg_t regs[8];
  int used = (values.size() * ibytes + VLENB - 1) / VLENB;
  for (int r = 0; r < 8; r++) regs[r] = (first + r < 32) ? ref_arch[first+r] : '0;
  foreach (values[i])
    for (int b = 0; b < ibytes; b++)
      regs[(i*ibytes+b)/VLENB][((i*ibytes+b)%VLENB)*8+:8] = values[i][b*8+:8];
  for (int r = 0; r < used; r++) set_arch(first + r, regs[r]);
endfunction

// Index block for random list ops: v24 to v27 hold 64-bit safe offsets below
// limit, v28 to v31 random bytes
function automatic void fill_index_block(int limit);
  longint unsigned values[$];
  for (int i = 0; i < 32; i++) values.push_back(longint'($urandom_range(limit)));
  set_indices(24, 8, values);
  for (int r = 28; r < 32; r++) set_arch(r, random_vreg());
endfunction

function automatic void list_models();
  map_region(REGION_VA, REGION_PAGES + 8);
  quick_models();
endfunction

// Wait a bounded time for a condition on the AXI model, so a test of an op that
// is not performed fails at once instead of at the run's time limit
task automatic wait_reads(int count, int limit, string what);
  int waited = 0;
  while (u_axi.reads_outstanding < count) begin
    @(posedge clk);
    if (++waited > limit)
      fail($sformatf("%s: %0d reads outstanding after %0d cycles, expected %0d", what,
                     u_axi.reads_outstanding, limit, count));
  end
endtask

// Strided ops: positive, negative and zero strides at every EEW, elements split
// at line and page boundaries
task automatic test_strided(bit store);
  int eews[4] = '{8, 16, 32, 64};
  list_models();
  for (int n = 0; n < 64; n++) begin
    int eew = eews[n%4];
    int ebytes = eew / 8;
    int sew = eew;
    int lmul8 = 8;
    int vmax, vl;
    longint unsigned stride;
    longint unsigned base;
    op_t op;
    // Data EMUL at most 8
    for (int attempt = 0; attempt < 20; attempt++) begin
      sew = (n % 8 < 4) ? eew : eews[$urandom_range(3)];
      lmul8 = 8 << $urandom_range(2);
      if (eew * lmul8 / sew <= 64) break;
    end
    vmax = vlmax(sew, lmul8);
    vl = ($urandom_range(2) == 0) ? vmax : $urandom_range(1, vmax);
    case ((n / 4) % 5)
      0: stride = longint'(ebytes * $urandom_range(2, 9) + (n % 2));
      1: stride = longint'(64 * $urandom_range(1, 3) + $urandom_range(1, 7));
      2: stride = -longint'(ebytes * $urandom_range(1, 12) + $urandom_range(1));
      3: stride = 0;
      default: stride = longint'(4096 - $urandom_range(1, 3) * ebytes + 1);
    endcase
    if (vl * 300 > 40000) vl = 40000 / 300;
    if (longint'(stride) > 300 || longint'(stride) < -300) vl = (vl > 12) ? 12 : vl;
    // Near a page boundary, often one byte off element alignment
    base = region_addr(PAGE * (6 + $urandom_range(8)) - $urandom_range(1, 200));
    if (n % 3 == 0) base = base & ~longint'(ebytes - 1);
    if (vmax < vl) vl = vmax;
    op = mk_list(store, 2, eew, sew, lmul8, 0, vl, 0, n % 2 == 0, $urandom_range(1),
                 $urandom_range(1), base, stride, 0, 24);
    op.avd = pick_list_avd(decode(op).rpf, decode(op).group_regs, !op.vm);
    if (n % 16 == 15) begin
      wait_ops_done();
      set_arch(0, random_vreg());
    end
    push(op);
  end
endtask

// Indexed ops, unordered and ordered, with 8- to 64-bit indices that are
// zero-extended, wrap at 64 bits and split elements at line and page boundaries
task automatic test_indexed(bit store);
  int eews[4] = '{8, 16, 32, 64};
  longint unsigned high = REGION_VA + 64'h8000_0000;
  list_models();
  map_region(high, 3);
  for (int round = 0; round < 4; round++) begin
    int ibytes = 1 << round;
    int limit = (round == 0) ? 255 : 5 * PAGE;
    longint unsigned values[$];
    wait_ops_done();
    for (int i = 0; i < 64; i++) begin
      longint unsigned v = longint'($urandom_range(limit));
      case (i % 8)
        1: v = (v | 64'h3F) - longint'($urandom_range(6));  // across a line
        3: if (round > 0) v = longint'(PAGE * (1 + $urandom_range(3)) - $urandom_range(1, 7));
        5: if (round == 0) v = 128 + $urandom_range(127);  // top bit set, zero-extended
        else if (round == 1) v = 64'h8000 + longint'($urandom_range(PAGE));
        else if (round == 2) v = 64'h8000_0000 + longint'($urandom_range(PAGE));
        else v = -longint'(64 * $urandom_range(1, 8));  // wraps below the base
        default: ;
      endcase
      values.push_back(v);
    end
    set_indices(24, ibytes, values);
    set_arch(0, random_vreg());
    for (int n = 0; n < 24; n++) begin
      int sew = eews[n%4];
      int lmul8 = 8;
      int mop = (n % 2) ? 3 : 1;
      longint unsigned base = region_addr(PAGE + 64 * $urandom_range(4) + (n % 3));
      op_t op;
      dec_t d;
      for (int attempt = 0; attempt < 20; attempt++) begin
        lmul8 = 1 << $urandom_range(6);
        op = mk_list(store, mop, ibytes * 8, sew, lmul8, 0, 1, 0, n % 3 != 0, $urandom_range(1),
                     $urandom_range(1), base, 0, 0, 24);
        op.vd = 8;
        op.vs2 = 24;
        d = decode(op);
        if (d.legal && d.idx_regs <= 8 && d.group_regs <= 8) break;
      end
      op.vl = $urandom_range(3) ? vlmax(sew, lmul8) : $urandom_range(1, vlmax(sew, lmul8));
      if (op.vl > 64) op.vl = 64;
      if (round == 0) op.base = region_addr(2 * PAGE - 200 + (n % 3));
      op.avd = pick_list_avd(d.rpf, d.group_regs, !op.vm);
      push(op);
    end
  end
endtask

// Segment ops of 2 to 8 fields in unit-stride, strided and indexed form
task automatic test_segment(bit store);
  int eews[4] = '{8, 16, 32, 64};
  longint unsigned values[$];
  list_models();
  for (int i = 0; i < 64; i++) values.push_back(longint'($urandom_range(3 * PAGE)));
  set_indices(24, 8, values);
  set_arch(0, random_vreg());
  for (int n = 0; n < 96; n++) begin
    int nf = 1 + n % 7;
    int mop = (n / 7) % 4;
    int eew = eews[$urandom_range(3)];
    int sew = eews[$urandom_range(3)];
    int lmul8 = 8;
    op_t op;
    dec_t d;
    for (int attempt = 0; attempt < 40; attempt++) begin
      eew = eews[$urandom_range(3)];
      sew = eews[$urandom_range(3)];
      lmul8 = 1 << $urandom_range(5);
      if (mop[0]) eew = 64;
      op = mk_list(store, mop, eew, sew, lmul8, nf, 1, 0, $urandom_range(1), $urandom_range(1),
                   $urandom_range(1), region_addr(PAGE * 2 + $urandom_range(2 * PAGE)), 0, 0, 24);
      op.vd = 8;
      op.vs2 = 24;
      d = decode(op);
      if (d.legal && d.group_regs <= 8) break;
    end
    op.vl = $urandom_range(2) ? vlmax(sew, lmul8) : $urandom_range(1, vlmax(sew, lmul8));
    if (op.vl > 64) op.vl = 64;
    if ($urandom_range(4) == 0) op.vstart = $urandom_range(op.vl - 1);
    if (mop == 2)
      op.stride = ($urandom_range(3) == 0) ? -longint'($urandom_range(64)) :
          longint'(nf * d.ebytes + $urandom_range(40));
    op.avd = pick_list_avd(d.rpf, d.group_regs, !op.vm);
    push(op);
  end
endtask

// Fault-only-first segment loads: the fault on segment 0 traps, the fault on
// the last segment trims vl
task automatic test_fof_list(bit last);
  int eews[4] = '{8, 16, 32, 64};
  longint unsigned hole = REGION_VA + 8 * PAGE;
  list_models();
  map_page(hole >> 12, 0, 0, 0, 0, 0);
  set_arch(0, random_vreg() | 512'h1);
  for (int n = 0; n < 32; n++) begin
    int eew = eews[n%4];
    int ebytes = eew / 8;
    int nf = 1 + $urandom_range(6);
    int lmul8 = (nf >= 4) ? 8 >> $urandom_range(2) : 8;
    int vl = vlmax(eew, lmul8);
    int field = $urandom_range(nf);
    longint unsigned base;
    op_t op;
    if (vl > 32) vl = 32;
    // Segment vl-1 (or 0) has field `field` onward on the hole
    if (last) base = hole - longint'((vl - 1) * (nf + 1) * ebytes + field * ebytes);
    else base = hole - longint'(field * ebytes);
    if (n >= 16) base = base - 1;
    op = mk_list(0, 0, eew, eew, lmul8, nf, vl, 0, n % 4 != 3, n % 2, $urandom_range(1), base,
                 0, 0, 24);
    op.umop = UMOP_FOF;
    if (!op.vm && last) begin
      // The last segment must be active to fault
      wait_ops_done();
      set_arch(0, random_vreg() | (512'h1 << (vl - 1)) | 512'h1);
    end
    op.avd = pick_list_avd(decode(op).rpf, decode(op).group_regs, !op.vm);
    push(op);
  end
endtask

// A 64-bit gathered element straddles into an unmapped page: the trap binds to
// it, elements below it are loaded and the destination above it is restored
task automatic test_gather_straddle_fault();
  int ieews[4] = '{8, 16, 32, 64};
  longint unsigned page1 = REGION_VA + 10 * PAGE;
  list_models();
  map_page(page1 >> 12, 0, 0, 0, 0, 0);
  for (int n = 0; n < 16; n++) begin
    int ibytes = ieews[n%4] / 8;
    int vl = 8 << $urandom_range(1);
    int k = $urandom_range(vl - 1);
    longint unsigned base = page1 - 64'd128;
    longint unsigned values[$];
    vreg_t mask = random_vreg();
    op_t op;
    wait_ops_done();
    for (int i = 0; i < vl; i++) begin
      longint unsigned v;
      if (i < k) v = longint'($urandom_range(120) & ~7);
      else if (i == k) v = 128 - 4;
      else v = ($urandom_range(1) ? longint'($urandom_range(120)) : longint'(128 + $urandom_range(100)));
      values.push_back(v);
    end
    // Masked rounds put a masked-off element below k on the faulting page
    if (n >= 8 && k > 0) begin
      values[0] = 128 + 8;
      mask[0] = 0;
    end
    mask[k] = 1;
    set_indices(24, ibytes, values);
    set_arch(0, mask);
    op = mk_list(0, (n % 2) ? 3 : 1, ibytes * 8, 64, vl, 0, vl, 0, n < 8, $urandom_range(1),
                 $urandom_range(1), base, 0, 8 * (1 + $urandom_range(1)), 24);
    push(op);
  end
endtask

// Kill in the cycle of a gather's last read beat (and one cycle either side);
// the killed tag comes back at once
task automatic test_kill_last_beat_reuse();
  longint unsigned values[$];
  int missed = 0;
  list_models();
  u_axi.rd_min_latency = 40;
  u_axi.rd_max_latency = 60;
  redispatch_percent   = 100;
  check_kill_latency   = 1;
  // Eight elements in two lines
  for (int i = 0; i < 8; i++) values.push_back(longint'((i % 2) * 64 + (i / 2) * 8));
  set_indices(24, 8, values);
  for (int n = 0; n < 24; n++) begin
    longint unsigned base = region_addr(64 * $urandom_range(REGION_PAGES * PAGE / 64 - 4));
    longint unsigned last_due = 0;
    int killed_tag, reuse_at;
    push(mk_list(0, 1, 64, 64, 8, 0, 8, 0, 1, $urandom_range(1), $urandom_range(1), base, 0, 8, 24));
    wait_reads(2, 500, "gather of two lines");
    for (int i = 0; i < 64; i++) if (u_axi.reads[i].busy && u_axi.reads[i].due > last_due)
      last_due = u_axi.reads[i].due;
    kill_request_at  = last_due + longint'(n % 3) - 1;
    kill_request_seq = rob[0].seq;
    killed_tag = rob[0].tag;
    reuse_at = 0;

    // A gather that commits before its kill is counted; most rounds must meet the beat
    while (kill_request_seq >= 0 && rob_find_seq(kill_request_seq) >= 0) begin
      @(posedge clk);
      if (++reuse_at > 200) fail("tb: the kill of the gather was not sent within 200 cycles");
    end
    if (kill_request_seq >= 0) begin
      kill_request_seq = -1;
      missed++;
      wait_ops_done();
      continue;
    end
    reuse_at = 0;
    while (!(rob.size() != 0 && rob[0].accepted)) begin
      @(posedge clk);
      if (++reuse_at > 20) fail("the killed gather was not dispatched again within 20 cycles");
    end
    if (rob[0].tag != killed_tag)
      fail($sformatf("the gather came back with tag %0d, not the killed tag %0d", rob[0].tag,
                     killed_tag));
    wait_ops_done();
  end
  kill_request_at = 0;
  info($sformatf("longest kill to accept: %0d cycles, %0d of 24 gathers committed before their kill",
                 max_kill_latency, missed));
  if (missed > 8) fail($sformatf("%0d of 24 gathers committed before their kill", missed));
endtask

// nf = 8 segment loads or stores resumed from a nonzero vstart, in every form
task automatic test_seg8_vstart(bit store);
  int eews[4] = '{8, 16, 32, 64};
  longint unsigned values[$];
  list_models();
  for (int i = 0; i < 64; i++) values.push_back(longint'($urandom_range(2 * PAGE)));
  set_indices(24, 8, values);
  set_arch(0, random_vreg());
  for (int n = 0; n < 32; n++) begin
    int eew = eews[n%4];
    int mop = (n / 4) % 4;
    int sew = mop[0] ? eew : eews[$urandom_range(3)];
    int lmul8 = 8;
    int vl;
    op_t op;
    // EMUL 1 or less, so eight fields fit in eight registers
    if (!mop[0] && eew > sew) lmul8 = 8 * sew / eew;
    vl = vlmax(sew, lmul8);
    if (vl > 48) vl = 48;
    op = mk_list(store, mop, mop[0] ? 64 : eew, sew, lmul8, 7, vl, $urandom_range(1, vl - 1),
                 n % 3 != 0, $urandom_range(1), $urandom_range(1),
                 region_addr(PAGE * 3 + $urandom_range(PAGE)), longint'(8 * eew / 8 + n % 5), 8,
                 24);
    push(op);
  end
endtask

// An ordered scatter with duplicate indices, then an unordered gather of the
// same lines: every byte holds the highest element's value
task automatic test_ordered_scatter_dup_gather();
  int eews[2] = '{32, 64};
  list_models();
  for (int n = 0; n < 12; n++) begin
    int sew = eews[n%2];
    longint unsigned base = region_addr(PAGE * (2 + n) + 64 * $urandom_range(8));
    longint unsigned values[$];
    wait_ops_done();
    // Lines A, B and C in turn, with elements landing on one address again
    for (int i = 0; i < 16; i++) begin
      int line = (i * 5) % 3;
      values.push_back(longint'(line * 64 + ((i % 4 == 3) ? 8 : (i % 2) * sew / 8)));
    end
    set_indices(24, 8, values);
    set_arch(8, random_vreg());
    set_arch(9, random_vreg());
    push(mk_list(1, 3, 64, sew, 16, 0, 16, 0, 1, 0, 0, base, 0, 8, 24));
    push(mk_list(0, 1, 64, sew, 16, 0, 16, 0, 1, 0, 0, base, 0, 16, 24));
  end
endtask

// Design review S2: vluxei with vd = vs2 traps at element 3 and is resumed
task automatic test_gather_trap_vd_is_vs2();
  longint unsigned hole = REGION_VA + 12 * PAGE;
  list_models();
  for (int round = 0; round < 4; round++) begin
    int sew = (round < 2) ? 64 : 32;
    int ibytes = sew / 8;
    int vl = 8;
    longint unsigned base = REGION_VA + 10 * PAGE + 64'd256;
    longint unsigned values[$];
    vreg_t first;
    op_t op;
    map_page(hole >> 12, 0, 0, 0, 0, 0);
    drain();
    for (int i = 0; i < vl; i++) values.push_back(longint'(8 * $urandom_range(900)));
    values[3] = hole - base + 64'd16;
    set_indices(8, ibytes, values);
    first = ref_arch[8];
    op = mk_list(0, 1 + 2 * (round % 2), sew, sew, 8, 0, vl, 0, 1, round % 2, 0, base, 0, 8, 8);
    push(op);
    wait_ops_done();
    if (traps != round + 1) fail($sformatf("round %0d: the gather did not trap", round));
    for (int i = 3; i < vl; i++)
      if (ref_arch[8][i*sew+:64] != first[i*sew+:64] && sew == 64)
        fail($sformatf("round %0d: index %0d was not restored", round, i));

    // The handler maps the page and the gather resumes at element 3
    map_region(hole, 1);
    drain();
    op.vstart = 3;
    push(op);
    wait_ops_done();
    for (int i = 0; i < vl; i++) begin
      longint unsigned pa;
      longint unsigned want = 0;
      void'(translate(base + values[i], 0, pa));
      for (int b = 0; b < ibytes; b++) want[b*8+:8] = ref_rd(pa + longint'(b));
      if (ref_arch[8][i*sew+:32] != want[31:0])
        fail($sformatf("round %0d: element %0d = %h after the resume, expected %h", round, i,
                       ref_arch[8][i*sew+:32], want[31:0]));
    end
  end
endtask

// S2 with the elements above the trap on the line of elements below it. That
// line is read and written before the trap is known, so the destination above
// the trap holds loaded data until the restore puts the old group back.
// Elements 0 to 7 but the trap (and sometimes the one after it) sit on line X;
// the trap faults in translation or on a read-error line E of its own.
task automatic test_gather_trap_vd_is_vs2_shared_line();
  longint unsigned hole = REGION_VA + 12 * PAGE;
  longint unsigned base = REGION_VA + 10 * PAGE + 64'd256;
  int loaded_above = 0;
  list_models();
  redispatch_percent = 0;
  for (int round = 0; round < 18; round++) begin
    int kind = round % 3;
    int sew = ((round / 3) % 2) ? 32 : 64;
    int ebytes = sew / 8;
    int lmul8 = ((round / 6) == 1) ? 16 : 8;
    bit masked = round >= 12;
    int vmax = vlmax(sew, lmul8);
    int vl = (vmax > 8 && round % 4 == 3) ? vmax - $urandom_range(1, 4) : vmax;
    int trap = 1 + $urandom_range(4);
    int regs = lmul8 / 8;
    bit pair = $urandom_range(1);
    int seq, vd, loaded = 0;
    longint unsigned cpl_at = 0;
    longint unsigned values[$];
    vreg_t old[8];
    vreg_t mask = random_vreg();
    op_t op;
    entry_t e;

    wait_ops_done();
    map_page(hole >> 12, 0, 0, 0, 0, 0);
    drain();
    rd_err.delete();

    for (int i = 0; i < vl; i++)
      values.push_back((i < 8) ? longint'(i * ebytes) : longint'(ebytes * $urandom_range(7000 / ebytes)));
    if (kind == 0) values[trap] = hole - base + longint'(ebytes * $urandom_range(60));
    else values[trap] = 64'd128 + longint'(ebytes * $urandom_range(64 / ebytes - 2));
    if (pair) values[trap+1] = values[trap] + longint'(ebytes);
    set_indices(8, ebytes, values);
    // Element 0 keeps line X ahead of the trap in the coalescer
    if (masked) begin
      mask[0] = 1;
      mask[trap] = 1;
      mask[7] = 1;
      set_arch(0, mask);
    end
    for (int r = 0; r < 8; r++) old[r] = (r < regs) ? ref_arch[8+r] : '0;
    if (kind != 0) begin
      longint unsigned pa;
      void'(translate(base + values[trap], 0, pa));
      rd_err[pa>>6] = 2'd2;
    end
    op = mk_list(0, (kind == 2) ? 3 : 1, sew, sew, lmul8, 0, vl, 0, !masked, $urandom_range(1),
                 $urandom_range(1), base, 0, 8, 8);

    probe_start();
    seq = seq_next;
    push(op);
    pm_wait_accepted(seq, 300, $sformatf("round %0d: gather", round));
    vd = rob[rob_find_seq(seq)].op.vd;
    while (!(rob.size() != 0 && rob[0].completed)) @(posedge clk);
    e = rob[0];
    cpl_at = probe_cycle;
    wait_ops_done();
    probe_stop();
    if (!e.expected.trap || e.expected.vstart != trap)
      fail($sformatf("tb: round %0d: the model expects %s, not a trap at %0d", round,
                     cpl_str(e.expected), trap));

    // Every byte at and above the trap element holds the old group
    for (int r = 0; r < regs; r++)
      for (int k = 0; k < 64; k++)
        if ((r * 64 + k) / ebytes >= trap && ref_arch[8+r][k*8+:8] != old[r][k*8+:8])
          fail($sformatf("round %0d: v%0d byte %0d (element %0d, trap at %0d) = %02h after the trap, old value %02h",
                         round, 8 + r, k, (r * 64 + k) / ebytes, trap, ref_arch[8+r][k*8+:8],
                         old[r][k*8+:8]));

    // Active elements above the trap on line X were first written with memory data
    for (int i = trap + 1; i < 8; i++) begin
      longint unsigned pa;
      bit seen = 0;
      if ((pair && i == trap + 1) || !(op.vm || mask[i])) continue;
      void'(translate(base + values[i], 0, pa));
      foreach (probe_vrfw[n]) begin
        bit match = probe_vrfw[n].reg_num == vd + (i * ebytes) / 64 && probe_vrfw[n].at < cpl_at;
        for (int b = 0; b < ebytes; b++) begin
          int k = (i * ebytes + b) % 64;
          if (!probe_vrfw[n].be[k] || probe_vrfw[n].data[k*8+:8] != ref_rd(pa + longint'(b))) match = 0;
        end
        if (match) seen = 1;
      end
      if (seen) loaded++;
    end
    loaded_above += loaded;

    // The handler clears the fault and the gather resumes at the trap element
    if (kind == 0) map_region(hole, 1);
    else rd_err.delete();
    drain();
    op.vstart = trap;
    push(op);
    wait_ops_done();
    for (int i = trap; i < vl; i++) begin
      longint unsigned pa;
      if (!(op.vm || mask[i])) continue;
      void'(translate(base + values[i], 0, pa));
      for (int b = 0; b < ebytes; b++) begin
        int pos = i * ebytes + b;
        if (ref_arch[8+pos/64][(pos%64)*8+:8] != ref_rd(pa + longint'(b)))
          fail($sformatf("round %0d: element %0d byte %0d = %02h after the resume, expected %02h",
                         round, i, b, ref_arch[8+pos/64][(pos%64)*8+:8], ref_rd(pa + longint'(b))));
      end
    end
    info($sformatf("round %0d: %s trap at %0d (%s), %0d elements above it loaded before the restore",
                   round, op_str(op), trap, (kind == 0) ? "page fault" : "read error", loaded));
  end
  if (loaded_above == 0)
    fail("tb: no element above a trap was loaded before the restore, so no restore was seen");
endtask

// Design review R1: the contract checker must fire on a bad dispatch sequence.
// A run that reaches its end has failed; the runner expects the checker's error.
task automatic test_contract_violation(bit write_after_read);
  int free_block = -1;
  list_models();
  for (int b = NUM_BLOCKS - 1; b >= 0; b--)
    if (block_refs[b] == 0) free_block = b;
  if (write_after_read) begin
    // A load overwrites a group an older store has not captured yet
    op_t st = mk_op(1, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 0, 0, region_addr(PAGE), 0);
    op_t ld = mk_op(0, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 0, 0, region_addr(3 * PAGE), 0);
    st.raw = 1;
    st.vd = free_block * 8;
    ld.raw = 1;
    ld.vd = free_block * 8;
    u_axi.aw_ready_percent = 0;
    break_contract = 1;
    push(st);
    push(ld);
  end else begin
    // A gather uses a group as its index before the load of it has written it
    op_t ld = mk_op(0, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 0, 0, region_addr(PAGE), 0);
    op_t gather = mk_list(0, 1, 64, 64, 8, 0, 8, 0, 1, 0, 0, region_addr(PAGE), 0, 0, 0);
    ld.raw = 1;
    ld.vd = free_block * 8;
    gather.raw = 1;
    gather.vd = ((free_block + 1) % NUM_BLOCKS) * 8;
    gather.vs2 = free_block * 8;
    u_axi.rd_min_latency = 200;
    u_axi.rd_max_latency = 200;
    break_contract = 1;
    push(ld);
    push(gather);
  end
  repeat (400) @(posedge clk);
  fail("the register-contract checker did not fire on the bad dispatch sequence");
endtask

// Design review R2: gathers and masked or indexed stores meet on VRF port A
task automatic test_porta_contention();
  longint unsigned values[$];
  list_models();
  for (int i = 0; i < 64; i++) values.push_back(longint'($urandom_range(4 * PAGE)));
  set_indices(24, 8, values);
  set_arch(0, random_vreg());
  for (int n = 0; n < 60; n++) begin
    longint unsigned base = region_addr(PAGE * (2 + $urandom_range(8)) + $urandom_range(64) * 8);
    int lmul8 = 8 << $urandom_range(3);
    case (n % 3)
      0: push(mk_list(0, 1, 64, 64, lmul8, 0, vlmax(64, lmul8), 0, $urandom_range(1), 1, 1, base, 0,
                      8, 24));
      1: push(mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 0, 0, 0, base + 64'h4000, 16));
      default:
      push(mk_list(1, 1 + 2 * $urandom_range(1), 64, 64, 8, 0, 8, 0, $urandom_range(1), 0, 0,
                   base + 64'h8000, 0, 16, 24));
    endcase
  end
endtask

// Design review S4, read side: an ordered gather whose first beat is held; no
// later line's AR may come before it
task automatic test_ordered_gather_no_overtake();
  list_models();
  for (int round = 0; round < 8; round++) begin
    longint unsigned base = region_addr(PAGE * (2 + round));
    longint unsigned values[$];
    longint unsigned lines[$];
    wait_ops_done();
    for (int i = 0; i < 4; i++) begin
      longint unsigned pa;
      values.push_back(longint'(((i * 3) % 4) * 128 + 8 * $urandom_range(7)));
      void'(translate(base + values[i], 0, pa));
      lines.push_back(pa >> 6);
    end
    set_indices(24, 8, values);
    rd_hold.delete();
    rd_hold[lines[0]] = 150;
    u_axi.ar_log.delete();
    u_axi.r_log.delete();
    u_axi.log_events = 1;
    push(mk_list(0, 3, 64, 64, 8, 0, 4, 0, 1, 0, 0, base, 0, 8, 24));
    drain();
    u_axi.log_events = 0;
    if (u_axi.ar_log.size() != 4 || u_axi.r_log.size() != 4)
      fail($sformatf("round %0d: %0d ARs and %0d R beats, expected 4 each", round,
                     u_axi.ar_log.size(), u_axi.r_log.size()));
    for (int k = 0; k < 4; k++) begin
      if (u_axi.ar_log[k].line != lines[k])
        fail($sformatf("round %0d: AR %0d is line %h, expected %h (element order)", round, k,
                       u_axi.ar_log[k].line << 6, lines[k] << 6));
      if (k > 0 && u_axi.ar_log[k].at <= u_axi.r_log[k-1].at)
        fail($sformatf("round %0d: AR of line %0d at cycle %0d, not after the R of line %0d at %0d",
                       round, k, u_axi.ar_log[k].at, k - 1, u_axi.r_log[k-1].at));
    end
    info($sformatf("round %0d: first R at cycle %0d, second AR at cycle %0d", round,
                   u_axi.r_log[0].at, u_axi.ar_log[1].at));
  end
  rd_hold.delete();
endtask

// Design review S4, write side: an ordered scatter whose first B is held; the
// second AW waits for it
task automatic test_ordered_scatter_b_wait();
  list_models();
  for (int round = 0; round < 8; round++) begin
    longint unsigned base = region_addr(PAGE * (2 + round));
    longint unsigned values[$];
    longint unsigned lines[$];
    wait_ops_done();
    for (int i = 0; i < 4; i++) begin
      longint unsigned pa;
      values.push_back(longint'(((i * 3) % 4) * 128 + 8 * $urandom_range(7)));
      void'(translate(base + values[i], 1, pa));
      lines.push_back(pa >> 6);
    end
    set_indices(24, 8, values);
    wr_hold.delete();
    wr_hold[lines[0]] = 100;
    u_axi.aw_log.delete();
    u_axi.b_log.delete();
    u_axi.log_events = 1;
    push(mk_list(1, 3, 64, 64, 8, 0, 4, 0, 1, 0, 0, base, 0, 8, 24));
    drain();
    u_axi.log_events = 0;
    if (u_axi.aw_log.size() != 4 || u_axi.b_log.size() != 4)
      fail($sformatf("round %0d: %0d AWs and %0d Bs, expected 4 each", round, u_axi.aw_log.size(),
                     u_axi.b_log.size()));
    for (int k = 0; k < 4; k++) begin
      if (u_axi.aw_log[k].line != lines[k])
        fail($sformatf("round %0d: AW %0d is line %h, expected %h (element order)", round, k,
                       u_axi.aw_log[k].line << 6, lines[k] << 6));
      if (k > 0 && u_axi.aw_log[k].at <= u_axi.b_log[k-1].at)
        fail($sformatf("round %0d: AW of line %0d at cycle %0d, not after the B of line %0d at %0d",
                       round, k, u_axi.aw_log[k].at, k - 1, u_axi.b_log[k-1].at));
    end
  end
  wr_hold.delete();
endtask

// Design review R4, scatter form: a scatter trapped at element 0 and an
// all-masked scatter send nothing, then a gather of the same bytes
task automatic test_scatter_nothing();
  longint unsigned hole = REGION_VA + 9 * PAGE;
  longint unsigned values[$];
  list_models();
  map_page(hole >> 12, 0, 0, 0, 0, 0);
  for (int i = 0; i < 16; i++) values.push_back(longint'(8 * $urandom_range(500)));
  for (int n = 0; n < 16; n++) begin
    longint unsigned base = region_addr(PAGE * (1 + $urandom_range(6)));
    wait_ops_done();
    values[0] = (n % 2 == 0) ? hole - base + 64'd8 : 64'd0;
    set_indices(24, 8, values);
    if (n % 2) set_arch(0, '0);
    push(mk_list(1, 1 + 2 * (n % 4 / 2), 64, 64, 16, 0, 16, 0, n % 2 == 0, 0, 0, base, 0, 8, 24));
    push(mk_list(0, 1, 64, 64, 16, 0, 16, 0, 1, 0, 0, base, 0, 16, 24));
    push(mk_list(1, 2, 64, 64, 16, 0, 16, 0, 1, 0, 0, base, 64'd24, 8, 24));
  end
endtask

// Design review R8, scatter form: a gather fills the page cache for a read-only
// page, and a scatter to it must fault
task automatic test_ro_scatter();
  longint unsigned ro = REGION_VA + 6 * PAGE;
  longint unsigned values[$];
  list_models();
  map_page(ro >> 12, region_ppn(ro >> 12), 1, 0);
  redispatch_percent = 100;
  for (int i = 0; i < 8; i++) values.push_back(longint'(8 * $urandom_range(400)));
  set_indices(24, 8, values);
  for (int n = 0; n < 16; n++) begin
    push(mk_list(0, 1, 64, 64, 8, 0, 8, 0, 1, 0, 0, ro, 0, 8, 24));
    push(mk_list(1, 1 + 2 * (n % 2), 64, 64, 8, 0, 8, 0, 1, 0, 0, ro, 0, 8, 24));
    push(mk_list(1, 2, 32, 32, 8, 0, 8, 0, 1, 0, 0, ro - PAGE, 64'd40, 16, 24));
  end
  drain();
  if (traps != 16) fail($sformatf("expected 16 store page faults, saw %0d traps", traps));
endtask

// Design review S3, strided form: a checked strided store keeps the pages of
// its check when they are remapped without a fence before its commit
task automatic test_strided_store_remap();
  list_models();
  for (int round = 0; round < 6; round++) begin
    longint unsigned page = REGION_VA + longint'((2 + round * 3) * PAGE);
    longint unsigned base = page + PAGE - 64'd200;
    longint unsigned vpns[$];
    longint unsigned new_ppns[$];
    op_t st = mk_list(1, 2, 64, 64, 8, 0, 8, 0, 1, 0, 0, base, longint'(40 + round * 8), 8, 24);
    wait_ops_done();
    commit_hold = 1;
    push(st);
    while (!(rob.size() != 0 && rob[0].completed)) @(posedge clk);
    if (rob[0].got.trap) fail("tb: the store to remap trapped");
    vpns.push_back(base >> 12);
    vpns.push_back((base >> 12) + 1);
    tlb_log.delete();
    log_tlb = 1;
    foreach (vpns[j]) begin
      new_ppns.push_back(REGION_PPN + 64'h3000 + longint'(round * 2 + j));
      map_page(vpns[j], new_ppns[j]);
    end
    commit_hold = 0;
    drain();
    log_tlb = 0;
    foreach (tlb_log[n])
      foreach (vpns[j])
        if (tlb_log[n].vpn == vpns[j])
          fail($sformatf("TLB request for page %h of a checked strided store", vpns[j]));
    foreach (new_ppns[j])
      for (int l = 0; l < 64; l++)
        if (axi_mem.exists((new_ppns[j] << 6) + longint'(l)))
          fail($sformatf("write to line %h of the new frame",
                         ((new_ppns[j] << 6) + longint'(l)) << 6));
    map_region(page, 2);
    drain();
  end
endtask

// S3 with the page cache emptied between the check and the perform pass of a
// strided store across two pages. Two strided loads wait in the op table
// behind an older store whose B is held, so they run only after the check
// and translate sixteen other pages. A perform pass that translated again
// would then have to ask the TLB, and it would get the new frames.
task automatic test_strided_store_remap_evicted();
  int eews[4] = '{8, 16, 32, 64};
  int hold = 1200;
  list_models();
  redispatch_percent = 0;
  for (int round = 0; round < 8; round++) begin
    int eew = eews[round%4];
    int ebytes = eew / 8;
    int vl = vlmax(eew, 8);
    longint unsigned stride = longint'(ebytes * (3 + $urandom_range(5)) + (round / 4));
    longint unsigned span = longint'(vl - 1) * stride + longint'(ebytes);
    longint unsigned page = REGION_VA + longint'((2 + (round % 4) * 3) * PAGE);
    longint unsigned base = page + longint'(PAGE) - span / 2;
    longint unsigned older_va = REGION_VA + 14 * PAGE + 64'd64 * longint'(round);
    longint unsigned vpns[2] = '{page >> 12, (page >> 12) + 1};
    longint unsigned new_ppns[2];
    longint unsigned pa, hold_line, done_at;
    bit fill_pages[longint unsigned];
    int spins, store_seq, aw_after;
    bit aw_seen;
    op_t older, fill_a, fill_b, st;

    wait_ops_done();
    drain();
    wr_hold.delete();
    set_arch(8, random_vreg());
    if (round >= 4) begin
      vreg_t mask = random_vreg();
      mask[0] = 1;
      mask[vl-1] = 1;
      set_arch(0, mask);
    end
    older = mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, older_va, 20);
    fill_a = mk_list(0, 2, 64, 64, 8, 0, 8, 0, 1, 0, 0, REGION_VA + 16 * PAGE + 64'd64 * longint'(round),
                     longint'(PAGE + 64), 16, 24);
    fill_b = mk_list(0, 2, 64, 64, 8, 0, 8, 0, 1, 0, 0, REGION_VA + 24 * PAGE + 64'd128,
                     longint'(PAGE + 128), 24, 24);
    st = mk_list(1, 2, eew, eew, 8, 0, vl, 0, round < 4, 0, 0, base, stride, 8, 24);
    void'(translate(older_va, 1, pa));
    hold_line = pa >> 6;
    wr_hold[hold_line] = hold;

    // The older store performs and its B is held
    u_axi.aw_log.delete();
    u_axi.b_log.delete();
    u_axi.log_events = 1;
    push(older);
    spins = 0;
    do begin
      @(posedge clk);
      aw_seen = 0;
      foreach (u_axi.aw_log[n]) if (u_axi.aw_log[n].line == hold_line) aw_seen = 1;
    end while (!aw_seen && ++spins < 2000);
    if (!aw_seen) fail($sformatf("tb: round %0d: no AW of the older store", round));

    // The loads wait behind it while the strided store is checked
    commit_hold = 1;
    store_seq = seq_next + 2;
    push(fill_a);
    push(fill_b);
    push(st);
    spins = 0;
    while (!(rob_find_seq(store_seq) >= 0 && rob[rob_find_seq(store_seq)].completed) && spins < 1000) begin
      @(posedge clk);
      spins++;
    end
    if (spins >= 1000)
      fail($sformatf("round %0d: the strided store did not complete while loads waited behind an older store",
                     round));
    if (rob[rob_find_seq(store_seq)].got.trap) fail("tb: the store to remap trapped");
    foreach (u_axi.b_log[n])
      if (u_axi.b_log[n].line == hold_line)
        fail($sformatf("tb: round %0d: the older store's B came before the strided store completed", round));
    done_at = now;
    tlb_log.delete();
    log_tlb = 1;

    // Remap without a fence; the loads then fill the page cache with other pages
    foreach (vpns[j]) begin
      new_ppns[j] = REGION_PPN + 64'h3000 + longint'(round * 2 + j);
      map_page(vpns[j], new_ppns[j]);
    end
    spins = 0;
    while (spins < hold + 3000) begin
      int a = rob_find_seq(store_seq - 2);
      int b = rob_find_seq(store_seq - 1);
      if (a >= 0 && b >= 0 && rob[a].completed && rob[b].completed) break;
      @(posedge clk);
      spins++;
    end
    if (spins >= hold + 3000) fail($sformatf("round %0d: the loads behind the older store did not complete",
                                             round));
    foreach (tlb_log[n])
      if (tlb_log[n].vpn >= (REGION_VA >> 12) + 16 && tlb_log[n].vpn < (REGION_VA >> 12) + 32)
        fill_pages[tlb_log[n].vpn] = 1;
    if (fill_pages.num() < 16)
      fail($sformatf("tb: round %0d: the loads translated %0d pages after the store's check, expected 16",
                     round, fill_pages.num()));
    aw_after = u_axi.aw_log.size();
    commit_hold = 0;
    drain();
    log_tlb = 0;
    u_axi.log_events = 0;

    foreach (tlb_log[n])
      foreach (vpns[j])
        if (tlb_log[n].vpn == vpns[j])
          fail($sformatf("round %0d: TLB request for page %h of a checked strided store at cycle %0d (completed at %0d)",
                         round, vpns[j], tlb_log[n].at, done_at));
    if (u_axi.aw_log.size() == aw_after) fail($sformatf("round %0d: the committed store sent no write", round));
    foreach (new_ppns[j])
      for (int l = 0; l < 64; l++)
        if (axi_mem.exists((new_ppns[j] << 6) + longint'(l)))
          fail($sformatf("round %0d: write to line %h of the new frame", round,
                         ((new_ppns[j] << 6) + longint'(l)) << 6));
    info($sformatf("round %0d: %s completed at cycle %0d, %0d pages translated before its commit, %0d writes",
                   round, op_str(st), done_at, fill_pages.num(), u_axi.aw_log.size() - aw_after));
    map_region(page, 2);
  end
  wr_hold.delete();
endtask

// Random mixes of list ops with every built kind, kills, faults, read errors,
// backpressure, held responses and TLB misses
task automatic test_random_list(int ops, bit stores);
  longint unsigned alias_va = REGION_VA + longint'(REGION_PAGES * PAGE);
  map_region(REGION_VA, REGION_PAGES);
  stress_models();
  map_page(alias_va >> 12, region_ppn((REGION_VA >> 12) + 3));
  map_page((alias_va >> 12) + 1, region_ppn((REGION_VA >> 12) + 10));
  map_page((REGION_VA >> 12) + 7, 0, 0, 0, 0, 0);
  map_page((REGION_VA >> 12) + 13, region_ppn((REGION_VA >> 12) + 13), 1, 1, 1);
  map_page((REGION_VA >> 12) + 17, region_ppn((REGION_VA >> 12) + 17), 1, 0);
  for (int n = 0; n < 8; n++) begin
    longint unsigned pa;
    void'(translate(region_addr($urandom_range(REGION_PAGES * PAGE - 1)), 0, pa));
    if (pa != 0) rd_err[pa>>6] = 2'($urandom_range(2, 3));
  end
  u_axi.hold_percent = 2;
  kill_per_mille = 10;
  fill_index_block(20 * PAGE);
  set_arch(0, random_vreg());
  for (int n = 0; n < ops; n++) begin
    op_t op;
    if ($urandom_range(3) == 0) begin
      op = random_op(REGION_VA, (REGION_PAGES + 2) * PAGE, 0);
      if (!stores) op.store = 0;
      if (op.umop == UMOP_FOF) op.store = 0;
      op.avd = op.avd % 24;
      if (op.avd % 8 + decode(op).group_regs > 8) op.avd = op.avd & ~7;
      if (!op.vm && !op.store && op.avd == 0) op.avd = 8;
    end else op = random_list_op(REGION_VA, (REGION_PAGES + 2) * PAGE, stores);
    push(op);
  end
endtask

// Gather figures under the memory of the targets, with raw registers so that
// many short ops can be in flight. Elements per cycle count the body elements
// from the first AR to the last R.
task automatic test_perf_gather(int kind, int lmul8, bit masked, int tlb_latency);
  int blocks[$];
  int index_base, mask_reg, ops, dest_regs, next_dest = 0, elements = 0;
  int pages = (kind == 0) ? 272 : 16;
  real target = (kind == 0) ? 0.85 : 2.5;
  real figure;
  string name;
  map_region(REGION_VA, pages);
  u_axi.rd_min_latency = 60;
  u_axi.rd_max_latency = 60;
  u_axi.wr_min_latency = 20;
  u_axi.wr_max_latency = 20;
  u_tlb.min_latency = tlb_latency;
  u_tlb.max_latency = tlb_latency;
  disp_gap_percent = 0;
  commit_max_delay = 0;

  // Physical blocks outside the architectural state: index, mask, destinations
  for (int b = 0; b < NUM_BLOCKS; b++) if (block_refs[b] == 0) blocks.push_back(b);
  index_base = blocks[0] * 8;
  mask_reg = blocks[1] * 8;
  dest_regs = (blocks.size() - 2) * 8;
  for (int r = 0; r < 8; r++) begin
    vreg_t v;
    for (int i = 0; i < 8; i++) begin
      longint unsigned offset;
      // Random: 8-byte elements anywhere in 1 MiB. 8 in 2: lines L and L + 1
      // alternate within every group of eight elements.
      if (kind == 0) offset = longint'($urandom_range(1024 * 1024 / 8 - 1)) * 8;
      else offset = longint'(r * 128 + (i % 2) * 64 + (i / 2) * 8);
      v[i*64+:64] = offset;
    end
    vrf[index_base+r] = v;
  end
  vrf[mask_reg] = '1;
  for (int i = 0; i < 512; i++) if ($urandom_range(3) == 0) vrf[mask_reg][i] = 0;

  ops = (kind == 0) ? 40 : ((lmul8 == 8) ? 400 : 50);
  u_axi.perf_clear();
  for (int n = 0; n < ops; n++) begin
    int group = (lmul8 == 64) ? 8 : 1;
    longint unsigned base = REGION_VA + ((kind == 0) ? longint'(8 * $urandom_range(2000)) :
                                         longint'((n % 24) * 1024));
    op_t op = mk_list(0, 1, 64, 64, lmul8, 0, vlmax(64, lmul8), 0, !masked, 1, 1, base, 0, 0, 0);
    op.raw = 1;
    op.vs2 = index_base;
    op.vmask = mask_reg;
    op.vd = blocks[2+next_dest/8] * 8 + next_dest % 8;
    next_dest = (next_dest + group) % dest_regs;
    elements += op.vl;
    push(op);
  end
  drain();
  figure = real'(elements) / real'(u_axi.last_r - u_axi.first_ar + 1);
  if (kind == 0) name = (tlb_latency == 2) ? "gather_random" : "gather_random_tlb4";
  else name = $sformatf("gather_8in2_lmul%0d%s", lmul8 / 8, masked ? "_masked" : "");
  if (kind == 0 && tlb_latency != 2) begin
    $display("PERF %s %0.3f elements/cycle (reported beside gather_random)", name, figure);
  end else begin
    $display("PERF %s %0.3f target %0.2f", name, figure, target);
    if (figure < target)
      fail($sformatf("%s: %0.3f elements per cycle, target %0.2f", name, figure, target));
  end
endtask

// Kill with 64 reads outstanding: cycles from s_kill_valid to the next accepted
// op, from unit-stride loads or from one gather of 64 lines
task automatic test_perf_kill(bit gather);
  longint unsigned values[$];
  int latency;
  string name = gather ? "kill_to_accept_gather" : "kill_to_accept";
  list_models();
  u_axi.rd_min_latency = 300;
  u_axi.rd_max_latency = 300;
  u_tlb.min_latency = 2;
  u_tlb.max_latency = 2;
  redispatch_percent = 100;
  for (int i = 0; i < 64; i++) values.push_back(longint'(i * 192 + 8 * $urandom_range(7)));
  set_indices(24, 8, values);
  for (int round = 0; round < 4; round++) begin
    max_kill_latency = 0;
    if (gather)
      push(mk_list(0, 1, 64, 64, 64, 0, 64, 0, 1, 1, 1, region_addr(PAGE * round), 0, 8, 24));
    else
      for (int n = 0; n < 8; n++)
        push(mk_op(0, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 1, 1, region_addr(n * 512 + round * 64),
                   8 * (n % 3)));
    wait_reads(64, 2000, "kill figure");
    kill_request_seq = rob[0].seq;
    while (kill_request_seq >= 0) @(posedge clk);
    latency = 0;
    while (max_kill_latency == 0) begin
      @(posedge clk);
      if (++latency > 50) fail("no op accepted within 50 cycles of the kill");
    end
    $display("PERF %s %0d cycles target 6", name, max_kill_latency);
    if (max_kill_latency > 6)
      fail($sformatf("op accepted %0d cycles after the kill, target 6", max_kill_latency));
    wait_ops_done();
  end
endtask

// Writes in flight, counted from the AW and B handshakes
localparam int WRITES_MAX = 32;
bit wif_on = 0;
int wif_count = 0;
int wif_peak = 0;
int wif_full_cycles = 0;
bit [63:0] wif_ids = '0;

// An AW whose edge starts with 32 writes out is one too many, even with a B at
// the same edge, because the block drives AW from a flop and cannot know of that B
always @(posedge clk) begin
  if (wif_on && rst_n) begin
    automatic bit aw = m_axi_awvalid && m_axi_awready;
    automatic bit b = m_axi_bvalid && m_axi_bready;
    if (wif_count == WRITES_MAX) wif_full_cycles++;
    if (aw && wif_count >= WRITES_MAX)
      fail($sformatf("AW id %0d at cycle %0d with %0d writes already in flight", m_axi_awid, now,
                     wif_count));
    if (aw && m_axi_awid >= WRITES_MAX)
      fail($sformatf("AW id %0d at cycle %0d is not a write-tracker entry", m_axi_awid, now));
    if (aw && wif_ids[m_axi_awid])
      fail($sformatf("AW id %0d at cycle %0d is still in flight", m_axi_awid, now));
    if (b && !wif_ids[m_axi_bid])
      fail($sformatf("B id %0d at cycle %0d has no write in flight", m_axi_bid, now));
    if (b) begin
      wif_ids[m_axi_bid] = 0;
      wif_count--;
    end
    if (aw) begin
      wif_ids[m_axi_awid] = 1;
      wif_count++;
    end
    if (wif_count > wif_peak) wif_peak = wif_count;
  end
end

// LMUL-8 vse64 ops on their own lines, committed at once, under a 300-cycle
// write response with AW and W always ready: the write tracker must fill
task automatic test_writes_in_flight();
  int ops = 16 + $urandom_range(8);
  map_region(REGION_VA, 16);
  u_axi.wr_min_latency = 300;
  u_axi.wr_max_latency = 300;
  u_axi.aw_ready_percent = 100;
  u_axi.w_ready_percent = 100;
  u_tlb.min_latency = 2;
  u_tlb.max_latency = 2;
  disp_gap_percent = 0;
  commit_max_delay = 0;
  u_axi.perf_clear();
  wif_on = 1;
  for (int n = 0; n < ops; n++)
    push(mk_op(1, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 1, 1, region_addr(n * 512), 8 * (1 + n % 3)));
  drain();
  wif_on = 0;
  if (wif_count != 0) fail($sformatf("%0d writes without their B after the drain", wif_count));

  $display("PERF writes_in_flight_peak %0d target %0d", wif_peak, WRITES_MAX);
  info($sformatf("%0d ops, %0d writes, %0d cycles with %0d writes in flight", ops, u_axi.aw_count,
                 wif_full_cycles, WRITES_MAX));
  if (wif_peak < WRITES_MAX)
    fail($sformatf("at most %0d writes in flight under a 300-cycle B latency, expected %0d",
                   wif_peak, WRITES_MAX));
endtask

// Reference model of list ops against expected values derived from the
// specification; no op reaches the LSU
task automatic test_ref_model_list();
  op_t op;
  dec_t d;
  cpl_t c;
  vreg_t mask = '1;
  vreg_t idx[8];
  vreg_t data[8];
  vreg_t old[8], act[8], newv[8];
  longint unsigned base = REGION_VA + 64'h2000;
  longint unsigned pa;
  string err;
  map_region(REGION_VA, REGION_PAGES);
  for (int r = 0; r < 8; r++) idx[r] = '0;

  // Decode: EMUL, index EMUL and fields
  op = mk_list(0, 1, 64, 8, 8, 0, 8, 0, 1, 0, 0, base, 0, 0, 0);
  d = decode(op);
  if (!d.legal || d.idx_regs != 8 || d.group_regs != 1) fail("model: vluxei64 at SEW 8 LMUL 1");
  op = mk_list(0, 1, 64, 8, 16, 0, 8, 0, 1, 0, 0, base, 0, 0, 0);
  if (decode(op).legal) fail("model: vluxei64 at SEW 8 LMUL 2 has index EMUL 16");
  op = mk_list(0, 2, 64, 8, 1, 7, 8, 0, 1, 0, 0, base, 0, 0, 0);
  d = decode(op);
  if (!d.legal || d.group_regs != 8 || d.rpf != 1) fail("model: vlsseg8e64 at SEW 8 LMUL 1/8");
  op = mk_list(0, 0, 16, 16, 16, 4, 8, 0, 1, 0, 0, base, 0, 0, 0);
  if (decode(op).legal) fail("model: vlseg5e16 at EMUL 2 needs 10 registers");
  op = mk_list(0, 3, 8, 32, 32, 1, 8, 0, 1, 0, 0, base, 0, 8, 0);
  op.vd = 8;
  op.vs2 = 1;
  d = decode(op);
  if (!d.legal || d.group_regs != 8 || d.idx_regs != 1) fail("model: vloxseg2ei8 at SEW 32 LMUL 4");

  // Addresses: negative stride, zero-extended and wrapping indices, segment order
  op = mk_list(0, 2, 16, 16, 8, 2, 8, 0, 1, 0, 0, base, -64'd10, 0, 0);
  d = decode(op);
  if (elem_va(op, d, idx, 2, 1) != base - 64'd20 + 64'd2) fail("model: strided segment address");
  op = mk_list(0, 0, 32, 32, 8, 3, 8, 0, 1, 0, 0, base, 0, 0, 0);
  d = decode(op);
  if (elem_va(op, d, idx, 5, 3) != base + 64'd4 * (5 * 4 + 3)) fail("model: unit-stride segment");
  op = mk_list(0, 1, 8, 64, 8, 0, 8, 0, 1, 0, 0, base, 0, 0, 0);
  d = decode(op);
  idx[0][7:0] = 8'hF0;
  if (elem_va(op, d, idx, 0, 0) != base + 64'd240) fail("model: 8-bit index is zero-extended");
  op = mk_list(0, 1, 64, 64, 8, 1, 8, 0, 1, 0, 0, base, 0, 0, 0);
  d = decode(op);
  idx[0][127:64] = -64'd64;
  if (elem_va(op, d, idx, 1, 1) != base - 64'd64 + 64'd8) fail("model: 64-bit index wraps");
  idx[0] = '0;

  // Fault binding: a field on an unmapped page, a masked-off element before it
  map_page((base >> 12) + 1, 0, 0, 0, 0, 0);
  op = mk_list(0, 2, 64, 64, 8, 1, 8, 0, 0, 0, 0, base + 64'd4096 - 64'd40, 64'd16, 0, 0);
  d = decode(op);
  mask = '1;
  mask[2] = 0;
  c = expect_cpl(op, d, mask, idx);
  // Segment 2 has field 1 at page - 40 + 32 + 8, segment 3 field 0 at page + 8
  if (!c.trap || c.vstart != 3 || !c.causes[CAUSE_LD_PAGE]) fail($sformatf(
          "model: strided segment fault binds at %s, expected segment 3", cpl_str(c)));
  mask[2] = 1;
  c = expect_cpl(op, d, mask, idx);
  if (!c.trap || c.vstart != 2) fail("model: field 1 of segment 2 lies on the page");
  op.umop = UMOP_FOF;
  op.mop = 0;
  op.base = base + 64'd4096 - 64'd48;
  d = decode(op);
  c = expect_cpl(op, d, mask, idx);
  if (c.trap || !c.vl_valid || c.vl != 3) fail($sformatf(
          "model: fault-only-first segment load gives %s, expected vl 3", cpl_str(c)));
  map_region(base, 2);

  // Restore: a trapping indexed load keeps the old values from the trap on
  op = mk_list(0, 1, 64, 64, 8, 0, 8, 0, 1, 1, 1, base, 0, 0, 0);
  op.avd = 8;
  d = decode(op);
  for (int i = 0; i < 8; i++) idx[0][i*64+:64] = longint'(i * 8);
  c = '{default: 0};
  c.trap = 1;
  c.vstart = 5;
  for (int r = 0; r < 8; r++) begin
    old[r] = random_vreg();
    act[r] = old[r];
  end
  for (int i = 0; i < 5; i++)
    for (int b = 0; b < 8; b++) begin
      void'(translate(base + longint'(i * 8 + b), 0, pa));
      act[0][(i*8+b)*8+:8] = ref_rd(pa);
    end
  err = check_load(op, d, c, mask, idx, old, old, act, newv);
  if (err != "") fail({"model: restored indexed load rejected: ", err});
  act[0][5*64+:8] = ~old[0][5*64+:8];
  err = check_load(op, d, c, mask, idx, old, old, act, newv);
  if (err == "") fail("model: an indexed load with a loaded element above its trap passed");

  // Stores: elements on one byte leave the highest one, each value is owed in order
  op = mk_list(1, 3, 64, 64, 8, 0, 4, 0, 1, 0, 0, base, 0, 0, 0);
  d = decode(op);
  idx[0] = '0;
  idx[0][64+:64] = 64'd64;
  for (int r = 0; r < 8; r++) data[r] = random_vreg();
  pending.delete();
  apply_store(op, d, d.evl, mask, idx, data, 0, 7);
  void'(translate(base, 1, pa));
  if (ref_mem[pa] != data[0][3*64+:8]) fail("model: the highest of three elements on one byte");
  if (pending[pa].size() != 3 || !pending[pa][2].last || pending[pa][1].last ||
      pending[pa][0].value != data[0][7:0])
    fail("model: owed values of a byte written by three elements");
  pending.delete();
  ref_mem.delete();
endtask

// Protocol model case G2: an ordered gather killed while its read waits; a new
// ordered gather on the same tag raises no AR before that beat
task automatic test_ordered_gather_kill_reuse();
  list_models();
  redispatch_percent = 0;
  for (int round = 0; round < 8; round++) begin
    longint unsigned base = region_addr(PAGE * (2 + round));
    longint unsigned values[$];
    longint unsigned pa, line_a, held_r = 0;
    int killed_tag;
    wait_ops_done();
    values.push_back(64'd0);
    values.push_back(64'd256);
    set_indices(24, 8, values);
    void'(translate(base, 0, pa));
    line_a = pa >> 6;
    rd_hold.delete();
    rd_hold[line_a] = 150;
    u_axi.ar_log.delete();
    u_axi.r_log.delete();
    u_axi.log_events = 1;
    push(mk_list(0, 3, 64, 64, 8, 0, 2, 0, 1, 0, 0, base, 0, 8, 24));
    wait_reads(1, 500, "ordered gather X");
    killed_tag = rob[0].tag;
    kill_request_seq = rob[0].seq;
    while (kill_request_seq >= 0) @(posedge clk);

    // Y takes the freed tag; its lines are elsewhere
    push(mk_list(0, 3, 64, 64, 8, 0, 2, 0, 1, 0, 0, base + 64'd1024, 0, 8, 24));
    while (!(rob.size() != 0 && rob[0].accepted)) @(posedge clk);
    if (rob[0].tag != killed_tag) fail("tb: the second gather did not reuse the killed tag");
    drain();
    u_axi.log_events = 0;
    foreach (u_axi.r_log[n]) if (u_axi.r_log[n].line == line_a) held_r = u_axi.r_log[n].at;
    if (held_r == 0) fail($sformatf("round %0d: no R beat of the killed gather's line", round));
    foreach (u_axi.ar_log[n])
      if (u_axi.ar_log[n].line != line_a && u_axi.ar_log[n].at < held_r)
        fail($sformatf("round %0d: AR of line %h at cycle %0d, before the killed gather's beat at %0d",
                       round, u_axi.ar_log[n].line << 6, u_axi.ar_log[n].at, held_r));
  end
  rd_hold.delete();
endtask

// Protocol model case G5: a gather faults while a tail-agnostic load's fill
// waits for wb; both complete
task automatic test_gather_fault_with_fill();
  longint unsigned hole = REGION_VA + 9 * PAGE;
  longint unsigned values[$];
  list_models();
  map_page(hole >> 12, 0, 0, 0, 0, 0);
  for (int i = 0; i < 16; i++) values.push_back(longint'(8 * $urandom_range(60)));
  values[3] = 64'd4096 + 64'd64;
  set_indices(24, 8, values);
  for (int n = 0; n < 16; n++) begin
    push(mk_list(0, 1 + 2 * (n % 2), 64, 64, 16, 0, 16, 0, 1, 1, 1, hole - PAGE, 0, 8, 24));
    push(mk_op(0, UMOP_NORMAL, 32, 32, 8, 1 + $urandom_range(10), 0, 1, 1, 1,
               region_addr(PAGE * (1 + $urandom_range(6))), 16));
    wait_ops_done();
  end
endtask

// Protocol model case G6: a unit-stride load on the tag of a committed gather
// traps without a port-A read or a restore
task automatic test_restore_tag_reuse();
  longint unsigned hole = REGION_VA + 9 * PAGE;
  longint unsigned values[$];
  list_models();
  map_page(hole >> 12, 0, 0, 0, 0, 0);
  for (int i = 0; i < 8; i++) values.push_back(longint'(8 * $urandom_range(100)));
  set_indices(24, 8, values);
  for (int n = 0; n < 12; n++) begin
    int gather_tag, gather_vdold, seq, waited = 0;
    wait_ops_done();
    push(mk_list(0, 1, 64, 64, 8, 0, 8, 0, 1, 0, 0, region_addr(PAGE * 2), 0, 8, 24));
    while (!(rob.size() != 0 && rob[0].accepted)) @(posedge clk);
    gather_tag = rob[0].tag;
    gather_vdold = rob[0].op.vdold;
    wait_ops_done();
    push(mk_op(0, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, hole - 64'd16, 8));
    while (!(rob.size() != 0 && rob[0].accepted)) @(posedge clk);
    if (rob[0].tag != gather_tag) fail("tb: the load did not reuse the gather's tag");
    seq = rob[0].seq;
    while (rob_find_seq(seq) >= 0) begin
      @(negedge clk);
      if (m_vrfa_valid && m_vrfa_reg == gather_vdold)
        fail($sformatf("port-A read of p%0d, the old group of the gather that had tag %0d",
                       m_vrfa_reg, gather_tag));
      if (++waited > 2000) fail("tb: the load did not finish");
    end
  end
endtask

// Protocol model case G8: a trapping gather is killed while its restore reads
// the old group; the tag is reused by a new gather
task automatic test_restore_kill_reuse();
  longint unsigned hole = REGION_VA + 9 * PAGE;
  longint unsigned values[$];
  int missed = 0;
  list_models();
  map_page(hole >> 12, 0, 0, 0, 0, 0);
  redispatch_percent = 100;
  for (int i = 0; i < 16; i++) values.push_back(longint'(8 * $urandom_range(100)));
  values[2] = 64'd4096 + 64'd8;
  set_indices(24, 8, values);
  for (int n = 0; n < 16; n++) begin
    int seq, vdold, waited = 0;
    bit seen = 0;
    wait_ops_done();
    push(mk_list(0, 1, 64, 64, 16, 0, 16, 0, 1, 0, 0, hole - PAGE, 0, 8, 24));
    while (!(rob.size() != 0 && rob[0].accepted)) @(posedge clk);
    seq = rob[0].seq;
    vdold = rob[0].op.vdold;

    // Kill 0 to 2 cycles after the first port-A read of the old group
    while (!seen && rob_find_seq(seq) >= 0 && !rob[rob_find_seq(seq)].completed) begin
      @(negedge clk);
      if (m_vrfa_valid && m_vrfa_reg >= vdold && m_vrfa_reg < vdold + 2) seen = 1;
      if (++waited > 3000) fail("tb: no restore read of the trapping gather");
    end
    if (!seen) begin
      missed++;
      continue;
    end
    kill_request_at = now + longint'(n % 3);
    kill_request_seq = seq;
    waited = 0;
    while (kill_request_seq >= 0 && rob_find_seq(kill_request_seq) >= 0 &&
           !rob[rob_find_seq(kill_request_seq)].completed) begin
      @(posedge clk);
      if (++waited > 200) fail("tb: the kill of the gather was not sent");
    end
    if (kill_request_seq >= 0) begin
      kill_request_seq = -1;
      missed++;
    end
  end
  kill_request_at = 0;
  info($sformatf("%0d of 16 gathers completed before the kill at their restore", missed));
  if (missed > 8) fail($sformatf("%0d of 16 gathers completed before their kill", missed));
endtask

// Protocol model case G10: an all-masked store leaves, a younger store takes
// its entry, and the list load between them must not be held by it
task automatic test_list_load_between_stores();
  longint unsigned values[$];
  list_models();
  for (int i = 0; i < 8; i++) values.push_back(longint'(8 * $urandom_range(200)));
  set_indices(24, 8, values);
  set_arch(0, '0);
  for (int n = 0; n < 24; n++) begin
    longint unsigned base = region_addr(PAGE * (1 + $urandom_range(8)));
    push(mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 0, 0, 0, base, 8));
    push(mk_list(0, 1 + 2 * (n % 2), 64, 64, 8, 0, 8, 0, 1, 0, 0, base, 0, 16, 24));
    push(mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, base + 64'd2048, 8));
  end
endtask

// Protocol model case G11: a gather of a line whose committed store write is
// still waiting for its B raises no AR before that B and sees the store's data
task automatic test_gather_after_held_store();
  longint unsigned values[$];
  list_models();
  for (int round = 0; round < 8; round++) begin
    longint unsigned base = region_addr(PAGE * (2 + round) + 512);
    longint unsigned pa, line, b_at = 0;
    wait_ops_done();
    values.delete();
    for (int i = 0; i < 8; i++) values.push_back(longint'(((i % 2) ? 1024 : 0) + 8 * i));
    set_indices(24, 8, values);
    void'(translate(base, 1, pa));
    line = pa >> 6;
    wr_hold.delete();
    wr_hold[line] = 120;
    u_axi.ar_log.delete();
    u_axi.b_log.delete();
    u_axi.log_events = 1;
    push(mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, base, 8));
    push(mk_list(0, 1, 64, 64, 8, 0, 8, 0, 1, 0, 0, base, 0, 16, 24));
    drain();
    u_axi.log_events = 0;
    foreach (u_axi.b_log[n]) if (u_axi.b_log[n].line == line) b_at = u_axi.b_log[n].at;
    if (b_at == 0) fail($sformatf("round %0d: no B for the store's line", round));
    foreach (u_axi.ar_log[n])
      if (u_axi.ar_log[n].line == line && u_axi.ar_log[n].at < b_at)
        fail($sformatf("round %0d: gather AR of line %h at cycle %0d, before the store's B at %0d",
                       round, line << 6, u_axi.ar_log[n].at, b_at));
  end
  wr_hold.delete();
endtask

// ---------------------------------------------------------------------------
// List stores: aliases, repeated bytes, partial traps and kills
// ---------------------------------------------------------------------------

// Lines that the performed elements of a store may write
bit store_lines[longint unsigned];

// Adds the physical lines of the active elements first to limit - 1 of a store,
// with its sources taken from the architectural registers
function automatic void add_store_lines(op_t op, int first, int limit);
  dec_t d = decode(op);
  vreg_t idx[8];
  gather_arch(op.avs2, d.idx_regs, idx);
  for (int i = first; i < limit && i < d.evl; i++) begin
    if (!elem_active(op, d, ref_arch[0], i)) continue;
    for (int f = 0; f < d.nfields; f++) begin
      longint unsigned va = elem_va(op, d, idx, i, f);
      for (int b = 0; b < d.ebytes; b++) begin
        longint unsigned pa;
        if (translate(va + longint'(b), 1, pa) == TLB_OK) store_lines[pa>>6] = 1;
      end
    end
  end
endfunction

// Every AW since the log was cleared goes to one of store_lines
function automatic void check_aw_lines(string what);
  foreach (u_axi.aw_log[n])
    if (!store_lines.exists(u_axi.aw_log[n].line))
      fail($sformatf("%s: AW of line %h at cycle %0d, which no performed element writes", what,
                     u_axi.aw_log[n].line << 6, u_axi.aw_log[n].at));
endfunction

// Store data in which no two of the first 256 bytes are equal, so that a byte
// in memory names the element that wrote it
function automatic void set_unique_data(int first, int regs);
  int start = $urandom_range(255);
  for (int r = 0; r < regs; r++) begin
    vreg_t v;
    for (int k = 0; k < VLENB; k++) v[k*8+:8] = 8'(start + r * VLENB + k);
    set_arch(first + r, v);
  end
endfunction

// Expected completion of an op from the architectural sources (no op in flight)
function automatic cpl_t arch_cpl(op_t op);
  dec_t d = decode(op);
  vreg_t idx[8];
  gather_arch(op.avs2, d.idx_regs, idx);
  return expect_cpl(op, d, ref_arch[0], idx);
endfunction

// Design review R3, list form: a scatter or strided store through one virtual
// page and a younger gather or load of the same bytes through another page
// mapped to the same frame
task automatic test_alias_scatter();
  int eews[4] = '{8, 16, 32, 64};
  longint unsigned va_a = REGION_VA + 2 * PAGE;
  longint unsigned va_b = REGION_VA + 40 * PAGE;
  list_models();
  map_page(va_b >> 12, region_ppn(va_a >> 12));
  map_page((va_b >> 12) + 1, region_ppn((va_a >> 12) + 1));
  commit_max_delay = 20;
  for (int n = 0; n < 32; n++) begin
    int sew = eews[n%4];
    int ebytes = sew / 8;
    int ibytes = 1 << ((n / 4) % 4);
    int form = (n / 2) % 4;
    int vl = 16 << $urandom_range(1);
    int lmul8 = vl * sew / 64;
    bit vm = n % 3 != 0;
    longint unsigned offset = longint'(64 * $urandom_range(8) + $urandom_range(7));
    longint unsigned st_base = ((n % 2) ? va_b : va_a) + offset;
    longint unsigned ld_base = ((n % 2) ? va_a : va_b) + offset;
    int limit = (ibytes == 1) ? 255 - ebytes : ((form == 3) ? 448 : 2 * PAGE - 600);
    longint unsigned stride = longint'(ebytes * $urandom_range(1, 6) + $urandom_range(3));
    longint unsigned values[$];
    op_t st, ld;
    wait_ops_done();
    for (int i = 0; i < 64; i++) begin
      longint unsigned v = longint'($urandom_range(limit));
      if (i % 8 == 1) v = v | 64'h3F;
      if (i % 8 == 5 && ibytes > 1 && form != 3) v = longint'(PAGE) - offset - longint'(ebytes / 2);
      values.push_back(v);
    end
    set_indices(24, ibytes, values);
    for (int r = 8; r < 12; r++) set_arch(r, random_vreg());
    set_arch(0, random_vreg());

    case (form)
      0, 1: begin
        st = mk_list(1, 1 + 2 * form, ibytes * 8, sew, lmul8, 0, vl, 0, vm, 0, 0, st_base, 0, 8, 24);
        ld = mk_list(0, 1 + 2 * form, ibytes * 8, sew, lmul8, 0, vl, 0, 1, $urandom_range(1), 0,
                     ld_base, 0, 16, 24);
      end
      2: begin
        st = mk_list(1, 2, sew, sew, lmul8, 0, vl, 0, vm, 0, 0, st_base, stride, 8, 24);
        ld = mk_list(0, 2, sew, sew, lmul8, 0, vl, 0, 1, $urandom_range(1), 0, ld_base, stride, 16,
                     24);
      end
      default: begin
        st = mk_list(1, 1, ibytes * 8, sew, lmul8, 0, vl, 0, vm, 0, 0, st_base, 0, 8, 24);
        ld = mk_op(0, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 0, 0, ld_base, 16);
      end
    endcase
    if (!decode(st).legal || !decode(ld).legal)
      fail($sformatf("tb: round %0d builds an illegal op: %s", n, op_str(st)));
    push(st);
    push(ld);

    // A second gather through the store's own page
    if (form == 0) push(mk_list(0, 1, ibytes * 8, sew, lmul8, 0, vl, 0, 1, 0, 0, st_base, 0, 20, 24));
  end
endtask

// Unordered scatters and strided stores whose active elements write the same
// bytes: memory keeps the highest element, and a load of the same addresses
// reads it back
task automatic test_scatter_dup_bytes();
  int eews[4] = '{8, 16, 32, 64};
  list_models();
  for (int n = 0; n < 32; n++) begin
    int sew = eews[n%4];
    int ebytes = sew / 8;
    int ibytes = 1 << ((n / 4) % 4);
    int nf = (n % 8 >= 6) ? 1 : 0;
    int mop = (n % 8 == 5) ? 2 : 1;
    int vl = 256 / (ebytes * (nf + 1));
    int lmul8;
    longint unsigned stride = ((n / 8) % 2 || ebytes == 1) ? 64'd0 : longint'(ebytes / 2);
    longint unsigned base = region_addr(PAGE * (2 + n % 8) + 64 * $urandom_range(20) +
                                        $urandom_range(7));
    longint unsigned pool[$];
    longint unsigned values[$];
    op_t st, ld;
    if (vl > 32) vl = 32;
    lmul8 = vl * sew / 64;
    wait_ops_done();

    // Five offsets over two lines, each used by several elements
    for (int k = 0; k < 5; k++) pool.push_back(longint'($urandom_range(120)));
    for (int i = 0; i < vl; i++) values.push_back(pool[$urandom_range(4)]);
    set_indices(24, ibytes, values);
    set_arch(0, random_vreg());

    if (mop == 2) begin
      st = mk_list(1, 2, sew, sew, lmul8, nf, vl, 0, n % 3 != 0, 0, 0, base, stride, 8, 24);
      ld = mk_list(0, 2, sew, sew, lmul8, nf, vl, 0, 1, 0, 0, base, stride, 16, 24);
    end else begin
      st = mk_list(1, 1, ibytes * 8, sew, lmul8, nf, vl, 0, n % 3 != 0, 0, 0, base, 0, 8, 24);
      ld = mk_list(0, 1, ibytes * 8, sew, lmul8, nf, vl, 0, 1, 0, 0, base, 0, 16, 24);
    end
    if (n % 5 == 4) st.vstart = $urandom_range(vl - 1);
    if (!decode(st).legal || decode(st).group_regs > 4)
      fail($sformatf("tb: round %0d builds an unsuitable op: %s", n, op_str(st)));
    set_unique_data(8, decode(st).group_regs);
    push(st);
    push(ld);
  end
endtask

// A committed store that traps at element e writes its active elements below e
// and no byte at or above e, also when element e is split across the page
// boundary and its first piece shares a line with lower elements
task automatic test_scatter_trap_partial();
  int eews[4] = '{8, 16, 32, 64};
  longint unsigned goods[3] = '{REGION_VA + 4 * PAGE, REGION_VA + 8 * PAGE, REGION_VA + 12 * PAGE};
  list_models();
  redispatch_percent = 100;
  u_axi.log_events = 1;

  // The page after each good page: unmapped, read-only, access fault
  map_page((goods[0] >> 12) + 1, 0, 0, 0, 0, 0);
  map_page((goods[1] >> 12) + 1, region_ppn((goods[1] >> 12) + 1), 1, 0);
  map_page((goods[2] >> 12) + 1, region_ppn((goods[2] >> 12) + 1), 1, 1, 1);
  for (int n = 0; n < 36; n++) begin
    int kind = n % 3;
    int form = (n / 3) % 4;
    int sew = eews[(n / 2) % 4];
    int ebytes = sew / 8;
    int ibytes = 2 << $urandom_range(2);
    int nf = (form == 2) ? 1 : 0;
    int mop = (form == 3) ? 2 : 1 + 2 * (form % 2);
    int vl = 16;
    int lmul8 = vl * sew / 64;
    int e = (n % 6 == 5) ? vl - 1 : $urandom_range(1, vl - 1);
    bit split = (n / 12) != 1 && ebytes > 1;
    bit vm = n % 4 < 2;
    longint unsigned good = goods[kind];
    longint unsigned base = good;
    longint unsigned stride = longint'(40 + ebytes + $urandom_range(40));
    longint unsigned values[$];
    vreg_t mask = random_vreg();
    op_t st, ld;
    cpl_t c;
    if (lmul8 < 1) lmul8 = 1;
    wait_ops_done();
    drain();

    // Below e on the first lines of the good page; e at or across the boundary;
    // above e on those lines, on lines no lower element writes, or past the boundary
    for (int i = 0; i < vl; i++) begin
      longint unsigned v;
      if (i < e) v = longint'($urandom_range(255));
      if (i == e - 1 && split) v = longint'(PAGE - 64 + $urandom_range(16));
      if (i == e) begin
        if (nf == 1) v = longint'(PAGE - ebytes - (split ? ebytes / 2 : 0));
        else v = split ? longint'(PAGE - ebytes / 2) : longint'(PAGE + $urandom_range(200));
      end else if (i > e) begin
        case (i % 3)
          0: v = longint'($urandom_range(255));
          1: v = longint'(1024 + $urandom_range(1023));
          default: v = longint'(PAGE + $urandom_range(200));
        endcase
      end
      values.push_back(v);
    end
    mask[e] = 1;
    if (!vm && mop != 2) begin
      int j = $urandom_range(e - 1);
      mask[j] = 0;
      values[j] = PAGE + 8;
    end
    if (mop == 2) base = good + PAGE - longint'(split ? ebytes / 2 : 0) - longint'(e) * stride;
    set_indices(24, ibytes, values);
    set_arch(0, mask);
    for (int r = 8; r < 12; r++) set_arch(r, random_vreg());

    if (mop == 2) begin
      st = mk_list(1, 2, sew, sew, lmul8, 0, vl, 0, vm, 0, 0, base, stride, 8, 24);
      ld = mk_list(0, 2, sew, sew, lmul8, 0, vl, 0, 1, 0, 0, base, stride, 16, 24);
    end else begin
      st = mk_list(1, mop, ibytes * 8, sew, lmul8, nf, vl, 0, vm, 0, 0, base, 0, 8, 24);
      ld = mk_list(0, 1, ibytes * 8, sew, lmul8, nf, vl, 0, 1, 0, 0, base, 0, 16, 24);
    end
    c = arch_cpl(st);
    if (!c.trap || c.vstart != e)
      fail($sformatf("tb: round %0d: the model gives %s for the store, expected a trap at %0d (%s)",
                     n, cpl_str(c), e, op_str(st)));
    store_lines.delete();
    add_store_lines(st, 0, e);
    u_axi.aw_log.delete();
    push(st);
    push(ld);
    drain();
    check_aw_lines($sformatf("round %0d, store trapped at element %0d", n, e));
  end
  u_axi.log_events = 0;
endtask

// An uncommitted store that is killed never reaches AXI, whether the kill
// comes during its capture, after its completion, or in the cycle in which an
// older store commits; the older store still performs
task automatic test_scatter_kill();
  int delays[8] = '{0, 1, 2, 4, 8, 16, 40, 120};
  list_models();
  redispatch_percent = 0;
  u_axi.log_events = 1;
  for (int n = 0; n < 32; n++) begin
    longint unsigned base = region_addr(PAGE * (2 + n % 8) + 64 * $urandom_range(8));
    longint unsigned other = base + ((n % 8 < 4) ? 64'd0 : 64'd2048);
    longint unsigned values[$];
    int kills_before = kills;
    int waited = 0;
    op_t older, younger;
    wait_ops_done();
    for (int i = 0; i < 16; i++) values.push_back(longint'($urandom_range(1000)));
    set_indices(24, 8, values);
    for (int r = 8; r < 16; r++) set_arch(r, random_vreg());
    set_arch(0, random_vreg());
    older = mk_list(1, 1 + 2 * (n % 2), 64, 64, 16, 0, 16, 0, 1, 0, 0, base, 0, 8, 24);
    case ((n / 2) % 4)
      0: younger = mk_list(1, 1, 64, 64, 16, 0, 16, 0, n % 3 != 0, 0, 0, other, 0, 12, 24);
      1: younger = mk_list(1, 3, 64, 64, 16, 0, 16, 0, n % 3 != 0, 0, 0, other, 0, 12, 24);
      2: younger = mk_list(1, 2, 64, 64, 16, 0, 16, 0, n % 3 != 0, 0, 0, other, 64'd24, 12, 24);
      default: younger = mk_list(1, 1, 64, 64, 16, 1, 16, 0, n % 3 != 0, 0, 0, other, 0, 12, 24);
    endcase
    store_lines.delete();
    add_store_lines(older, 0, 16);
    u_axi.aw_log.delete();
    commit_hold = 1;
    push(older);
    if (n % 2 == 0) begin
      // Kill at a delay after dispatch, with a gather behind it
      push(younger, delays[(n/2)%8]);
      push(mk_list(0, 1, 64, 64, 16, 0, 16, 0, 1, 0, 0, other, 0, 16, 24));
    end else begin
      // Kill in the cycle the older store commits, both completed
      push(younger);
      while (!(rob.size() == 2 && rob[0].completed && rob[1].completed)) begin
        @(posedge clk);
        if (++waited > 3000) fail($sformatf("round %0d: the two stores did not complete", n));
      end
      kill_request_seq = rob[1].seq;
      kill_request_at  = now;
      commit_hold = 0;
    end
    waited = 0;
    while (kills == kills_before) begin
      @(posedge clk);
      if (++waited > 3000) fail($sformatf("round %0d: the younger store was not killed", n));
    end
    commit_hold = 0;
    push(mk_list(0, 1, 64, 64, 16, 0, 16, 0, 1, 0, 0, other, 0, 16, 24));
    drain();
    check_aw_lines($sformatf("round %0d, younger store killed", n));
  end
  u_axi.log_events = 0;
endtask

// A committed scatter's perform pass waits in a setup entry of the element
// engine while an ordered scatter with slow B responses holds the walker, and
// twelve younger scatters are each taken for their check pass and killed
// behind it. The waiting pass must keep its own index register, so the
// scatter writes only its own bytes.
task automatic test_scatter_waits_through_kills();
  longint unsigned slow_base = region_addr(PAGE * 2);
  longint unsigned wait_base = region_addr(PAGE * 4);
  longint unsigned kill_base = region_addr(PAGE * 6);
  longint unsigned slow_values[$];
  longint unsigned wait_values[$];
  longint unsigned kill_values[$];
  list_models();
  redispatch_percent = 0;
  commit_max_delay = 0;
  disp_gap_percent = 0;
  u_axi.wr_min_latency = 60;
  u_axi.wr_max_latency = 60;
  for (int round = 0; round < 4; round++) begin
    int kills_before;
    int waited = 0;
    wait_ops_done();

    // 64 one-at-a-time writes, then a scatter of 8 elements and its killed shadows
    slow_values.delete();
    wait_values.delete();
    kill_values.delete();
    for (int i = 0; i < 64; i++) slow_values.push_back(longint'(i * 64 + 8 * $urandom_range(7)));
    for (int i = 0; i < 8; i++) begin
      wait_values.push_back(longint'(8 * $urandom_range(255)));
      kill_values.push_back(longint'(2048 + 8 * $urandom_range(255)));
    end
    set_indices(24, 8, slow_values);
    set_indices(16, 8, wait_values);
    set_indices(18, 8, kill_values);
    for (int r = 2; r < 4; r++) set_arch(r, random_vreg());
    for (int r = 8; r < 16; r++) set_arch(r, random_vreg());

    // Both stores complete before either commits, so both check passes are done
    commit_hold = 1;
    push(mk_list(1, 3, 64, 64, 64, 0, 64, 0, 1, 0, 0, slow_base, 0, 8, 24));
    push(mk_list(1, 1, 64, 64, 8, 0, 8, 0, 1, 0, 0, wait_base, 0, 2, 16));
    while (!(rob.size() == 2 && rob[0].completed && rob[1].completed)) begin
      @(posedge clk);
      if (++waited > 5000) fail($sformatf("round %0d: the two stores did not complete", round));
    end
    commit_hold = 0;

    kills_before = kills;
    for (int n = 0; n < 12; n++)
      push(mk_list(1, 1, 64, 64, 8, 0, 8, 0, 1, 0, 0, kill_base, 0, 3, 18), 40, 1);
    drain();
    if (kills - kills_before != 12)
      fail($sformatf("round %0d: %0d of the 12 younger scatters were killed", round,
                     kills - kills_before));
  end
endtask

// Each test task has one call site, because Verilator inlines tasks at every call
task automatic run_test(string name);
  int which = -1;
  int arg0 = 0, arg1 = 0, arg2 = 0, arg3 = 0;
  case (name)
    "us_load": which = 0;
    "us_store": {which, arg0} = {32'd0, 32'd1};
    "us_vstart": {which, arg1} = {32'd0, 32'd1};
    "us_misaligned": {which, arg2} = {32'd0, 32'd1};
    "us_elem_misaligned": {which, arg0, arg1, arg2} = {32'd0, 32'd1, 32'd1, 32'd2};
    "us_page_cross": which = 1;
    "page_fault_second": {which, arg0} = {32'd2, 32'd0};
    "access_fault_second": {which, arg0} = {32'd2, 32'd1};
    "store_fault_readonly": {which, arg0} = {32'd2, 32'd2};
    "read_error": which = 3;
    "fof": which = 4;
    "whole_reg": which = 5;
    "mask_ldst": which = 6;
    "illegal": which = 7;
    "noop": which = 8;
    "store_load": {which, arg0} = {32'd9, 32'd0};
    "alias": {which, arg0} = {32'd9, 32'd1};
    "ro_store": which = 10;
    "kill_inflight": which = 11;
    "kill_arready_low": which = 12;
    "store_tag_reuse": which = 13;
    "fence": which = 14;
    "bresp_error": which = 15;
    "apb_regs": which = 16;
    "reg_reset_values": which = 80;
    "elog_fill": {which, arg0} = {32'd81, 32'd0};
    "elog_write_id": {which, arg0} = {32'd81, 32'd1};
    "read_timeout": which = 20;
    "store_nothing": which = 21;
    "kill_last_beat": which = 22;
    "fence_after_killed_miss": which = 23;
    "store_remap_before_perform": which = 24;
    "store_trap_partial_load": {which, arg0} = {32'd25, 32'd0};
    "store_trap_partial_load_alias": {which, arg0} = {32'd25, 32'd1};
    "late_fault_after_timeout": which = 26;
    "timeout_then_late_fault": which = 76;
    "kill_meets_completion": which = 27;
    "kill_at_accept": {which, arg0} = {32'd77, 32'd0};
    "kill_at_accept_illegal_noop": {which, arg0} = {32'd77, 32'd1};
    "kill_at_accept_last_entry": {which, arg0} = {32'd77, 32'd2};
    "load_remap_after_check": {which, arg0} = {32'd28, 32'd0};
    "load_fault_at_check_then_mapped": {which, arg0} = {32'd28, 32'd1};
    "pm_g1_ordered_timeout_next_ar": which = 60;
    "pm_g2_ordered_kill_reuse": which = 61;
    "pm_g3_checked_fault_only_active": which = 62;
    "pm_g5_restore_with_fill": which = 63;
    "pm_g6_restore_info_cleared": which = 64;
    "pm_g7_cpl_after_restore_write": which = 65;
    "pm_g8_killed_restore_reuse": which = 66;
    "pm_g9_list_beat_in_kill_window": which = 67;
    "pm_g10_younger_store_no_hold": which = 68;
    "pm_g11_list_waits_committed_store": which = 69;
    "random": {which, arg0, arg1, arg2, arg3} = {32'd17, 32'd2000, 32'd0, 32'd0, 32'd1};
    "random_faults": {which, arg0, arg1, arg2, arg3} = {32'd17, 32'd2000, 32'd1, 32'd0, 32'd1};
    "random_kills": {which, arg0, arg1, arg2, arg3} = {32'd17, 32'd2000, 32'd1, 32'd1, 32'd1};
    "random_quick": {which, arg0, arg1, arg2, arg3} = {32'd17, 32'd3000, 32'd1, 32'd1, 32'd0};
    "reset_traffic": which = 18;
    "reset_outputs": which = 18;
    "perf_vle64_aligned": {which, arg0, arg1} = {32'd19, 32'd0, 32'd0};
    "perf_vle64_misaligned": {which, arg0, arg1} = {32'd19, 32'd0, 32'd1};
    "perf_vse64_aligned": {which, arg0, arg1} = {32'd19, 32'd1, 32'd0};
    "perf_vse64_misaligned": {which, arg0, arg1} = {32'd19, 32'd1, 32'd1};
    "strided_load": {which, arg0} = {32'd29, 32'd0};
    "strided_store": {which, arg0} = {32'd29, 32'd1};
    "indexed_load": {which, arg0} = {32'd30, 32'd0};
    "indexed_store": {which, arg0} = {32'd30, 32'd1};
    "segment_load": {which, arg0} = {32'd31, 32'd0};
    "segment_store": {which, arg0} = {32'd31, 32'd1};
    "fof_first": {which, arg0} = {32'd32, 32'd0};
    "fof_last": {which, arg0} = {32'd32, 32'd1};
    "gather_straddle_fault": which = 33;
    "kill_last_beat_reuse": which = 34;
    "seg8_vstart": {which, arg0} = {32'd35, 32'd0};
    "ordered_scatter_dup_gather": which = 36;
    "gather_trap_vd_is_vs2": which = 37;
    "gather_trap_vd_is_vs2_shared_line": which = 56;
    "contract_violation_expected": {which, arg0} = {32'd38, 32'd0};
    "contract_war_expected": {which, arg0} = {32'd38, 32'd1};
    "porta_contention": which = 39;
    "ordered_gather_no_overtake": which = 40;
    "ordered_scatter_b_wait": which = 41;
    "scatter_nothing": which = 42;
    "ro_scatter": which = 43;
    "strided_store_remap": which = 44;
    "strided_store_remap_evicted": which = 57;
    "random_gather": {which, arg0, arg1} = {32'd45, 32'd600, 32'd0};
    "random_scatter": {which, arg0, arg1} = {32'd45, 32'd600, 32'd1};
    "perf_gather_random": {which, arg0, arg1, arg2, arg3} = {32'd46, 32'd0, 32'd64, 32'd0, 32'd2};
    "perf_gather_random_tlb4":
    {which, arg0, arg1, arg2, arg3} = {32'd46, 32'd0, 32'd64, 32'd0, 32'd4};
    "perf_gather_8in2_lmul1": {which, arg0, arg1, arg2, arg3} = {32'd46, 32'd1, 32'd8, 32'd0, 32'd2};
    "perf_gather_8in2_lmul1_masked":
    {which, arg0, arg1, arg2, arg3} = {32'd46, 32'd1, 32'd8, 32'd1, 32'd2};
    "perf_gather_8in2_lmul8":
    {which, arg0, arg1, arg2, arg3} = {32'd46, 32'd1, 32'd64, 32'd0, 32'd2};
    "perf_gather_8in2_lmul8_masked":
    {which, arg0, arg1, arg2, arg3} = {32'd46, 32'd1, 32'd64, 32'd1, 32'd2};
    "perf_kill_64_reads": {which, arg0} = {32'd47, 32'd0};
    "perf_kill_64_reads_gather": {which, arg0} = {32'd47, 32'd1};
    "writes_32_in_flight": which = 75;
    "ref_model_list": which = 48;
    "ordered_gather_kill_reuse": which = 49;
    "gather_fault_with_fill": which = 50;
    "restore_tag_reuse": which = 51;
    "restore_kill_reuse": which = 52;
    "list_load_between_stores": which = 53;
    "gather_after_held_store": which = 54;
    "restore_behind_busy_agu": which = 55;
    "seg8_vstart_store": {which, arg0} = {32'd35, 32'd1};
    "alias_scatter": which = 70;
    "scatter_dup_bytes": which = 71;
    "scatter_trap_partial": which = 72;
    "scatter_kill": which = 73;
    "scatter_waits_through_kills": which = 74;
    "ecc_rb_unit": {which, arg0} = {32'd720, 32'd0};
    "ecc_rb_segment": {which, arg0} = {32'd720, 32'd1};
    "ecc_rb_gather": {which, arg0} = {32'd720, 32'd2};
    "ecc_rb_empty_behind_carry": which = 739;
    "read_wdog_bound": which = 721;
    "write_timeout": which = 722;
    "read_wdog_exact_bound": which = 740;
    "write_wdog_exact_bound": which = 741;
    "ecc_sd": which = 723;
    "ecc_oi_mask": {which, arg0} = {32'd724, 32'd0};
    "ecc_oi_scatter": {which, arg0} = {32'd724, 32'd1};
    "bresp_log": which = 725;
    "elog_overflow": which = 726;
    "ce_saturate": which = 727;
    "random_ecc": {which, arg0} = {32'd728, 32'd1500};
    "pm_w1_timeout_holds_overlap": which = 730;
    "pm_w3_timeout_b_never": which = 731;
    "pm_w4_late_error_b": which = 732;
    "pm_w6_suppressed_line_leaves": which = 733;
    "fence_after_timeout": which = 734;
    "reset_in_flight": which = 735;
    "reset_errors": which = 736;
    "reset_ecc_state": which = 737;
    "apb_during_traffic": which = 738;
    "perf_gather_ordered_random": {which, arg0} = {32'd750, 32'd0};
    "perf_scatter_ordered_random": {which, arg0} = {32'd750, 32'd1};
    "perf_vlseg2e32_lmul1": {which, arg0} = {32'd751, 32'd2};
    "perf_vlseg4e16_lmul1": {which, arg0} = {32'd751, 32'd4};
    "perf_vlseg8e8_lmul1": {which, arg0} = {32'd751, 32'd8};
    "perf_vsseg2e32_lmul1": {which, arg0, arg1} = {32'd751, 32'd2, 32'd1};
    "perf_vsseg4e16_lmul1": {which, arg0, arg1} = {32'd751, 32'd4, 32'd1};
    "perf_vsseg8e8_lmul1": {which, arg0, arg1} = {32'd751, 32'd8, 32'd1};
    default: fail($sformatf("unknown test %s", name));
  endcase
  test_which = which;
  {test_a0, test_a1, test_a2, test_a3} = {arg0, arg1, arg2, arg3};
  test_go = 1;
  wait (test_body_done);
  drain();
  final_checks();
endtask

// One initial block per test, each waiting for run_test to name it. Verilator
// inlines a test task into the process that calls it, and one process calling
// every test became a single coroutine that gcc took over half an hour to compile on a loaded machine.
int test_which = -1;
int test_a0 = 0;
int test_a1 = 0;
int test_a2 = 0;
int test_a3 = 0;
bit test_go = 0;
bit test_body_done = 0;

// Each number also declares a flag of its own. Two blocks with one number would
// both run in one simulation, so the duplicate declaration stops the build.
`define OJV_TEST(NUMBER, CALL) \
  bit test_number_``NUMBER; \
  initial begin \
    wait (test_go); \
    if (test_which == (NUMBER)) begin \
      CALL; \
      test_body_done = 1; \
    end \
  end

`OJV_TEST(0, test_us(test_a0, test_a1, test_a2))
`OJV_TEST(1, test_page_cross())
`OJV_TEST(2, test_second_page_fault(test_a0))
`OJV_TEST(3, test_read_error())
`OJV_TEST(4, test_fof())
`OJV_TEST(5, test_whole())
`OJV_TEST(6, test_mask())
`OJV_TEST(7, test_illegal())
`OJV_TEST(8, test_noop())
`OJV_TEST(9, test_store_load(test_a0))
`OJV_TEST(10, test_ro_store())
`OJV_TEST(11, test_kill_inflight())
`OJV_TEST(12, test_kill_arready_low())
`OJV_TEST(13, test_store_tag_reuse())
`OJV_TEST(14, test_fence())
`OJV_TEST(15, test_bresp_error())
`OJV_TEST(16, test_apb_regs())
`OJV_TEST(80, test_reg_reset_values())
`OJV_TEST(81, test_elog_fill(test_a0))
`OJV_TEST(17, test_random(test_a0, test_a1, test_a2, test_a3))
`OJV_TEST(18, test_reset_traffic())
`OJV_TEST(20, test_read_timeout())
`OJV_TEST(21, test_store_nothing())
`OJV_TEST(22, test_kill_last_beat())
`OJV_TEST(23, test_fence_after_killed_miss())
`OJV_TEST(24, test_store_remap_before_perform())
`OJV_TEST(25, test_store_trap_partial_load(test_a0))
`OJV_TEST(26, test_late_fault_after_timeout())
`OJV_TEST(76, test_timeout_then_late_fault())
`OJV_TEST(27, test_kill_meets_completion())
`OJV_TEST(77, test_kill_at_accept(test_a0))
`OJV_TEST(28, test_checked_load(test_a0))
`OJV_TEST(60, test_pm_g1_ordered_timeout_next_ar())
`OJV_TEST(61, test_pm_g2_ordered_kill_reuse())
`OJV_TEST(62, test_pm_g3_checked_fault_only_active())
`OJV_TEST(63, test_pm_g5_restore_with_fill())
`OJV_TEST(64, test_pm_g6_restore_info_cleared())
`OJV_TEST(65, test_pm_g7_cpl_after_restore_write())
`OJV_TEST(66, test_pm_g8_killed_restore_reuse())
`OJV_TEST(67, test_pm_g9_list_beat_in_kill_window())
`OJV_TEST(68, test_pm_g10_younger_store_no_hold())
`OJV_TEST(69, test_pm_g11_list_waits_committed_store())
`OJV_TEST(29, test_strided(test_a0))
`OJV_TEST(30, test_indexed(test_a0))
`OJV_TEST(31, test_segment(test_a0))
`OJV_TEST(32, test_fof_list(test_a0))
`OJV_TEST(33, test_gather_straddle_fault())
`OJV_TEST(34, test_kill_last_beat_reuse())
`OJV_TEST(35, test_seg8_vstart(test_a0))
`OJV_TEST(36, test_ordered_scatter_dup_gather())
`OJV_TEST(37, test_gather_trap_vd_is_vs2())
`OJV_TEST(56, test_gather_trap_vd_is_vs2_shared_line())
`OJV_TEST(38, test_contract_violation(test_a0))
`OJV_TEST(39, test_porta_contention())
`OJV_TEST(40, test_ordered_gather_no_overtake())
`OJV_TEST(41, test_ordered_scatter_b_wait())
`OJV_TEST(42, test_scatter_nothing())
`OJV_TEST(43, test_ro_scatter())
`OJV_TEST(44, test_strided_store_remap())
`OJV_TEST(57, test_strided_store_remap_evicted())
`OJV_TEST(45, test_random_list(test_a0, test_a1))
`OJV_TEST(46, test_perf_gather(test_a0, test_a1, test_a2, test_a3))
`OJV_TEST(47, test_perf_kill(test_a0))
`OJV_TEST(48, test_ref_model_list())
`OJV_TEST(49, test_ordered_gather_kill_reuse())
`OJV_TEST(50, test_gather_fault_with_fill())
`OJV_TEST(51, test_restore_tag_reuse())
`OJV_TEST(52, test_restore_kill_reuse())
`OJV_TEST(53, test_list_load_between_stores())
`OJV_TEST(54, test_gather_after_held_store())
`OJV_TEST(55, test_restore_behind_busy_agu())
`OJV_TEST(70, test_alias_scatter())
`OJV_TEST(71, test_scatter_dup_bytes())
`OJV_TEST(72, test_scatter_trap_partial())
`OJV_TEST(73, test_scatter_kill())
`OJV_TEST(74, test_scatter_waits_through_kills())
`OJV_TEST(75, test_writes_in_flight())
`OJV_TEST(720, test_ecc_rb(test_a0))
`OJV_TEST(739, test_ecc_rb_empty_behind_carry())
`OJV_TEST(721, test_read_wdog_bound())
`OJV_TEST(722, test_write_timeout())
`OJV_TEST(740, test_read_wdog_exact_bound())
`OJV_TEST(741, test_write_wdog_exact_bound())
`OJV_TEST(723, test_ecc_sd())
`OJV_TEST(724, test_ecc_oi(test_a0))
`OJV_TEST(725, test_bresp_log())
`OJV_TEST(726, test_elog_overflow())
`OJV_TEST(727, test_ce_saturate())
`OJV_TEST(728, test_random_ecc(test_a0))
`OJV_TEST(730, test_pm_w1_timeout_holds_overlap())
`OJV_TEST(731, test_pm_w3_timeout_b_never())
`OJV_TEST(732, test_pm_w4_late_error_b())
`OJV_TEST(733, test_pm_w6_suppressed_line_leaves())
`OJV_TEST(734, test_fence_after_timeout())
`OJV_TEST(735, test_reset_in_flight())
`OJV_TEST(736, test_reset_errors())
`OJV_TEST(737, test_reset_ecc_state())
`OJV_TEST(738, test_apb_during_traffic())
`OJV_TEST(19, test_perf(test_a0, test_a1))

// ---------------------------------------------------------------------------
// Cases from the gather model
// ---------------------------------------------------------------------------

typedef struct {
  int reg_num;
  int tag;
  longint unsigned at;
} pm_event_t;

bit pm_log = 0;
longint unsigned pm_cycle = 0;
pm_event_t pm_vrfw_log[$];
pm_event_t pm_vrfa_log[$];
pm_event_t pm_cpl_log[$];
pm_event_t pm_kill_log[$];

// Own cycle count, so that every logged port event uses one clock
always @(posedge clk) begin
  pm_cycle++;
  if (pm_log && rst_n) begin
    if (m_vrfw_valid) pm_vrfw_log.push_back('{reg_num: m_vrfw_reg, tag: -1, at: pm_cycle});
    if (m_vrfa_valid) pm_vrfa_log.push_back('{reg_num: m_vrfa_reg, tag: -1, at: pm_cycle});
    if (m_cpl_valid) pm_cpl_log.push_back('{reg_num: -1, tag: m_cpl_tag, at: pm_cycle});
    if (s_kill_valid) pm_kill_log.push_back('{reg_num: -1, tag: s_kill_tag, at: pm_cycle});
  end
end

function automatic void pm_log_start();
  pm_vrfw_log.delete();
  pm_vrfa_log.delete();
  pm_cpl_log.delete();
  pm_kill_log.delete();
  u_axi.ar_log.delete();
  u_axi.r_log.delete();
  u_axi.aw_log.delete();
  u_axi.b_log.delete();
  pm_log = 1;
  u_axi.log_events = 1;
endfunction

function automatic void pm_log_stop();
  pm_log = 0;
  u_axi.log_events = 0;
endfunction

function automatic longint unsigned pm_line(longint unsigned va, bit store = 0);
  longint unsigned pa;
  if (translate(va, store, pa) != TLB_OK) fail($sformatf("tb: address %h is not mapped", va));
  return pa >> 6;
endfunction

// Ordered reads go one at a time: every AR after the first comes no earlier
// than the R beats of all ARs before it
function automatic void pm_check_ordered_reads(string what);
  foreach (u_axi.ar_log[k]) begin
    int beats = 0;
    foreach (u_axi.r_log[j]) if (u_axi.r_log[j].at <= u_axi.ar_log[k].at) beats++;
    if (beats < k)
      fail($sformatf("%s: AR %0d (line %h) at cycle %0d with only %0d of the %0d earlier reads answered",
                     what, k, u_axi.ar_log[k].line << 6, u_axi.ar_log[k].at, beats, k));
  end
endfunction

function automatic longint unsigned pm_first_b(longint unsigned line);
  foreach (u_axi.b_log[n]) if (u_axi.b_log[n].line == line) return u_axi.b_log[n].at;
  return 0;
endfunction

function automatic void pm_check_no_ar_before(longint unsigned line, longint unsigned at,
                                              string what);
  foreach (u_axi.ar_log[n])
    if (u_axi.ar_log[n].line == line && u_axi.ar_log[n].at < at)
      fail($sformatf("%s: AR of line %h at cycle %0d, before the store's B at cycle %0d", what,
                     line << 6, u_axi.ar_log[n].at, at));
endfunction

task automatic pm_wait_ops_done(int limit, string what);
  int waited = 0;
  while (program_ops.size() != 0 || rob.size() != 0) begin
    @(posedge clk);
    if (++waited > limit)
      fail($sformatf("%s: %0d ops still held after %0d cycles", what, rob.size(), limit));
  end
endtask

task automatic pm_wait_accepted(int seq, int limit, string what);
  int waited = 0;
  int k = rob_find_seq(seq);
  while (k < 0 || !rob[k].accepted) begin
    @(posedge clk);
    if (++waited > limit) fail($sformatf("%s: not accepted within %0d cycles", what, limit));
    k = rob_find_seq(seq);
  end
endtask

// G1: an ordered gather whose first line times out; the next line's AR waits
// for the late beat, and the gather traps at the first line's lowest element
task automatic test_pm_g1_ordered_timeout_next_ar();
  bit slverr;
  list_models();
  redispatch_percent = 0;
  u_apb.write(12'h008, 32'd100, slverr);
  for (int round = 0; round < 8; round++) begin
    int ibytes = 1 << (round % 4);
    longint unsigned base = region_addr(PAGE * (2 + round) + 64 * $urandom_range(4));
    longint unsigned values[$];
    longint unsigned line_a;
    longint unsigned late_r = 0;
    wait_ops_done();
    drain();

    // Lines A A B B, or A B A B in the odd rounds
    for (int i = 0; i < 4; i++) begin
      int line = (round % 2) ? i % 2 : i / 2;
      values.push_back(longint'(line * 128 + 8 * $urandom_range(7)));
    end
    set_indices(24, ibytes, values);
    line_a = pm_line(base + values[0]);
    rd_timeout.delete();
    rd_timeout[line_a] = 400;
    pm_log_start();
    push(mk_list(0, 3, ibytes * 8, 64, 8, 0, 4, 0, 1, $urandom_range(1), $urandom_range(1), base,
                 0, 8, 24));
    drain();
    pm_log_stop();

    foreach (u_axi.r_log[n]) if (u_axi.r_log[n].line == line_a && late_r == 0)
      late_r = u_axi.r_log[n].at;
    if (late_r == 0) fail($sformatf("round %0d: no R beat for the timed-out line %h", round,
                                    line_a << 6));
    foreach (u_axi.ar_log[n])
      if (u_axi.ar_log[n].line != line_a && u_axi.ar_log[n].at < late_r)
        fail($sformatf("round %0d: AR of line %h at cycle %0d, before the late beat of line %h at %0d",
                       round, u_axi.ar_log[n].line << 6, u_axi.ar_log[n].at, line_a << 6, late_r));
    pm_check_ordered_reads($sformatf("round %0d", round));
    info($sformatf("round %0d: late beat at cycle %0d, %0d ARs", round, late_r,
                   u_axi.ar_log.size()));
  end
  rd_timeout.delete();
  u_apb.write(12'h008, 32'h1000, slverr);
endtask

// G2: ordered gather X is killed while its read of line A is held; ordered
// gather Y takes X's tag and may not raise its first AR before A's beat
task automatic test_pm_g2_ordered_kill_reuse();
  list_models();
  redispatch_percent = 0;
  for (int round = 0; round < 8; round++) begin
    longint unsigned base_x = region_addr(PAGE * (2 + round));
    longint unsigned base_y = base_x + 64'd1024;
    longint unsigned values[$];
    longint unsigned line_a;
    longint unsigned beat_a = 0;
    int x_seq, x_tag, y_seq, y_idx;
    bit seen;
    wait_ops_done();
    drain();

    // Both gathers read lines base+0 and base+128 of their own area
    for (int i = 0; i < 4; i++) values.push_back(longint'((i / 2) * 128 + 8 * i));
    set_indices(24, 8, values);
    line_a = pm_line(base_x + values[0]);
    rd_hold.delete();
    rd_hold[line_a] = 150 + 10 * round;
    pm_log_start();
    x_seq = seq_next;
    push(mk_list(0, 3, 64, 64, 8, 0, 4, 0, 1, 0, 0, base_x, 0, 8, 24));

    // Kill X a few cycles after the AR of A
    seen = 0;
    for (int w = 0; w < 500 && !seen; w++) begin
      @(posedge clk);
      foreach (u_axi.ar_log[n]) if (u_axi.ar_log[n].line == line_a) seen = 1;
    end
    if (!seen) fail($sformatf("round %0d: no AR of line %h from gather X", round, line_a << 6));
    repeat (round % 4) @(posedge clk);
    x_tag = rob[rob_find_seq(x_seq)].tag;
    kill_request_at  = 0;
    kill_request_seq = x_seq;
    while (kill_request_seq >= 0) @(posedge clk);
    y_seq = seq_next;
    push(mk_list(0, 3, 64, 64, 8, 0, 4, 0, 1, 0, 0, base_y, 0, 16, 24));
    pm_wait_accepted(y_seq, 200, $sformatf("round %0d: gather Y", round));
    y_idx = rob_find_seq(y_seq);
    if (rob[y_idx].tag != x_tag)
      fail($sformatf("tb: round %0d: gather Y has tag %0d, not the killed tag %0d", round,
                     rob[y_idx].tag, x_tag));
    drain();
    pm_log_stop();

    foreach (u_axi.r_log[n]) if (u_axi.r_log[n].line == line_a && beat_a == 0)
      beat_a = u_axi.r_log[n].at;
    if (beat_a == 0) fail($sformatf("round %0d: no beat for line %h", round, line_a << 6));
    foreach (u_axi.ar_log[n])
      if (u_axi.ar_log[n].line != line_a && u_axi.ar_log[n].at < beat_a)
        fail($sformatf("round %0d: AR of line %h at cycle %0d, before the beat of the killed gather's line %h at %0d",
                       round, u_axi.ar_log[n].line << 6, u_axi.ar_log[n].at, line_a << 6, beat_a));
    pm_check_ordered_reads($sformatf("round %0d", round));
  end
  rd_hold.delete();
endtask

// G3: a masked load checked behind an older store has its only active element
// on an unmapped page; it sends no AR and traps there
task automatic test_pm_g3_checked_fault_only_active();
  int eews[4] = '{8, 16, 32, 64};
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  redispatch_percent = 0;
  for (int round = 0; round < 8; round++) begin
    int eew = eews[round%4];
    int ebytes = eew / 8;
    int vmax = vlmax(eew, 8);
    int split = $urandom_range(1, vmax - 1);
    int active = $urandom_range(split, vmax - 1);
    longint unsigned page0 = REGION_VA + longint'((4 + 2 * round) * PAGE);
    longint unsigned page1 = page0 + PAGE;
    longint unsigned st_base = page0 + 64'd64 * longint'($urandom_range(8));
    vreg_t mask = '0;
    int ld_seq, ld_idx;
    wait_ops_done();
    drain();
    map_region(page0, 2);
    map_page(page1 >> 12, 0, 0, 0, 0, 0);
    wr_hold.delete();
    wr_hold[pm_line(st_base, 1)] = 200;
    mask[active] = 1;
    set_arch(0, mask);

    pm_log_start();
    push(mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, st_base, 16));
    ld_seq = seq_next + 1;
    push(mk_op(0, UMOP_NORMAL, eew, eew, 8, vmax, 0, 0, round % 2, round / 2 % 2,
               page1 - longint'(split * ebytes), 8));
    pm_wait_accepted(ld_seq, 300, $sformatf("round %0d: load", round));
    if (pm_first_b(pm_line(st_base, 1)) != 0)
      fail($sformatf("tb: round %0d: the store's B came before the load was accepted", round));
    drain();
    pm_log_stop();

    if (u_axi.ar_log.size() != 0)
      fail($sformatf("round %0d: %0d ARs (the first for line %h at cycle %0d), expected none because every active element of the load is on a faulting page",
                     round, u_axi.ar_log.size(), u_axi.ar_log[0].line << 6, u_axi.ar_log[0].at));
    if (traps != round + 1)
      fail($sformatf("round %0d: the load did not trap (%0d traps so far)", round, traps));
    info($sformatf("round %0d: eew %0d, split %0d, active element %0d", round, eew, split, active));
  end
  wr_hold.delete();
endtask

// G5: a gather faults in translation while its other lines are held; a
// tail-agnostic unit-stride load runs its pass and fill before the restore
task automatic test_pm_g5_restore_with_fill();
  longint unsigned hole = REGION_VA + 12 * PAGE;
  list_models();
  map_page(hole >> 12, 0, 0, 0, 0, 0);
  redispatch_percent = 0;
  for (int round = 0; round < 12; round++) begin
    longint unsigned base = REGION_VA + 10 * PAGE + 64'd512;
    longint unsigned ld_base = region_addr(PAGE * (2 + round % 6) + 8 * $urandom_range(200));
    longint unsigned values[$];
    int fault = 2 + round % 4;
    int x_seq;
    bit x_done;
    op_t ld;
    wait_ops_done();
    drain();

    // Elements below the fault on two lines whose beats are held
    for (int i = 0; i < 8; i++) values.push_back(longint'((i % 2) * 64 + 8 * (i / 2)));
    values[fault] = hole - base + 64'd8 * longint'($urandom_range(7));
    set_indices(24, 8, values);
    rd_hold.delete();
    rd_hold[pm_line(base)] = 20 + 15 * (round % 4);
    rd_hold[pm_line(base + 64)] = 30 + 10 * (round % 3);

    x_seq = seq_next;
    push(mk_list(0, 1, 64, 64, 8, 0, 8, 0, 1, round % 2, 0, base, 0, 8, 24));
    ld = mk_op(0, UMOP_NORMAL, 32, 32, 8, $urandom_range(1, 15), 0, 1, 1, 0, ld_base, 16);
    push(ld);
    if (round % 3 == 2) push(mk_op(0, UMOP_NORMAL, 64, 64, 8, 3, 0, 1, 1, 1, ld_base + 64'd256, 0));
    x_done = 0;
    for (int w = 0; w < 2000 && !x_done; w++) begin
      int k;
      @(posedge clk);
      k = rob_find_seq(x_seq);
      x_done = k < 0 || rob[k].completed;
    end
    if (!x_done) fail($sformatf("round %0d: the trapping gather did not complete within 2000 cycles",
                                round));
    pm_wait_ops_done(2000, $sformatf("round %0d", round));
  end
  rd_hold.delete();
endtask

// A trapping gather asks for its restore while the AGU still works on the
// LMUL-8 loads behind it. The request must stay up until the AGU takes it.
task automatic test_restore_behind_busy_agu();
  longint unsigned hole = REGION_VA + 12 * PAGE;
  list_models();
  map_page(hole >> 12, 0, 0, 0, 0, 0);
  redispatch_percent = 0;
  for (int round = 0; round < 8; round++) begin
    longint unsigned base = REGION_VA + 10 * PAGE + 64'd512;
    longint unsigned values[$];
    int fault = 2 + round % 4;
    int x_seq;
    bit x_done;
    wait_ops_done();
    drain();

    // Elements below the fault on two lines whose beats are held
    for (int i = 0; i < 8; i++) values.push_back(longint'((i % 2) * 64 + 8 * (i / 2)));
    values[fault] = hole - base + 64'd8 * longint'($urandom_range(7));
    set_indices(24, 8, values);
    rd_hold.delete();
    rd_hold[pm_line(base)] = 30 + 10 * round;
    rd_hold[pm_line(base + 64)] = 35 + 10 * round;

    // Twelve loads of eight lines each keep the AGU busy for about 100 cycles
    x_seq = seq_next;
    push(mk_list(0, 1, 64, 64, 8, 0, 8, 0, 1, round % 2, 0, base, 0, 8, 24));
    for (int n = 0; n < 12; n++)
      push(mk_op(0, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 1, 0, region_addr(PAGE * (2 + n % 6)),
                 16));
    x_done = 0;
    for (int w = 0; w < 3000 && !x_done; w++) begin
      int k;
      @(negedge clk);
      k = rob_find_seq(x_seq);
      x_done = k < 0 || rob[k].completed;
    end
    if (!x_done) fail($sformatf("round %0d: the trapping gather did not complete within 3000 cycles",
                                round));
    pm_wait_ops_done(5000, $sformatf("round %0d", round));
    if (traps != round + 1) fail($sformatf("round %0d: the gather did not trap", round));
  end
  rd_hold.delete();
endtask

// G6: a gather completes without a trap and commits; a unit-stride load takes
// its tag and traps. The load must not read the gather's old group.
task automatic test_pm_g6_restore_info_cleared();
  longint unsigned hole = REGION_VA + 14 * PAGE;
  list_models();
  map_page(hole >> 12, 0, 0, 0, 0, 0);
  redispatch_percent = 0;
  for (int round = 0; round < 8; round++) begin
    longint unsigned base = region_addr(PAGE * (2 + round));
    longint unsigned values[$];
    int g_seq, u_seq, u_idx, g_tag, g_vdold;
    longint unsigned u_from, u_to;
    int split = 1 + $urandom_range(6);
    op_t u;
    wait_ops_done();
    drain();
    for (int i = 0; i < 8; i++) values.push_back(longint'(8 * $urandom_range(400)));
    set_indices(24, 8, values);

    pm_log_start();
    g_seq = seq_next;
    push(mk_list(0, 1 + 2 * (round % 2), 64, 64, 8, 0, 8, 0, 1, 0, 0, base, 0, 8, 24));
    pm_wait_accepted(g_seq, 300, $sformatf("round %0d: gather", round));
    g_tag = rob[rob_find_seq(g_seq)].tag;
    g_vdold = rob[rob_find_seq(g_seq)].op.vdold;

    // The load waits for the gather's commit, so it takes the gather's tag
    u_seq = seq_next;
    u = mk_op(0, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, round % 2, 0, hole - longint'(8 * split),
              8 + (round % 2) * 8);
    push(u, -1, 1);
    pm_wait_accepted(u_seq, 3000, $sformatf("round %0d: unit-stride load", round));
    u_idx = rob_find_seq(u_seq);
    if (rob[u_idx].tag != g_tag)
      fail($sformatf("tb: round %0d: the load has tag %0d, not the gather's tag %0d", round,
                     rob[u_idx].tag, g_tag));
    u_from = pm_cycle;
    wait_ops_done();
    u_to = pm_cycle;
    drain();
    pm_log_stop();

    if (traps != round + 1) fail($sformatf("round %0d: the load did not trap", round));
    foreach (pm_vrfa_log[n])
      if (pm_vrfa_log[n].at >= u_from && pm_vrfa_log[n].at <= u_to &&
          pm_vrfa_log[n].reg_num == g_vdold)
        fail($sformatf("round %0d: port-A read of p%0d, the committed gather's old group, at cycle %0d while the unit-stride load with its tag was held",
                       round, g_vdold, pm_vrfa_log[n].at));
  end
endtask

// G7: a gather of two registers traps; no write to its group may follow its
// completion
task automatic test_pm_g7_cpl_after_restore_write();
  longint unsigned hole = REGION_VA + 16 * PAGE;
  list_models();
  map_page(hole >> 12, 0, 0, 0, 0, 0);
  redispatch_percent = 0;
  for (int round = 0; round < 8; round++) begin
    longint unsigned base = REGION_VA + 15 * PAGE + 64'd1024;
    longint unsigned values[$];
    int fault = 1 + round % 6;
    int x_seq, x_tag, vd;
    longint unsigned cpl_at = 0;
    op_t x;
    wait_ops_done();
    drain();

    // Elements 0 to 7 except the fault on one line, so that elements above
    // the fault are loaded before the restore; 8 to 15 on a second line
    for (int i = 0; i < 16; i++) values.push_back(longint'((i / 8) * 256 + 8 * (i % 8)));
    values[fault] = hole - base + 64'd8 * longint'(fault);
    set_indices(24, 8, values);
    x = mk_list(0, 1 + 2 * (round % 2), 64, 64, 16, 0, 16, 0, 1, round / 2 % 2, 0, base, 0, 8, 24);
    pm_log_start();
    x_seq = seq_next;
    push(x);
    pm_wait_accepted(x_seq, 300, $sformatf("round %0d: gather", round));
    x_tag = rob[rob_find_seq(x_seq)].tag;
    vd = rob[rob_find_seq(x_seq)].op.vd;
    drain();
    pm_log_stop();

    foreach (pm_cpl_log[n]) if (pm_cpl_log[n].tag == x_tag && cpl_at == 0) cpl_at = pm_cpl_log[n].at;
    if (cpl_at == 0) fail($sformatf("round %0d: no completion of the gather", round));
    foreach (pm_vrfw_log[n])
      if (pm_vrfw_log[n].reg_num >= vd && pm_vrfw_log[n].reg_num < vd + 2 &&
          pm_vrfw_log[n].at > cpl_at)
        fail($sformatf("round %0d: write of p%0d at cycle %0d, after the gather's completion at cycle %0d",
                       round, pm_vrfw_log[n].reg_num, pm_vrfw_log[n].at, cpl_at));
    info($sformatf("round %0d: fault at element %0d, completion at cycle %0d", round, fault,
                   cpl_at));
  end
endtask

// G8: a trapping gather is killed once its restore has started (first port-A
// read of its old group); a new gather takes its tag at once
task automatic test_pm_g8_killed_restore_reuse();
  longint unsigned hole = REGION_VA + 18 * PAGE;
  list_models();
  map_page(hole >> 12, 0, 0, 0, 0, 0);
  redispatch_percent = 0;
  for (int round = 0; round < 12; round++) begin
    longint unsigned base = REGION_VA + 17 * PAGE + 64'd256;
    longint unsigned values[$];
    int fault = 2 + round % 5;
    int x_seq, x_idx, x_tag, x_vd, x_vdold, y_seq, y_idx, y_vd;
    longint unsigned kill_at = 0;
    bit started;
    wait_ops_done();
    drain();
    for (int i = 0; i < 64; i++) values.push_back(longint'(8 * $urandom_range(200)));
    values[fault] = hole - base;
    set_indices(24, 8, values);

    pm_log_start();
    commit_hold = 1;
    x_seq = seq_next;
    push(mk_list(0, 1, 64, 64, 64, 0, 64, 0, 1, 0, 0, base, 0, 8, 24));
    pm_wait_accepted(x_seq, 300, $sformatf("round %0d: gather X", round));
    x_idx = rob_find_seq(x_seq);
    x_tag = rob[x_idx].tag;
    x_vd = rob[x_idx].op.vd;
    x_vdold = rob[x_idx].op.vdold;

    started = 0;
    for (int w = 0; w < 3000 && !started; w++) begin
      @(posedge clk);
      if (m_vrfa_valid && m_vrfa_reg >= x_vdold && m_vrfa_reg < x_vdold + 8) started = 1;
    end
    if (!started)
      fail($sformatf("round %0d: no port-A read of the old group p%0d of the trapping gather",
                     round, x_vdold));
    kill_request_at  = now + longint'(round % 6);
    kill_request_seq = x_seq;
    while (kill_request_seq >= 0) @(posedge clk);
    commit_hold = 0;
    y_seq = seq_next;
    push(mk_list(0, 1, 64, 64, 8, 0, 8, 0, 1, round % 2, 0, base - 64'd4096, 0, 16, 24));
    pm_wait_accepted(y_seq, 200, $sformatf("round %0d: gather Y", round));
    y_idx = rob_find_seq(y_seq);
    y_vd = rob[y_idx].op.vd;
    if (rob[y_idx].tag != x_tag)
      fail($sformatf("tb: round %0d: gather Y has tag %0d, not the killed tag %0d", round,
                     rob[y_idx].tag, x_tag));
    drain();
    pm_log_stop();
    kill_request_at = 0;

    foreach (pm_kill_log[n]) if (pm_kill_log[n].tag == x_tag && kill_at == 0)
      kill_at = pm_kill_log[n].at;
    if (kill_at == 0) fail($sformatf("tb: round %0d: no kill of tag %0d seen", round, x_tag));
    foreach (pm_vrfw_log[n])
      if (pm_vrfw_log[n].at > kill_at && pm_vrfw_log[n].reg_num >= x_vd &&
          pm_vrfw_log[n].reg_num < x_vd + 8 &&
          !(pm_vrfw_log[n].reg_num >= y_vd && pm_vrfw_log[n].reg_num < y_vd + 1))
        fail($sformatf("round %0d: write of p%0d at cycle %0d, in the killed gather's group after the kill at cycle %0d",
                       round, pm_vrfw_log[n].reg_num, pm_vrfw_log[n].at, kill_at));
    info($sformatf("round %0d: kill at cycle %0d, %0d cycles after the first old-group read",
                   round, kill_at, round % 6));
  end
endtask

// G9: a one-line list load is killed around the cycle of its only beat, and a
// new list load takes its tag at once
task automatic test_pm_g9_list_beat_in_kill_window();
  longint unsigned values[$];
  list_models();
  u_axi.rd_min_latency = 40;
  u_axi.rd_max_latency = 60;
  redispatch_percent = 0;
  for (int i = 0; i < 8; i++) values.push_back(longint'(8 * ((i * 3) % 8)));
  set_indices(24, 8, values);
  for (int n = 0; n < 24; n++) begin
    longint unsigned base_x = region_addr(64 * $urandom_range(REGION_PAGES * PAGE / 64 - 40));
    longint unsigned base_y = base_x + 64'd1024;
    longint unsigned due = 0;
    longint unsigned kill_at;
    int x_seq, x_tag, y_seq, y_idx, waited, cpls;
    op_t x, y;
    wait_ops_done();

    // Strided, indexed or two-field segment load of exactly one line
    case (n % 3)
      0: x = mk_list(0, 2, 64, 64, 8, 0, 8, 0, 1, 0, 0, base_x, 8, 8, 24);
      1: x = mk_list(0, 1, 64, 64, 8, 0, 8, 0, 1, 0, 0, base_x, 0, 8, 24);
      default: x = mk_list(0, 0, 32, 32, 8, 1, 8, 0, 1, 0, 0, base_x, 0, 8, 24);
    endcase
    y = x;
    y.base = base_y;
    y.avd = 16;
    x_seq = seq_next;
    push(x);
    wait_reads(1, 500, "one-line list load");
    for (int i = 0; i < 64; i++) if (u_axi.reads[i].busy) due = u_axi.reads[i].due;
    if (u_axi.reads_outstanding != 1)
      fail($sformatf("the one-line list load has %0d reads outstanding", u_axi.reads_outstanding));

    // Offsets -1 to +2 around the beat. The load is not committed meanwhile,
    // so a completion before a late kill is still killed.
    pm_log_start();
    commit_hold = 1;
    x_tag = rob[rob_find_seq(x_seq)].tag;
    kill_request_at  = due + longint'(n % 4) - 1;
    kill_request_seq = x_seq;
    waited = 0;
    while (kill_request_seq >= 0) begin
      @(posedge clk);
      if (++waited > 200) fail("tb: the kill of the list load was not sent");
    end
    commit_hold = 0;
    y_seq = seq_next;
    push(y);
    pm_wait_accepted(y_seq, 20, "the new list load");
    y_idx = rob_find_seq(y_seq);
    if (rob[y_idx].tag != x_tag)
      fail($sformatf("tb: the new list load has tag %0d, not the killed tag %0d", rob[y_idx].tag,
                     x_tag));
    wait_ops_done();
    pm_log_stop();
    kill_at = 0;
    foreach (pm_kill_log[k]) if (pm_kill_log[k].tag == x_tag && kill_at == 0)
      kill_at = pm_kill_log[k].at;
    cpls = 0;
    // The killed load may still complete in the kill cycle, where the core drops it
    foreach (pm_cpl_log[k]) if (pm_cpl_log[k].tag == x_tag && pm_cpl_log[k].at > kill_at) cpls++;
    if (kill_at == 0) fail($sformatf("tb: no kill of tag %0d seen", x_tag));
    if (cpls != 1)
      fail($sformatf("%0d completions of tag %0d after the kill cycle, expected only the new load's",
                     cpls, x_tag));
  end
  kill_request_at = 0;
endtask

// G10: a list load waits behind an older store S0 while a store S2, younger
// than the load, takes the op-table entry that store S1 has just left
task automatic test_pm_g10_younger_store_no_hold();
  list_models();
  redispatch_percent = 0;
  for (int round = 0; round < 8; round++) begin
    longint unsigned area = region_addr(PAGE * (2 + round));
    longint unsigned values[$];
    longint unsigned line_s0, line_s1;
    int l_seq, s2_seq, waited;
    bit b_seen;
    wait_ops_done();
    drain();
    for (int i = 0; i < 8; i++) values.push_back(longint'(2048 + 64 * i + 8 * $urandom_range(7)));
    set_indices(24, 8, values);
    line_s0 = pm_line(area, 1);
    line_s1 = pm_line(area + 64'd512, 1);
    wr_hold.delete();
    wr_hold[line_s0] = 300;
    wr_hold[line_s1] = 5;

    // Short loads ahead shift the entries that S0, S1, the load and S2 take
    pm_log_start();
    for (int n = 0; n < round % 4; n++)
      push(mk_op(0, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, area + 64'd1024 + 64'd64 * n, 16));
    push(mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, area, 0));
    push(mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, area + 64'd512, 1));
    l_seq = seq_next + round % 4 + 2;
    push(mk_list(0, 1 + 2 * (round / 4), 64, 64, 8, 0, 8, 0, 1, 0, 0, area, 0, 8, 24));

    // S2 comes once S1's B is back
    b_seen = 0;
    for (int w = 0; w < 2000 && !b_seen; w++) begin
      @(posedge clk);
      b_seen = pm_first_b(line_s1) != 0;
    end
    if (!b_seen) fail($sformatf("round %0d: no B for store S1", round));
    repeat (2 + round % 3) @(posedge clk);
    s2_seq = seq_next;
    push(mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, area + 64'd3072, 2));

    waited = 0;
    while (rob_find_seq(l_seq) >= 0 && !rob[rob_find_seq(l_seq)].completed) begin
      @(posedge clk);
      if (++waited > 1500)
        fail($sformatf("round %0d: the list load did not complete within 1500 cycles of S1's B (a younger store holds it)",
                       round));
    end
    drain();
    pm_log_stop();
    info($sformatf("round %0d: B of S1 at cycle %0d, B of S0 at cycle %0d, list load done", round,
                   pm_first_b(line_s1), pm_first_b(line_s0)));
  end
  wr_hold.delete();
endtask

// G11: a committed vse64 to line A has its B held; a younger list load of A
// sends no AR for A before that B and returns the store's data
task automatic test_pm_g11_list_waits_committed_store();
  list_models();
  redispatch_percent = 0;
  for (int round = 0; round < 8; round++) begin
    longint unsigned area = region_addr(PAGE * (2 + round) + 64 * $urandom_range(16));
    longint unsigned values[$];
    longint unsigned line_a, b_at;
    int kind = round % 4;
    op_t ld;
    wait_ops_done();
    drain();
    for (int i = 0; i < 8; i++) values.push_back(longint'(((i * 5) % 3) * 64 + 8 * (i % 8)));
    set_indices(24, 8, values);
    set_arch(16, random_vreg());
    line_a = pm_line(area, 1);
    wr_hold.delete();
    wr_hold[line_a] = 150;

    case (kind)
      0: ld = mk_list(0, 1, 64, 64, 8, 0, 8, 0, 1, 0, 0, area, 0, 8, 24);
      1: ld = mk_list(0, 3, 64, 64, 8, 0, 8, 0, 1, 0, 0, area, 0, 8, 24);
      2: ld = mk_list(0, 2, 32, 32, 8, 0, 16, 0, 1, 0, 0, area + 64'd4, 24, 8, 24);
      default: ld = mk_list(0, 0, 16, 16, 8, 2, 24, 0, 1, 0, 0, area + 64'd2, 0, 8, 24);
    endcase
    pm_log_start();
    push(mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, area, 16));
    push(ld);
    drain();
    pm_log_stop();

    b_at = pm_first_b(line_a);
    if (b_at == 0) fail($sformatf("round %0d: no B for the store's line %h", round, line_a << 6));
    pm_check_no_ar_before(line_a, b_at, $sformatf("round %0d", round));
    info($sformatf("round %0d: B of line %h at cycle %0d", round, line_a << 6, b_at));
  end
  wr_hold.delete();
endtask

// ---------------------------------------------------------------------------
// SECDED, watchdogs and write errors
// ---------------------------------------------------------------------------

task automatic ecc_setup(bit list_kinds);
  if (list_kinds) list_models();
  else begin
    map_region(REGION_VA, REGION_PAGES);
    quick_models();
  end
  redispatch_percent = 0;
  inj_clear();
  rb_dbe.delete();
  errors_clear();
  reg_wr(REG_IRQ_ENABLE, 32'h7);
endtask

// Between rounds: nothing in flight, log, status and counters empty
task automatic ecc_round_start();
  wait_ops_done();
  drain();
  inj_clear();
  rb_dbe.delete();
  errors_clear();
endtask

function automatic void set_granule(ref bit [7:0] map[longint unsigned], input longint unsigned key,
                                    input int g);
  bit [7:0] v = map.exists(key) ? map[key] : 8'h0;
  v[g] = 1;
  map[key] = v;
endfunction

// Granules of the reassembly lines that the active elements of a load use
function automatic void used_granules(op_t op, output bit [7:0] used[longint unsigned]);
  dec_t d = decode(op);
  vreg_t idx[8];
  used.delete();
  gather_arch(op.avs2, d.idx_regs, idx);
  for (int i = op.vstart; i < d.evl; i++) begin
    if (!elem_active(op, d, ref_arch[0], i)) continue;
    for (int f = 0; f < d.nfields; f++)
      for (int b = 0; b < d.ebytes; b++) begin
        longint unsigned pa;
        if (translate(elem_va(op, d, idx, i, f) + longint'(b), 0, pa) == TLB_OK)
          set_granule(used, pa >> 6, int'(pa[5:3]));
      end
  end
endfunction

task automatic expect_status(logic [31:0] want, string what);
  logic [31:0] data;
  reg_rd(REG_IRQ_STATUS, data);
  if (data[2:0] != want[2:0])
    fail($sformatf("%s: IRQ_STATUS = %h, expected %h", what, data, want));
  @(posedge clk);
  if (irq != (want[2:0] != 0))
    fail($sformatf("%s: irq = %0d with IRQ_STATUS %h and every enable set", what, irq, data));
endtask

// Load for the reassembly tests: unit-stride (kind 0), segment (1) or gather (2)
function automatic op_t ecc_load_op(int kind);
  int eews[4] = '{8, 16, 32, 64};
  int eew = eews[$urandom_range(3)];
  op_t op;
  dec_t d;
  if (kind == 0) begin
    int lmul8 = 8 << $urandom_range(3);
    longint unsigned base = region_addr($urandom_range(REGION_PAGES * PAGE - 600));
    op = us_op(0, eew, eew, lmul8, $urandom_range(1), $urandom_range(1), $urandom_range(1), base);
    if ($urandom_range(1)) op.vl = vlmax(eew, lmul8);
    if ($urandom_range(3) == 0) op.umop = UMOP_FOF;
    return op;
  end
  for (int attempt = 0; attempt < 50; attempt++) begin
    int sew = (kind == 2) ? eews[$urandom_range(3)] : eew;
    int lmul8 = 8 << $urandom_range(1);
    int nf = (kind == 1) ? $urandom_range(1, 7) : 0;
    int mop = (kind == 1) ? 2 * $urandom_range(1) : 1 + 2 * $urandom_range(1);
    longint unsigned base = region_addr(PAGE * (1 + $urandom_range(4)) + $urandom_range(255));
    op = mk_list(0, mop, (kind == 2) ? 64 : eew, sew, lmul8, nf, 1, 0, $urandom_range(1),
                 $urandom_range(1), $urandom_range(1), base,
                 longint'((nf + 1) * eew / 8 + $urandom_range(40)), 0, 24);
    d = decode(op);
    if (d.legal && d.group_regs <= 8 && d.idx_regs <= 8) break;
  end
  op.vl = $urandom_range(1) ? vlmax(8 << op.vtype[4:3], lmul_eighths(op.vtype[2:0])) :
      $urandom_range(1, vlmax(8 << op.vtype[4:3], lmul_eighths(op.vtype[2:0])));
  if (op.vl > 64) op.vl = 64;
  op.avd = pick_list_avd(d.rpf, d.group_regs, !op.vm);
  return op;
endfunction

// Reassembly buffer: single errors are counted exactly and change nothing; a
// double error in a used granule traps with cause 19 and logs cause 7 with the
// line and read ID; a double error in an unused granule changes nothing
task automatic test_ecc_rb(int kind);
  ecc_setup(kind != 0);
  inj_check_bits = 1;
  for (int round = 0; round < 30; round++) begin
    int mode = round % 3;
    op_t op;
    dec_t d;
    vreg_t idx[8];
    bit [7:0] used[longint unsigned];
    longint unsigned lines[$];
    longint unsigned target = 0;
    elog_t entries[$];
    int dropped, rb, sd, oi, hits;
    ecc_round_start();
    set_arch(0, random_vreg());
    if (kind == 2) begin
      longint unsigned values[$];
      for (int i = 0; i < 64; i++) values.push_back(longint'($urandom_range(3 * PAGE)));
      set_indices(24, 8, values);
    end
    op = ecc_load_op(kind);
    d  = decode(op);
    used_granules(op, used);
    foreach (used[l]) lines.push_back(l);
    if (lines.size() == 0) mode = 0;

    if (mode == 0) begin
      inj_kth[ECC_RB] = 0;
      inj_granules[ECC_RB] = 8'($urandom_range(1, 255));
      inj_rate_per_mille[ECC_RB] = 400;
    end else if (mode == 1) begin
      // A byte of a random active element
      int e, f, b;
      longint unsigned pa;
      gather_arch(op.avs2, d.idx_regs, idx);
      do e = $urandom_range(op.vstart, d.evl - 1); while (!elem_active(op, d, ref_arch[0], e));
      f = $urandom_range(d.nfields - 1);
      b = $urandom_range(d.ebytes - 1);
      void'(translate(elem_va(op, d, idx, e, f) + longint'(b), 0, pa));
      target = pa >> 6;
      set_granule(rb_dbe, target, int'(pa[5:3]));
      if ($urandom_range(3) == 0) set_granule(rb_dbe, target, $urandom_range(7));
    end else begin
      longint unsigned spare[$];
      foreach (lines[k]) if (used[lines[k]] != 8'hFF) spare.push_back(lines[k]);
      if (spare.size() == 0) mode = 0;
      else begin
        int g;
        target = spare[$urandom_range(spare.size()-1)];
        do g = $urandom_range(7); while (used[target][g]);
        set_granule(rb_dbe, target, g);
      end
    end
    push(op);
    wait_ops_done();
    drain();

    ce_read(rb, sd, oi);
    elog_drain(entries, dropped);
    if (rb != inj_sbe_granules[ECC_RB])
      fail($sformatf("round %0d: CE_RB = %0d after %0d corrected granules (%s)", round, rb,
                     inj_sbe_granules[ECC_RB], op_str(op)));
    hits = 0;
    foreach (inj_log[k]) if (inj_log[k].array == ECC_RB && inj_log[k].dbe != 0) hits++;
    if (mode == 1) begin
      if (entries.size() + dropped == 0 || entries.size() + dropped > hits)
        fail($sformatf("round %0d: %0d log entries and %0d dropped for %0d bad beats of line %h:%s",
                       round, entries.size(), dropped, hits, target << 6, elog_str(entries)));
      foreach (entries[k]) begin
        bit known_id = 0;
        foreach (inj_log[j])
          if (inj_log[j].array == ECC_RB && inj_log[j].dbe != 0 && inj_log[j].addr == entries[k].id)
            known_id = 1;
        if (entries[k].cause != 7 || entries[k].addr != target << 6 || !entries[k].id_valid ||
            !known_id)
          fail($sformatf("round %0d: log%s, expected cause 7 at %h with a read ID of that line",
                         round, elog_str(entries), target << 6));
      end
      expect_status(32'h4, $sformatf("round %0d", round));
    end else begin
      if (entries.size() != 0)
        fail($sformatf("round %0d (%s): log%s, expected none", round,
                       mode == 0 ? "single errors" : "unused granule", elog_str(entries)));
      if (mode == 2 && hits == 0)
        fail($sformatf("round %0d: line %h was not read", round, target << 6));
      expect_status(32'h0, $sformatf("round %0d", round));
    end
  end
  inj_clear();
  rb_dbe.delete();
endtask

// A misaligned load leaves its first line in the carry register. The one line
// of a second load comes back in the next cycle, with a double-bit error in the
// granule of its first element, so nothing of it is written. That load must
// still trap.
task automatic test_ecc_rb_empty_behind_carry();
  ecc_setup(0);
  for (int round = 0; round < 8; round++) begin
    int offset_a = 1 + $urandom_range(62);
    int granule = 1 + round % 7;
    int vl_b = 1 + $urandom_range(7);
    longint unsigned base_a = region_addr(PAGE * (1 + round % 4) + 128 * $urandom_range(8) +
                                          offset_a);
    longint unsigned base_b = region_addr(PAGE * (6 + round % 4) + 128 * $urandom_range(8) +
                                          8 * granule);
    longint unsigned line_a0 = pm_line(base_a);
    longint unsigned line_a1 = pm_line(base_a + 64);
    longint unsigned line_b = pm_line(base_b);
    longint unsigned at_a0 = 0, at_a1 = 0, at_b = 0;
    bit timed = 0;
    int traps_before;
    elog_t entries[$];
    int dropped;
    ecc_round_start();
    set_arch(0, random_vreg());
    set_granule(rb_dbe, line_b, granule);
    rd_hold.delete();
    rd_hold[line_a0] = 60;
    rd_hold[line_b] = 60;
    rd_hold[line_a1] = 150;

    traps_before = traps;
    pm_log_start();
    push(mk_op(0, UMOP_NORMAL, 8, 8, 8, 64, 0, 1, 0, 0, base_a, 16));
    push(mk_op(0, UMOP_NORMAL, 8, 8, 8, vl_b, 0, 1, 0, 0, base_b, 24));

    // Once both reads are out, B's beat is due one cycle after A's first
    for (int w = 0; w < 500 && !timed; w++) begin
      int id_a0 = -1, id_b = -1;
      @(negedge clk);
      for (int i = 0; i < 64; i++) begin
        if (u_axi.reads[i].busy && u_axi.reads[i].line == line_a0) id_a0 = i;
        if (u_axi.reads[i].busy && u_axi.reads[i].line == line_b) id_b = i;
      end
      if (id_a0 >= 0 && id_b >= 0) begin
        u_axi.reads[id_b].due = u_axi.reads[id_a0].due + 1;
        timed = 1;
      end
    end
    if (!timed) fail($sformatf("round %0d: the reads of both loads did not go out", round));
    pm_wait_ops_done(2000, $sformatf("round %0d", round));
    pm_log_stop();

    foreach (u_axi.r_log[k]) begin
      if (u_axi.r_log[k].line == line_a0) at_a0 = u_axi.r_log[k].at;
      if (u_axi.r_log[k].line == line_a1) at_a1 = u_axi.r_log[k].at;
      if (u_axi.r_log[k].line == line_b) at_b = u_axi.r_log[k].at;
    end
    if (!(at_a0 != 0 && at_b == at_a0 + 1 && at_a1 > at_b))
      fail($sformatf("round %0d: beats at %0d (A first), %0d (B), %0d (A second)", round, at_a0,
                     at_b, at_a1));
    if (traps != traps_before + 1)
      fail($sformatf("round %0d: %0d traps, expected the one of B", round, traps - traps_before));
    drain();
    elog_drain(entries, dropped);
    if (entries.size() != 1 || entries[0].cause != 7 || entries[0].addr != line_b << 6)
      fail($sformatf("round %0d: log%s, expected cause 7 at %h", round, elog_str(entries),
                     line_b << 6));
  end
  rd_hold.delete();
  inj_clear();
  rb_dbe.delete();
endtask

// Read watchdog: a beat within RD_WDOG cycles never times out, one past
// L + L/4 + 8 is an access fault; with RD_WDOG = 0 nothing times out
task automatic test_read_wdog_bound();
  int eews[4] = '{8, 16, 32, 64};
  ecc_setup(0);
  for (int round = 0; round < 16; round++) begin
    int limit = (round % 4 == 3) ? 0 : 32 + $urandom_range(200);
    int eew = eews[round%4];
    longint unsigned base = region_addr($urandom_range(REGION_PAGES * PAGE - 1200));
    longint unsigned pa;
    op_t op = us_op(0, eew, eew, 64, $urandom_range(1), $urandom_range(1), $urandom_range(1),
                    base);
    elog_t entries[$];
    int dropped;
    ecc_round_start();
    set_arch(0, random_vreg());
    reg_wr(REG_RD_WDOG, 32'(limit));
    op.vl = vlmax(eew, 64);
    if (round % 5 == 4) op.umop = UMOP_FOF;
    void'(translate(base + longint'($urandom_range(op.vl * eew / 8 - 1)), 0, pa));
    rd_hold.delete();
    rd_timeout.delete();
    if (limit == 0) rd_hold[pa>>6] = 700;
    else if (round % 2) rd_timeout[pa>>6] = limit + limit / 4 + 8 + 2;
    else rd_hold[pa>>6] = limit - 16;
    push(op);
    push(us_op(0, eew, eew, 8, 1, 0, 0, base + 64'd600));
    wait_ops_done();
    drain();
    elog_drain(entries, dropped);
    if (entries.size() != 0) fail($sformatf("round %0d: log%s after a read timeout", round,
                                            elog_str(entries)));
  end
  rd_hold.delete();
  rd_timeout.delete();
  reg_wr(REG_RD_WDOG, 32'h1000);
endtask

// Write watchdog: a late B logs cause 3 with line and AWID, the store leaves
// the op table (a younger strided load of other lines completes before the late
// B), and a later store to the same bytes waits for the late B
task automatic test_write_timeout();
  ecc_setup(1);
  for (int round = 0; round < 6; round++) begin
    int limit = 64 + $urandom_range(100);
    int bound = limit + limit / 4 + 8;
    longint unsigned base = region_addr(PAGE * (2 + round) + 64 * $urandom_range(8));
    longint unsigned pa, target;
    int aw_id = -1;
    longint unsigned aw_at = 0, late_b = 0, load_done = 0;
    int load_seq;
    bit load_seen = 0;
    op_t first = mk_op(1, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 0, 0, base, 8);
    op_t second = mk_op(1, UMOP_NORMAL, 64, 64, 16, 16, 0, 1, 0, 0, base, 16);
    op_t load = mk_list(0, 2, 64, 64, 8, 0, 8, 0, 1, 0, 0, base + 64'd8192, 64'd200, 0, 24);
    logic [31:0] status;
    elog_t entries[$];
    int dropped;
    ecc_round_start();
    reg_wr(REG_WR_WDOG, 32'(limit));
    for (int r = 8; r < 16; r++) set_arch(r, random_vreg());
    load.avd = 24;
    void'(translate(base + 64'd64 * $urandom_range(1), 1, pa));
    target = pa >> 6;
    wr_hold[target] = bound + 300;
    aw_events.delete();
    b_events.delete();
    push(first);
    load_seq = seq_next + 1;
    push(load);
    while (aw_id < 0) begin
      @(posedge clk);
      foreach (aw_events[k]) if (aw_events[k].line == target) begin
        aw_id = aw_events[k].id;
        aw_at = aw_events[k].at;
      end
    end
    wr_hold.delete(target);
    push(second);

    // The log entry comes within the bound, and the younger load finishes first
    while (now < aw_at + longint'(bound) + 4) @(posedge clk);
    reg_rd(REG_ELOG_STATUS, status);
    if (status[2:0] != 1)
      fail($sformatf("round %0d: ELOG_STATUS = %h %0d cycles after the AW of the held write",
                     round, status, now - aw_at));
    while (late_b == 0) begin
      int k = rob_find_seq(load_seq);
      if (k >= 0) load_seen = 1;
      if (load_done == 0 && load_seen && (k < 0 || rob[k].completed)) load_done = now;
      foreach (b_events[j]) if (b_events[j].id == aw_id && b_events[j].at > aw_at)
        late_b = b_events[j].at;
      @(posedge clk);
    end
    if (load_done == 0)
      fail($sformatf("round %0d: the strided load had not completed when the late B came", round));
    wait_ops_done();
    drain();
    elog_drain(entries, dropped);
    if (entries.size() != 1 || entries[0].cause != 3 || entries[0].addr != target << 6 ||
        !entries[0].id_valid || entries[0].id != aw_id)
      fail($sformatf("round %0d: log%s, expected one entry of cause 3 at %h with AWID %0d",
                     round, elog_str(entries), target << 6, aw_id));
    foreach (aw_events[k])
      if (aw_events[k].line == target && aw_events[k].at > aw_at && aw_events[k].at <= late_b)
        fail($sformatf("round %0d: second write of line %h at cycle %0d, before the late B at %0d",
                       round, target << 6, aw_events[k].at, late_b));
    expect_status(32'h1, $sformatf("round %0d", round));
  end
  reg_wr(REG_WR_WDOG, 32'h1000);
endtask

// The read watchdog at the limits of its window. A beat exactly L cycles after
// its AR is on time, and a beat L + L/4 + 9 cycles after it comes one cycle
// after the latest timeout, so it is an access fault. A timeout one cycle past
// the bound would meet that beat, and the beat would count.
task automatic test_read_wdog_exact_bound();
  int eews[4] = '{8, 16, 32, 64};
  ecc_setup(0);
  u_axi.rd_min_latency = 2;
  u_axi.rd_max_latency = 6;
  for (int round = 0; round < 40; round++) begin
    int limit = (round < 8) ? 12 + round : 20 + $urandom_range(480);
    int bound = limit + limit / 4 + 8;
    bit late = round % 2 == 0;
    int eew = eews[(round/2)%4];
    int ebytes = eew / 8;
    int elem, delay, want;
    longint unsigned base = region_addr($urandom_range(REGION_PAGES * PAGE - 1200));
    longint unsigned pa, line, ar_at;
    op_t op = us_op(0, eew, eew, 64, $urandom_range(1), $urandom_range(1), $urandom_range(1),
                    base);
    vreg_t mask = random_vreg();
    elog_t entries[$];
    int dropped;

    ecc_round_start();
    op.vl = vlmax(eew, 64);
    if (round % 8 >= 6) op.umop = UMOP_FOF;
    // Under the shortest limits the held line is the last one read, so no other beat meets it
    elem = (round < 8) ? op.vl - 1 : $urandom_range(op.vl - 1);
    mask[elem] = 1;
    set_arch(0, mask);
    reg_wr(REG_RD_WDOG, 32'(limit));
    void'(translate(base + longint'(elem * ebytes), 0, pa));
    line = pa >> 6;
    rd_hold.delete();
    rd_timeout.delete();
    if (late) rd_timeout[line] = bound;
    else rd_hold[line] = limit - 1;
    want = late ? bound + 1 : limit;

    probe_start();
    repeat ($urandom_range(limit / 4 + 1)) @(posedge clk);
    push(op);
    wait_ops_done();
    drain();
    probe_stop();
    delay = probe_response(0, line, ar_at);
    if (delay != want)
      fail($sformatf("tb: round %0d: the beat of line %h came %0d cycles after its AR, intended %0d",
                     round, line << 6, delay, want));
    elog_drain(entries, dropped);
    if (entries.size() != 0)
      fail($sformatf("round %0d: log%s after a read timeout", round, elog_str(entries)));
    info($sformatf("round %0d: RD_WDOG %0d, beat %0d cycles after the AR of line %h (%s)", round,
                   limit, delay, line << 6, late ? "one past the bound" : "at the limit"));
  end
  rd_hold.delete();
  rd_timeout.delete();
  reg_wr(REG_RD_WDOG, 32'h1000);
endtask

// The write watchdog at the limits of its window. A B exactly L cycles after
// its AW logs nothing. A B L + L/4 + 9 cycles after it comes one cycle after
// the latest timeout, so the timeout is logged once with line and AWID, irq
// rises in the cycle after the bound at the latest, and the late B adds nothing.
task automatic test_write_wdog_exact_bound();
  ecc_setup(0);
  u_axi.wr_min_latency = 2;
  u_axi.wr_max_latency = 6;
  for (int round = 0; round < 32; round++) begin
    int limit = (round < 8) ? 12 + round : 20 + $urandom_range(480);
    int bound = limit + limit / 4 + 8;
    bit late = round % 2 == 0;
    int lines = 1 << $urandom_range(2);
    int target_k = $urandom_range(lines - 1);
    int delay, want, aw_id = -1;
    longint unsigned base = region_addr(PAGE * (2 + round % 16) + 64 * $urandom_range(50));
    longint unsigned pa, target, aw_at;
    op_t st = mk_op(1, UMOP_NORMAL, 64, 64, 8 * lines, 8 * lines, 0, 1, 0, 0, base, 8);
    elog_t entries[$];
    int dropped;

    ecc_round_start();
    for (int r = 8; r < 12; r++) set_arch(r, random_vreg());
    reg_wr(REG_WR_WDOG, 32'(limit));
    void'(translate(base + 64'd64 * longint'(target_k), 1, pa));
    target = pa >> 6;
    wr_hold.delete();
    wr_hold[target] = late ? bound : limit - 1;
    want = late ? bound + 1 : limit;

    probe_start();
    repeat ($urandom_range(limit / 4 + 1)) @(posedge clk);
    push(st);
    wait_ops_done();
    drain();
    probe_stop();
    delay = probe_response(1, target, aw_at);
    if (delay != want)
      fail($sformatf("tb: round %0d: the B of line %h came %0d cycles after its AW, intended %0d",
                     round, target << 6, delay, want));
    foreach (probe_aw[k]) if (probe_aw[k].line == target && aw_id < 0) aw_id = probe_aw[k].id;

    elog_drain(entries, dropped);
    if (late) begin
      if (entries.size() != 1 || entries[0].cause != 3 || entries[0].addr != target << 6 ||
          !entries[0].id_valid || entries[0].id != aw_id)
        fail($sformatf("round %0d: log%s, expected one entry of cause 3 at %h with AWID %0d",
                       round, elog_str(entries), target << 6, aw_id));
      if (probe_irq_at <= aw_at + longint'(limit) || probe_irq_at > aw_at + longint'(bound) + 1)
        fail($sformatf("round %0d: irq rose %0d cycles after the AW with WR_WDOG %0d, expected %0d to %0d",
                       round, probe_irq_at - aw_at, limit, limit + 1, bound + 1));
    end else if (entries.size() != 0 || probe_irq_at != 0)
      fail($sformatf("round %0d: log%s and irq %0s for a B at the limit", round, elog_str(entries),
                     (probe_irq_at != 0) ? "raised" : "low"));
    expect_status(late ? 32'h1 : 32'h0, $sformatf("round %0d", round));
    info($sformatf("round %0d: WR_WDOG %0d, B %0d cycles after the AW of line %h, irq %0s", round,
                   limit, delay, target << 6,
                   (probe_irq_at != 0) ? $sformatf("%0d cycles after it", probe_irq_at - aw_at) : "low"));
  end
  wr_hold.delete();
  reg_wr(REG_WR_WDOG, 32'h1000);
endtask

// Bytes that an op of the store kinds built for every release sends, by
// physical address, with the elements and register bytes they come from
typedef struct {
  longint unsigned pa;
  int elem;
  int reg_num;
  int reg_byte;
} store_byte_t;

function automatic void store_bytes(op_t op, output store_byte_t bytes[$]);
  dec_t d = decode(op);
  vreg_t idx[8];
  bytes.delete();
  gather_arch(op.avs2, d.idx_regs, idx);
  for (int i = op.vstart; i < d.evl; i++) begin
    if (!elem_active(op, d, ref_arch[0], i)) continue;
    for (int f = 0; f < d.nfields; f++)
      for (int b = 0; b < d.ebytes; b++) begin
        int pos = i * d.ebytes + b;
        longint unsigned pa;
        void'(translate(elem_va(op, d, idx, i, f) + longint'(b), 1, pa));
        bytes.push_back('{pa: pa, elem: i, reg_num: f * d.rpf + pos / VLENB,
                          reg_byte: pos % VLENB});
      end
  end
endfunction

// The model's store bytes that are not sent: memory keeps what it held before
function automatic void unsend(store_byte_t bytes[$], bit drop[$],
                               byte unsigned old_bytes[longint unsigned]);
  foreach (bytes[k]) begin
    longint unsigned pa = bytes[k].pa;
    if (!drop[k]) continue;
    if (pending.exists(pa)) pending.delete(pa);
    ref_mem[pa] = old_bytes[pa];
  end
endfunction

// Store data slots: a single error is counted and changes nothing; a double
// error with a strobed byte suppresses that line and logs cause 4, whether it
// arrives at capture, after completion or after commit
task automatic test_ecc_sd();
  int eews[4] = '{8, 16, 32, 64};
  ecc_setup(0);
  inj_check_bits = 1;
  for (int round = 0; round < 36; round++) begin
    int point = round % 3;
    int bits = 1 + (round / 3) % 2;
    int eew = eews[$urandom_range(3)];
    longint unsigned base = region_addr(PAGE * $urandom_range(1, 20) + $urandom_range(4000));
    bit full = $urandom_range(1) || point == 2;
    op_t op;
    int target_reg, g, rb, sd, oi, dropped;
    store_byte_t bytes[$];
    bit drop[$];
    byte unsigned old_bytes[longint unsigned];
    bit bad_line[longint unsigned];
    elog_t entries[$];
    ecc_round_start();
    if ($urandom_range(2) != 0) base = base & ~longint'(eew / 8 - 1);
    op = mk_op(1, UMOP_NORMAL, eew, eew, 64, full ? vlmax(eew, 64) : $urandom_range(1, vlmax(
               eew, 64)), 0, full || $urandom_range(1), 0, 0, base, 8);
    if (!full && $urandom_range(3) == 0) op.vstart = $urandom_range(op.vl - 1);
    set_arch(0, random_vreg());
    for (int r = 8; r < 16; r++) set_arch(r, random_vreg());
    g = $urandom_range(7);
    store_bytes(op, bytes);
    target_reg = (point == 2) ? 7 : bytes[$urandom_range(bytes.size()-1)].reg_num;
    foreach (bytes[k]) begin
      old_bytes[bytes[k].pa] = ref_rd(bytes[k].pa);
      if (bits == 2 && bytes[k].reg_num == target_reg && bytes[k].reg_byte / 8 == g)
        bad_line[bytes[k].pa>>6] = 1;
    end
    foreach (bytes[k]) drop.push_back(bad_line.exists(bytes[k].pa >> 6));

    case (point)
      0: begin
        inj_match_on[ECC_SD] = 1;
        inj_match_data[ECC_SD] = ref_arch[8+target_reg];
        inj_granules[ECC_SD] = 8'(1 << g);
        inj_bits[ECC_SD] = bits;
        push(op);
        wait_ops_done();
      end
      1: begin
        commit_hold = 1;
        push(op);
        while (!(rob.size() != 0 && rob[0].completed)) @(posedge clk);
        if (inj_find_and_flip(ECC_SD, ref_arch[8+target_reg], bits == 1 ? 8'(1 << g) : 8'h0,
                              bits == 2 ? 8'(1 << g) : 8'h0) < 0)
          fail($sformatf("round %0d: no store slot holds register %0d", round, target_reg));
        commit_hold = 0;
        wait_ops_done();
      end
      default: begin
        u_axi.aw_ready_percent = 0;
        push(op);
        wait_ops_done();
        if (inj_find_and_flip(ECC_SD, ref_arch[8+target_reg], bits == 1 ? 8'(1 << g) : 8'h0,
                              bits == 2 ? 8'(1 << g) : 8'h0) < 0)
          fail($sformatf("round %0d: no store slot holds register %0d", round, target_reg));
        u_axi.aw_ready_percent = 100;
      end
    endcase
    unsend(bytes, drop, old_bytes);
    drain();

    ce_read(rb, sd, oi);
    elog_drain(entries, dropped);
    if (bits == 1 && full && op.vm && sd != 1)
      fail($sformatf("round %0d: CE_SD = %0d after one corrected granule in a slot read once",
                     round, sd));
    if (sd > inj_sbe_granules[ECC_SD])
      fail($sformatf("round %0d: CE_SD = %0d after %0d corrected granules", round, sd,
                     inj_sbe_granules[ECC_SD]));
    if (entries.size() != bad_line.size())
      fail($sformatf("round %0d (point %0d, %s): log%s, expected %0d entries of cause 4", round,
                     point, op_str(op), elog_str(entries), bad_line.size()));
    foreach (entries[k])
      if (entries[k].cause != 4 || !bad_line.exists(entries[k].addr >> 6) ||
          entries[k].addr[5:0] != 0)
        fail($sformatf("round %0d: log%s, expected cause 4 on the lines with a bad strobed byte",
                       round, elog_str(entries)));
    expect_status(bad_line.size() != 0 ? 32'h1 : 32'h0, $sformatf("round %0d", round));
  end
  inj_clear();
endtask

// Operand images of stores. Masked unit-stride stores read their mask image in
// the perform pass only: a double error there drops the elements of the bad
// granule and logs cause 5 with address 0. Scatters (list) also trap with cause
// 19 when the check pass meets the bad granule.
task automatic test_ecc_oi(bit scatter);
  int eews[4] = '{8, 16, 32, 64};
  ecc_setup(scatter);
  inj_check_bits = 1;
  for (int round = 0; round < 24; round++) begin
    int point = round % 2;
    int bits = 1 + (round / 2) % 2;
    int eew = eews[$urandom_range(3)];
    op_t op;
    dec_t d;
    int g, target_reg, rb, sd, oi, dropped;
    bit on_mask;
    vreg_t target;
    store_byte_t bytes[$];
    bit drop[$];
    byte unsigned old_bytes[longint unsigned];
    elog_t entries[$];
    ecc_round_start();
    set_arch(0, random_vreg());
    for (int r = 8; r < 16; r++) set_arch(r, random_vreg());
    if (scatter) begin
      // Distinct 64-bit indices, so no byte is written by two elements
      longint unsigned values[$];
      for (int i = 0; i < 64; i++) values.push_back(longint'(i * 72 + $urandom_range(7) * 8));
      values.shuffle();
      set_indices(24, 8, values);
      op = mk_list(1, 1 + 2 * $urandom_range(1), 64, 64, 64, 0, 64, 0, $urandom_range(1), 0, 0,
                   region_addr(PAGE * 2), 0, 8, 24);
      on_mask = !op.vm && $urandom_range(1);
      target_reg = on_mask ? 0 : $urandom_range(7);
      target = on_mask ? ref_arch[0] : ref_arch[24+target_reg];
    end else begin
      op = mk_op(1, UMOP_NORMAL, eew, eew, 64, $urandom_range(1, vlmax(eew, 64)), 0, 0, 0, 0,
                 region_addr(PAGE * $urandom_range(1, 20) + $urandom_range(3000)), 8);
      on_mask = 1;
      target_reg = 0;
      target = ref_arch[0];
    end
    d = decode(op);
    g = $urandom_range(7);

    // Elements whose mask bit or index is in the bad granule
    store_bytes(op, bytes);
    foreach (bytes[k]) begin
      int i = bytes[k].elem;
      bit bad = on_mask ? (i / 64 == g) : (i * 8 / VLENB == target_reg && (i * 8 % VLENB) / 8 == g);
      old_bytes[bytes[k].pa] = ref_rd(bytes[k].pa);
      drop.push_back(bits == 2 && bad);
    end

    if (point == 0) begin
      inj_match_on[ECC_OI] = 1;
      inj_match_data[ECC_OI] = target;
      inj_granules[ECC_OI] = 8'(1 << g);
      inj_bits[ECC_OI] = bits;
      if (scatter && bits == 2) begin
        img_poison_on = 1;
        img_poison_mask = on_mask ? 8'(1 << g) : 8'h0;
        foreach (img_poison_idx[r]) img_poison_idx[r] = (!on_mask && r == target_reg) ? 8'(1 << g) : 8'h0;
      end
      push(op);
      wait_ops_done();
      img_poison_on = 0;
      if (!scatter) unsend(bytes, drop, old_bytes);
    end else begin
      commit_hold = 1;
      push(op);
      while (!(rob.size() != 0 && rob[0].completed)) @(posedge clk);
      if (inj_find_and_flip(ECC_OI, target, bits == 1 ? 8'(1 << g) : 8'h0,
                            bits == 2 ? 8'(1 << g) : 8'h0) < 0)
        fail($sformatf("round %0d: no operand image holds the %s register", round,
                       on_mask ? "mask" : "index"));
      commit_hold = 0;
      wait_ops_done();
      unsend(bytes, drop, old_bytes);
    end
    drain();

    ce_read(rb, sd, oi);
    elog_drain(entries, dropped);
    if (bits == 1 && oi < 1)
      fail($sformatf("round %0d: CE_OI = %0d after a corrected granule in an image", round, oi));
    foreach (entries[k])
      if (entries[k].cause != 5 || entries[k].addr != 0)
        fail($sformatf("round %0d: log%s, expected cause 5 at address 0", round,
                       elog_str(entries)));
    if (bits == 1 && entries.size() != 0)
      fail($sformatf("round %0d: log%s after a single error", round, elog_str(entries)));
    if (bits == 2 && (point == 1 || !scatter) && entries.size() != 1)
      fail($sformatf("round %0d (point %0d, %s): log%s, expected one entry of cause 5", round,
                     point, op_str(op), elog_str(entries)));
    expect_status(entries.size() != 0 ? 32'h1 : 32'h0, $sformatf("round %0d", round));
  end
  inj_clear();
  img_poison_on = 0;
endtask

// BRESP errors: each logged with its line and AWID, in B order. The error
// lines stay in wr_err, because memory may or may not hold their data.
task automatic test_bresp_log();
  ecc_setup(0);
  for (int round = 0; round < 8; round++) begin
    longint unsigned base = region_addr(PAGE * (1 + round) + 64 * $urandom_range(20));
    longint unsigned pa;
    int want = 0;
    elog_t entries[$];
    int dropped;
    ecc_round_start();
    aw_events.delete();
    b_events.delete();
    for (int r = 0; r < 4; r++) begin
      void'(translate(base + 64 * r, 1, pa));
      if ($urandom_range(1) || r == 0) begin
        wr_err[pa>>6] = 2'($urandom_range(2, 3));
        want++;
      end
    end
    push(mk_op(1, UMOP_NORMAL, 64, 64, 32, 32, 0, 1, 0, 0, base, 8));
    wait_ops_done();
    drain();
    elog_drain(entries, dropped);
    if (entries.size() != want)
      fail($sformatf("round %0d: log%s, expected %0d entries", round, elog_str(entries), want));
    begin
      int k = 0;
      foreach (b_events[j]) begin
        if (b_events[j].resp < 2) continue;
        if (k < entries.size() &&
            (entries[k].cause != b_events[j].resp - 1 || entries[k].addr != b_events[j].line << 6 ||
             !entries[k].id_valid || entries[k].id != b_events[j].id))
          fail($sformatf("round %0d: log entry %0d%s, expected cause %0d at %h with AWID %0d",
                         round, k, elog_str(entries), b_events[j].resp - 1, b_events[j].line << 6,
                         b_events[j].id));
        k++;
      end
    end
    expect_status(32'h1, $sformatf("round %0d", round));
  end
endtask

// The log keeps its four oldest entries, then counts what it drops up to 255;
// clearing the overflow clears the count
task automatic test_elog_overflow();
  longint unsigned base = region_addr(PAGE * 3);
  logic [31:0] status;
  elog_t entries[$];
  int dropped, errors = 0;
  ecc_setup(0);
  for (int r = 0; r < 8; r++) begin
    longint unsigned pa;
    void'(translate(base + 64 * r, 1, pa));
    wr_err[pa>>6] = 2'(2 + r % 2);
  end
  b_events.delete();
  for (int n = 0; n < 34; n++) begin
    push(mk_op(1, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 0, 0, base, 8));
    errors += 8;
    if (n == 0) begin
      wait_ops_done();
      drain();
      reg_rd(REG_ELOG_STATUS, status);
      if (status[2:0] != 4 || !status[8] || status[23:16] != 4)
        fail($sformatf("ELOG_STATUS = %h after 8 errors, expected 4 entries, overflow, 4 dropped",
                       status));
      expect_status(32'h3, "after 8 errors");
    end
  end
  wait_ops_done();
  drain();
  reg_rd(REG_ELOG_STATUS, status);
  if (status[2:0] != 4 || !status[8] || status[23:16] != 255)
    fail($sformatf("ELOG_STATUS = %h after %0d errors, expected 4 entries and 255 dropped",
                   status, errors));
  reg_wr(REG_IRQ_STATUS, 32'h2);
  reg_rd(REG_ELOG_STATUS, status);
  if (status[2:0] != 4 || status[8] || status[23:16] != 0)
    fail($sformatf("ELOG_STATUS = %h after the overflow was cleared", status));
  elog_drain(entries, dropped);
  begin
    int k = 0;
    foreach (b_events[j]) begin
      if (k >= 4) break;
      if (entries[k].cause != b_events[j].resp - 1 || entries[k].addr != b_events[j].line << 6 ||
          entries[k].id != b_events[j].id)
        fail($sformatf("log%s: entry %0d is not the error of the B at cycle %0d (cause %0d at %h, AWID %0d)",
                       elog_str(entries), k, b_events[j].at, b_events[j].resp - 1,
                       b_events[j].line << 6, b_events[j].id));
      k++;
    end
  end
  expect_status(32'h1, "after the overflow was cleared");
  reg_wr(REG_IRQ_STATUS, 32'h1);
  expect_status(32'h0, "after every status bit was cleared");
endtask

// Counters saturate at 0xFFFF and a write clears them
task automatic test_ce_saturate();
  int rb, sd, oi;
  ecc_setup(0);
  inj_every[ECC_RB] = 1;
  inj_every[ECC_SD] = 1;
  inj_granules[ECC_RB] = 8'hFF;
  inj_granules[ECC_SD] = 8'hFF;
  for (int n = 0; n < 4; n++) begin
    push(mk_op(n % 2, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 0, 0, region_addr(PAGE * (1 + n)), 8));
  end
  wait_ops_done();
  drain();
  ce_read(rb, sd, oi);
  if (rb != 128 || sd != 128)
    fail($sformatf("CE_RB = %0d, CE_SD = %0d after 128 corrected granules each", rb, sd));
  for (int n = 0; n < 2060; n++)
    push(mk_op(n % 2, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 0, 0,
               region_addr(PAGE * (1 + n % 16) + 512 * (n % 8)), 8));
  wait_ops_done();
  drain();
  ce_read(rb, sd, oi);
  if (rb != 16'hFFFF || sd != 16'hFFFF)
    fail($sformatf("CE_RB = %h, CE_SD = %h after %0d and %0d corrected granules", rb, sd,
                   inj_sbe_granules[ECC_RB], inj_sbe_granules[ECC_SD]));
  ce_clear();
  push(mk_op(0, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 0, 0, region_addr(PAGE), 8));
  wait_ops_done();
  drain();
  ce_read(rb, sd, oi);
  if (rb != 64 || sd != 0) fail($sformatf("CE_RB = %0d, CE_SD = %0d after a clear and one load",
                                          rb, sd));
  inj_clear();
endtask

// Random mix with single errors in every array, double errors on some read
// lines, read and write errors, held responses and kills
task automatic test_random_ecc(int ops);
  int rb, sd, oi, dropped;
  elog_t entries[$];
  ecc_setup(0);
  stress_models();
  inj_check_bits = 1;
  inj_rate_per_mille[ECC_RB] = 30;
  inj_rate_per_mille[ECC_SD] = 30;
  inj_rate_per_mille[ECC_OI] = 30;
  for (int n = 0; n < 8; n++) begin
    longint unsigned pa;
    void'(translate(region_addr($urandom_range(REGION_PAGES * PAGE - 1)), 0, pa));
    if (n < 5) set_granule(rb_dbe, pa >> 6, $urandom_range(7));
    else if (n < 7) rd_err[pa>>6] = 2'($urandom_range(2, 3));
    else wr_err[pa>>6] = 2'($urandom_range(2, 3));
  end
  u_axi.hold_percent = 2;
  kill_per_mille = 10;

  // Random loads can read the write-error line after a store to it, and the
  // model expects the stored bytes, so memory takes the data of an error B
  u_axi.err_writes_land = 1;
  for (int n = 0; n < ops; n++) push(random_op(REGION_VA, REGION_PAGES * PAGE, 4));
  wait_ops_done();
  drain();
  ce_read(rb, sd, oi);
  elog_drain(entries, dropped);
  info($sformatf("corrected RB %0d of %0d, SD %0d of %0d, OI %0d of %0d; log%s, %0d dropped", rb,
                 inj_sbe_granules[ECC_RB], sd, inj_sbe_granules[ECC_SD], oi,
                 inj_sbe_granules[ECC_OI], elog_str(entries), dropped));

  // A reassembly slot is read once per beat. A data slot is read once per line
  // that takes a byte of it, so at most VLENB times, and an image once per
  // pass, so at most twice (check and perform).
  if (rb > inj_sbe_granules[ECC_RB])
    fail($sformatf("CE_RB = %0d, above the %0d corrected granules injected", rb,
                   inj_sbe_granules[ECC_RB]));
  if (sd > VLENB * inj_sbe_granules[ECC_SD])
    fail($sformatf("CE_SD = %0d, above %0d reads of the %0d granules injected", sd, VLENB,
                   inj_sbe_granules[ECC_SD]));
  if (oi > 2 * inj_sbe_granules[ECC_OI])
    fail($sformatf("CE_OI = %0d, above two reads of the %0d granules injected", oi,
                   inj_sbe_granules[ECC_OI]));
  if (inj_sbe_granules[ECC_RB] > 20 && rb == 0) fail("CE_RB stayed 0");
  foreach (entries[k]) begin
    bit ok = 0;
    if (entries[k].cause == 7 && rb_dbe.exists(entries[k].addr >> 6)) ok = 1;
    if (entries[k].cause inside {1, 2} && wr_err.exists(entries[k].addr >> 6)) ok = 1;
    if (!ok) fail($sformatf("log%s: entry %0d has no injected error", elog_str(entries), k));
  end
  inj_clear();
  rb_dbe.delete();
  rd_err.delete();
  u_axi.err_writes_land = 0;
endtask
