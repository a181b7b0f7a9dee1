// Tests of ojv_tb_top, one task each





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

// Every illegal rule, and the kinds this release does not perform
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

  // Kinds not built: strided, indexed, unit-stride segment
  for (int n = 0; n < 12; n++) begin
    op = mk_op(n % 2, UMOP_NORMAL, 16, 16, 8, 20, n % 3, 1, 0, 0, base, 8);
    case (n % 4)
      0: op.mop = 2;
      1: op.mop = 1;
      2: op.mop = 3;
      default: begin
        op.nf   = 3'($urandom_range(1, 7));
        op.umop = (op.store || n % 8 < 4) ? 5'(UMOP_NORMAL) : 5'(UMOP_FOF);
      end
    endcase
    op.stride = 64'd64;
    op.avs2   = 16;
    list.push_back(op);
  end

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
  if (data != 32'h4F4A5601 || slverr) fail($sformatf("ID = %h", data));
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
  if (kill_mode) kill_per_mille = 15;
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
    if (data != 32'h4F4A5601) fail($sformatf("ID = %h in the first access after reset", data));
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

    // No byte of an element on line 0 may have been written
    for (int i = 0; i < 64 / ebytes; i++) begin
      int r = e.op.vd + (i * ebytes) / 64;
      for (int b = 0; b < ebytes; b++)
      if (written[r][(i*ebytes+b)%64])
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
      if (m_cpl_valid && b_tag >= 0 && m_cpl_tag == b_tag)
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
    "read_timeout": which = 20;
    "store_nothing": which = 21;
    "kill_last_beat": which = 22;
    "fence_after_killed_miss": which = 23;
    "store_remap_before_perform": which = 24;
    "store_trap_partial_load": {which, arg0} = {32'd25, 32'd0};
    "store_trap_partial_load_alias": {which, arg0} = {32'd25, 32'd1};
    "late_fault_after_timeout": which = 26;
    "kill_meets_completion": which = 27;
    "load_remap_after_check": {which, arg0} = {32'd28, 32'd0};
    "load_fault_at_check_then_mapped": {which, arg0} = {32'd28, 32'd1};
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
    default: fail($sformatf("unknown test %s", name));
  endcase
  case (which)
    0: test_us(arg0, arg1, arg2);
    1: test_page_cross();
    2: test_second_page_fault(arg0);
    3: test_read_error();
    4: test_fof();
    5: test_whole();
    6: test_mask();
    7: test_illegal();
    8: test_noop();
    9: test_store_load(arg0);
    10: test_ro_store();
    11: test_kill_inflight();
    12: test_kill_arready_low();
    13: test_store_tag_reuse();
    14: test_fence();
    15: test_bresp_error();
    16: test_apb_regs();
    17: test_random(arg0, arg1, arg2, arg3);
    18: test_reset_traffic();
    20: test_read_timeout();
    21: test_store_nothing();
    22: test_kill_last_beat();
    23: test_fence_after_killed_miss();
    24: test_store_remap_before_perform();
    25: test_store_trap_partial_load(arg0);
    26: test_late_fault_after_timeout();
    27: test_kill_meets_completion();
    28: test_checked_load(arg0);
    default: test_perf(arg0, arg1);
  endcase
  drain();
  final_checks();
endtask
