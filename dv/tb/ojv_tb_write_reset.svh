// Write-model cases, resets in mid-traffic and APB accesses during traffic

localparam int WDOG_RESET = 32'h1000;
localparam int AXI_IDS = 64;
localparam int NEVER = 1 << 30;

// ---------------------------------------------------------------------------
// Ports in reset
// ---------------------------------------------------------------------------

// Set by every reset edge, for the interrupt check of the next one
bit reset_seen_reg = 0;
always @(posedge clk) reset_seen_reg <= !rst_n;

a_reset_ports_quiet :
assert property (@(posedge clk) !rst_n |-> !(s_disp_ready || s_fence_ready || m_axi_rready ||
                                             m_axi_bready || s_apb_pready || m_cpl_valid ||
                                             m_vrfa_valid || m_vrfb_valid || m_vrfw_valid ||
                                             m_tlb_valid || m_axi_arvalid || m_axi_awvalid ||
                                             m_axi_wvalid))
else
  fail($sformatf(
       "reset: a ready or valid output is high while rst_n is low (disp_ready %0d fence_ready %0d rready %0d bready %0d pready %0d cpl %0d vrfa %0d vrfb %0d vrfw %0d tlb %0d ar %0d aw %0d w %0d)",
       s_disp_ready,
       s_fence_ready,
       m_axi_rready,
       m_axi_bready,
       s_apb_pready,
       m_cpl_valid,
       m_vrfa_valid,
       m_vrfb_valid,
       m_vrfw_valid,
       m_tlb_valid,
       m_axi_arvalid,
       m_axi_awvalid,
       m_axi_wvalid
       ));

a_reset_irq_low :
assert property (@(posedge clk) !rst_n && reset_seen_reg |-> !irq)
else fail("reset: irq high after a reset edge");

// Inputs driven in the first cycle of a reset, which the block must ignore
bit reset_cycle_drive = 0;
int reset_cycle_kill_tag = 0;
int reset_cycle_commit_tag = 0;

function automatic void drive_in_reset();
  if (!reset_cycle_drive) return;
  reset_cycle_drive = 0;
  s_kill_valid <= 1;
  s_kill_tag <= 6'(reset_cycle_kill_tag);
  s_commit_valid <= 1;
  s_commit_tag <= 6'(reset_cycle_commit_tag);
  s_disp_valid <= 1;
  s_disp_tag <= 6'(reset_cycle_kill_tag);
  s_fence_valid <= 1;
endfunction

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
task automatic wm_setup();
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  redispatch_percent = 0;
  errors_clear();
  reg_wr(REG_IRQ_ENABLE, 32'h3);
endtask

task automatic wm_round_start();
  wait_ops_done();
  drain();
  errors_clear();
  aw_events.delete();
  b_events.delete();
endtask

// First AW of a line from cycle "from" on
task automatic wm_wait_aw(longint unsigned line, longint unsigned from, int limit, string what,
                          output int id, output longint unsigned at);
  int waited = 0;
  id = -1;
  while (id < 0) begin
    foreach (aw_events[k])
    if (id < 0 && aw_events[k].line == line && aw_events[k].at >= from) begin
      id = aw_events[k].id;
      at = aw_events[k].at;
    end
    if (id >= 0) break;
    @(posedge clk);
    if (++waited > limit)
      fail($sformatf("%s: no AW of line %h within %0d cycles", what, line << 6, limit));
  end

  // The AXI model pairs AW and W in the handshake cycle
  while (!u_axi.writes[id].busy || u_axi.writes[id].line != line) begin
    @(posedge clk);
    if (++waited > limit)
      fail($sformatf("%s: AW of line %h never paired with its W", what, line << 6));
  end
endtask

// AW of a line after cycle "from" among those seen so far, or -1
function automatic int wm_find_aw(longint unsigned line, longint unsigned from,
                                  output longint unsigned at);
  foreach (aw_events[k])
  if (aw_events[k].line == line && aw_events[k].at >= from) begin
    at = aw_events[k].at;
    return aw_events[k].id;
  end
  at = 0;
  return -1;
endfunction

function automatic int wm_count_aw(longint unsigned line);
  int count = 0;
  foreach (aw_events[k]) if (aw_events[k].line == line) count++;
  return count;
endfunction

function automatic longint unsigned wm_b_after(int id, longint unsigned from);
  foreach (b_events[k]) if (b_events[k].id == id && b_events[k].at > from) return b_events[k].at;
  return 0;
endfunction

task automatic wm_fence(int limit, string what, output longint unsigned at);
  int target = fence_done + 1;
  int waited = 0;
  fence_request++;
  while (fence_done < target) begin
    @(posedge clk);
    if (++waited > limit) fail($sformatf("%s: fence not accepted within %0d cycles", what, limit));
  end
  at = fence_accept_at;
endtask

// Data of a write applied to the model memory now, as a slave that writes at AW
function automatic void wm_apply_now(int id);
  bit [511:0] data = axi_rd_line(u_axi.writes[id].line);
  for (int k = 0; k < 64; k++)
  if (u_axi.writes[id].strb[k]) data[k*8+:8] = u_axi.writes[id].data[k*8+:8];
  axi_mem[u_axi.writes[id].line] = data;
endfunction

// irq must rise between the limit and the watchdog bound after the AW
task automatic wm_check_irq_window(longint unsigned aw_at, int limit, string what);
  int bound = limit + limit / 4 + 8;
  while (!irq && now <= aw_at + longint'(bound) + 4) @(posedge clk);
  if (!irq)
    fail($sformatf("%s: irq still low %0d cycles after the AW of the held write", what, now - aw_at
         ));
  if (now < aw_at + longint'(limit))
    fail($sformatf(
         "%s: irq high %0d cycles after the AW, before WR_WDOG = %0d", what, now - aw_at, limit));
endtask

function automatic void wm_check_one_entry(elog_t entries[$], int dropped, int cause,
                                           longint unsigned line, int id, string what);
  bit id_ok = (id < 0) || (entries.size() == 1 && entries[0].id_valid && entries[0].id == id);
  if (entries.size() != 1 || dropped != 0 || entries[0].cause != cause ||
      entries[0].addr != line << 6 || !id_ok)
    fail($sformatf(
         "%s: log%s with %0d dropped, expected one entry of cause %0d at %h%s",
         what,
         elog_str(
             entries
         ),
         dropped,
         cause,
         line << 6,
         (id < 0) ? "" : $sformatf(
             " with AWID %0d", id
         )
         ));
endfunction

// Register state right after a reset
task automatic check_regs_after_reset(string what);
  logic [31:0] data;
  logic [11:0] zero_regs[10] = '{
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_CE_RB,
      REG_CE_SD,
      REG_CE_OI,
      REG_ELOG_STATUS,
      REG_ELOG_CAUSE,
      REG_ELOG_ADDR_LO,
      REG_ELOG_ADDR_HI,
      REG_IRQ_STATUS
  };
  if (irq) fail($sformatf("%s: irq high after reset", what));
  reg_rd(REG_RD_WDOG, data);
  if (data[15:0] != 16'(WDOG_RESET)) fail($sformatf("%s: RD_WDOG = %h after reset", what, data));
  reg_rd(REG_WR_WDOG, data);
  if (data[15:0] != 16'(WDOG_RESET)) fail($sformatf("%s: WR_WDOG = %h after reset", what, data));
  foreach (zero_regs[i]) begin
    reg_rd(zero_regs[i], data);
    if (data != 0) fail($sformatf("%s: register %h = %h after reset", what, zero_regs[i], data));
  end
endtask

// ---------------------------------------------------------------------------
// Cases from the write model
// ---------------------------------------------------------------------------

// W1 and W2: the timed-out entry keeps its ID and holds the overlapping store
// until the late B, so memory ends with the younger store's bytes on top
task automatic test_pm_w1_timeout_holds_overlap();
  wm_setup();
  reg_wr(REG_WR_WDOG, 32'd100);
  for (int round = 0; round < 4; round++) begin
    longint unsigned va = region_addr(PAGE * (1 + round) + 64 * $urandom_range(60));
    longint unsigned line = pm_line(va, 1);
    op_t first = mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, va, 8);
    op_t second = mk_op(1, UMOP_NORMAL, 32, 32, 8, 8, 0, 1, 0, 0, va, 16);
    string what = $sformatf("round %0d", round);
    int aw_id, second_id, dropped;
    longint unsigned aw_at, second_at, late_b;
    elog_t entries[$];
    wm_round_start();
    set_arch(8, random_vreg());
    set_arch(16, random_vreg());
    wr_hold[line] = 400;
    push(first);
    wm_wait_aw(line, 0, 2000, what, aw_id, aw_at);
    wr_hold.delete(line);
    push(second);
    wm_check_irq_window(aw_at, 100, what);
    wait_ops_done();
    drain();

    late_b = wm_b_after(aw_id, aw_at);
    if (late_b < aw_at + 390)
      fail($sformatf(
           "%s: B of the held write at cycle %0d, %0d after its AW", what, late_b, late_b - aw_at));
    if (wm_count_aw(line) != 2)
      fail($sformatf("%s: %0d AWs of line %h, expected 2", what, wm_count_aw(line), line << 6));
    second_id = wm_find_aw(line, aw_at + 1, second_at);
    if (second_at <= late_b)
      fail($sformatf(
           "%s: the younger store's AW at cycle %0d, before the late B at %0d",
           what,
           second_at,
           late_b
           ));
    elog_drain(entries, dropped);
    wm_check_one_entry(entries, dropped, 3, line, aw_id, what);
    expect_status(32'h1, what);
  end
  reg_wr(REG_WR_WDOG, WDOG_RESET);
endtask

// W3 and W5: a B that never comes. The fence still goes through, a disjoint
// store goes out, and an overlapping one never does; only reset recovers.
task automatic test_pm_w3_timeout_b_never();
  wm_setup();
  for (int round = 0; round < 3; round++) begin
    longint unsigned va = region_addr(PAGE * (2 + round) + 64 * $urandom_range(60));
    longint unsigned line = pm_line(va, 1);
    op_t first = mk_op(1, UMOP_NORMAL, 32, 32, 8, 8, 0, 1, 0, 0, va, 8);
    op_t load = mk_op(0, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, va, 24);
    op_t upper = mk_op(1, UMOP_NORMAL, 32, 32, 8, 8, 0, 1, 0, 0, va + 32, 16);
    op_t lower = mk_op(1, UMOP_NORMAL, 64, 64, 8, 1, 0, 1, 0, 0, va, 20);
    string what = $sformatf("round %0d", round);
    int aw_id, upper_id, dropped;
    longint unsigned aw_at, upper_at, fence_at;
    elog_t entries[$];
    wm_round_start();
    reg_wr(REG_IRQ_ENABLE, 32'h3);
    reg_wr(REG_WR_WDOG, 32'd100);
    set_arch(8, random_vreg());
    set_arch(16, random_vreg());
    set_arch(20, random_vreg());
    wr_hold[line] = NEVER;
    push(first);
    wm_wait_aw(line, 0, 2000, what, aw_id, aw_at);
    wm_apply_now(aw_id);
    wr_hold.delete(line);
    pm_wait_ops_done(2000, what);
    wm_fence(2000, what, fence_at);
    if (fence_at < aw_at + 100)
      fail($sformatf(
           "%s: fence accepted %0d cycles after the AW, before the write timed out",
           what,
           fence_at - aw_at
           ));

    push(load);
    push(upper);
    push(lower);
    pm_wait_ops_done(2000, what);
    repeat (2000) @(posedge clk);

    if (wm_count_aw(line) != 2)
      fail($sformatf(
           "%s: %0d AWs of line %h, expected the held write and the disjoint store",
           what,
           wm_count_aw(
               line
           ),
           line << 6
           ));
    upper_id = wm_find_aw(line, aw_at + 1, upper_at);
    if (wm_b_after(upper_id, upper_at) == 0)
      fail($sformatf("%s: the store to bytes 32 to 63 got no B", what));
    elog_drain(entries, dropped);
    wm_check_one_entry(entries, dropped, 3, line, aw_id, what);
    expect_status(32'h1, what);

    reset_dut(4);
    check_regs_after_reset(what);
  end
endtask

// W4: a late B with SLVERR after the timeout reports nothing more
task automatic test_pm_w4_late_error_b();
  wm_setup();
  reg_wr(REG_WR_WDOG, 32'd100);
  for (int round = 0; round < 4; round++) begin
    longint unsigned va = region_addr(PAGE * (6 + round) + 64 * $urandom_range(60));
    longint unsigned line = pm_line(va, 1);
    op_t first = mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, va, 8);
    op_t second = mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, va, 16);
    string what = $sformatf("round %0d", round);
    int aw_id, second_id, dropped;
    longint unsigned aw_at, second_at, late_b;
    logic [31:0] status;
    elog_t entries[$];
    wm_round_start();
    set_arch(8, random_vreg());
    set_arch(16, random_vreg());
    wr_hold[line] = 400;
    wr_err[line]  = 2'd2;
    push(first);
    wm_wait_aw(line, 0, 2000, what, aw_id, aw_at);
    wr_hold.delete(line);
    wr_err.delete(line);
    push(second);
    wait_ops_done();
    drain();

    late_b = wm_b_after(aw_id, aw_at);
    if (late_b < aw_at + 390)
      fail($sformatf(
           "%s: B of the held write at cycle %0d, %0d after its AW", what, late_b, late_b - aw_at));
    if (wm_count_aw(line) != 2)
      fail($sformatf("%s: %0d AWs of line %h, expected 2", what, wm_count_aw(line), line << 6));
    second_id = wm_find_aw(line, aw_at + 1, second_at);
    if (second_at <= late_b)
      fail($sformatf(
           "%s: the second store's AW at cycle %0d, before the late B at %0d",
           what,
           second_at,
           late_b
           ));
    reg_rd(REG_ELOG_STATUS, status);
    if (status[8]) fail($sformatf("%s: ELOG_STATUS = %h shows an overflow", what, status));
    elog_drain(entries, dropped);
    wm_check_one_entry(entries, dropped, 3, line, aw_id, what);
    expect_status(32'h1, what);
  end
  reg_wr(REG_WR_WDOG, WDOG_RESET);
endtask

// W6: a line suppressed by a double error is not counted in flight, so the
// store leaves, the fence goes through and the line keeps its old bytes
task automatic test_pm_w6_suppressed_line_leaves();
  wm_setup();
  for (int round = 0; round < 6; round++) begin
    longint unsigned va = region_addr(PAGE * (1 + round) + 128 * $urandom_range(30));
    longint unsigned line_a = pm_line(va, 1);
    longint unsigned line_b = pm_line(va + 64, 1);
    op_t store = mk_op(1, UMOP_NORMAL, 64, 64, 16, 16, 0, 1, 0, 0, va, 8);
    op_t load = mk_op(0, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, va + 64, 24);
    string what = $sformatf("round %0d", round);
    int g = $urandom_range(7);
    int dropped;
    longint unsigned fence_at;
    store_byte_t bytes[$];
    bit drop[$];
    byte unsigned old_bytes[longint unsigned];
    elog_t entries[$];
    wm_round_start();
    inj_clear();
    set_arch(8, random_vreg());
    set_arch(9, random_vreg());
    store_bytes(store, bytes);
    foreach (bytes[k]) begin
      old_bytes[bytes[k].pa] = ref_rd(bytes[k].pa);
      drop.push_back((bytes[k].pa >> 6) == line_b);
    end

    commit_hold = 1;
    push(store);
    while (!(rob.size() != 0 && rob[0].completed)) @(posedge clk);
    if (inj_find_and_flip(ECC_SD, ref_arch[9], 8'h0, 8'(1 << g)) < 0)
      fail($sformatf("%s: no store slot holds the data of line %h", what, line_b << 6));
    commit_hold = 0;
    wait_ops_done();
    unsend(bytes, drop, old_bytes);
    wm_fence(3000, what, fence_at);
    push(load);
    pm_wait_ops_done(3000, what);
    drain();

    if (wm_count_aw(line_a) != 1 || wm_count_aw(line_b) != 0)
      fail($sformatf(
           "%s: %0d AWs of line %h and %0d of line %h, expected 1 and 0",
           what,
           wm_count_aw(
               line_a
           ),
           line_a << 6,
           wm_count_aw(
               line_b
           ),
           line_b << 6
           ));
    elog_drain(entries, dropped);
    wm_check_one_entry(entries, dropped, 4, line_b, -1, what);
    expect_status(32'h1, what);
  end
  inj_clear();
endtask

// ---------------------------------------------------------------------------
// Fence after a response that never comes
// ---------------------------------------------------------------------------

// A read whose beat never comes and a write whose B never comes no longer
// hold the fence once they have timed out; new traffic runs, then reset
task automatic test_fence_after_timeout();
  wm_setup();
  for (int round = 0; round < 6; round++) begin
    bit write = round % 2;
    int limit = 64 + $urandom_range(100);
    longint unsigned va = region_addr(PAGE * (1 + round) + 64 * $urandom_range(60));
    longint unsigned line = pm_line(va, write);
    string what = $sformatf("round %0d (%s)", round, write ? "write" : "read");
    longint unsigned fence_at, issued_at;
    int id = -1;
    wm_round_start();
    reg_wr(REG_IRQ_ENABLE, 32'h3);
    set_arch(8, random_vreg());
    if (write) begin
      reg_wr(REG_WR_WDOG, 32'(limit));
      wr_hold[line] = NEVER;
      push(mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, va, 8));
      wm_wait_aw(line, 0, 2000, what, id, issued_at);
      wr_hold.delete(line);
    end else begin
      reg_wr(REG_RD_WDOG, 32'(limit));
      rd_timeout[line] = NEVER;
      push(mk_op(0, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, va, 8));
      issued_at = 0;
      for (int waited = 0; issued_at == 0; waited++) begin
        @(posedge clk);
        for (int i = 0; i < AXI_IDS; i++)
        if (rd_busy[i] && u_axi.reads[i].busy && u_axi.reads[i].line == line) begin
          issued_at = now;
          id = i;
        end
        if (waited > 2000) fail($sformatf("%s: no read of line %h", what, line << 6));
      end
    end
    pm_wait_ops_done(3000, what);
    wm_fence(3000, what, fence_at);
    if (fence_at < issued_at + longint'(limit))
      fail($sformatf(
           "%s: fence accepted %0d cycles after the request, before its timeout at %0d",
           what,
           fence_at - issued_at,
           limit
           ));

    // Traffic on other lines after the fence, checked by the model
    for (int n = 0; n < 6; n++)
    push(mk_op(
         n % 2,
         UMOP_NORMAL,
         64,
         64,
         16,
         16,
         0,
         1,
         0,
         0,
         region_addr(
             PAGE * (12 + n) + 128 * $urandom_range(30)
         ),
         16
         ));
    pm_wait_ops_done(3000, what);
    begin
      elog_t entries[$];
      int dropped;
      elog_drain(entries, dropped);
      if (write) wm_check_one_entry(entries, dropped, 3, line, id, what);
      else if (entries.size() != 0 || dropped != 0)
        fail($sformatf("%s: log%s after a read timeout", what, elog_str(entries)));
    end
    reset_dut(3);
    rd_timeout.delete(line);
    check_regs_after_reset(what);
  end
endtask

// ---------------------------------------------------------------------------
// Reset in mid-traffic
// ---------------------------------------------------------------------------

// One op that completes without memory traffic, so that it can be committed
// at the earliest cycle after reset
function automatic op_t quick_op();
  op_t op = mk_op($urandom_range(1), UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, region_addr(PAGE), 8);
  if ($urandom_range(1)) op.vl = 0;
  else op.width = 3'd3;
  return op;
endfunction

// Models answer the first requests after reset as early as they can
function automatic void fast_models();
  u_axi.ar_ready_percent = 100;
  u_axi.aw_ready_percent = 100;
  u_axi.w_ready_percent = 100;
  u_axi.rd_min_latency = 1;
  u_axi.rd_max_latency = 3;
  u_axi.wr_min_latency = 1;
  u_axi.wr_max_latency = 3;
  u_tlb.min_latency = 1;
  u_tlb.max_latency = 1;
  u_tlb.miss_percent = 0;
  disp_gap_percent = 0;
  commit_max_delay = 0;
endfunction

// Reset now, with ops for the first cycle after it and an APB access there
task automatic reset_with_first_cycle(int round, string what);
  logic [31:0] data;
  reset_request = 2 + $urandom_range(3);
  while (rst_n) @(negedge clk);
  fast_models();
  if (round % 3 == 0) push(quick_op());
  for (int n = 0; n < 12; n++) push(random_op(REGION_VA, REGION_PAGES * PAGE, 2));
  first_cycle_accesses = 1;
  @(reset_exit_ev);
  if (round % 2) begin
    reg_wr(REG_IRQ_ENABLE, 32'h5);
    reg_rd(REG_IRQ_ENABLE, data);
    if (data[2:0] != 3'h5)
      fail($sformatf("%s: IRQ_ENABLE = %h after a write in the first cycle", what, data));
    reg_wr(REG_IRQ_ENABLE, 32'h0);
  end else begin
    reg_rd(12'h000, data);
    if (data != 32'h4F4A5610)
      fail($sformatf("%s: ID = %h in the first cycle after reset", what, data));
  end
  if (!first_cycle_dispatch)
    fail($sformatf("%s: no op offered in the first cycle after reset", what));
  check_regs_after_reset(what);
  drain();
  stress_models();
endtask

// Reset with reads and writes outstanding, during store capture, with a kill
// in the cycle before reset and with every core input raised in the reset
// cycle itself
task automatic test_reset_in_flight();
  map_region(REGION_VA, REGION_PAGES);
  stress_models();
  redispatch_percent = 0;
  for (int round = 0; round < 12; round++) begin
    int kind = round % 4;
    string what = $sformatf(
        "round %0d (%s)",
        round,
        kind == 0 ? "reads and writes out" :
                            kind == 1 ? "store capture" : kind == 2 ? "kill before reset" :
                            "inputs in the reset cycle"
    );
    int waited = 0;
    wait_ops_done();
    drain();
    set_arch(0, random_vreg());
    case (kind)
      0: begin
        u_axi.rd_min_latency = 80;
        u_axi.rd_max_latency = 200;
        u_axi.wr_min_latency = 80;
        u_axi.wr_max_latency = 200;
        // Each store ahead of two LMUL-8 loads, which have groups of their own
        // and need no old values. Commit is in order, so a store behind the
        // loads would only perform after their reads.
        for (int r = 8; r < 16; r++) set_arch(r, random_vreg());
        for (int n = 0; n < 12; n++)
        push(mk_op(
             n % 3 == 0,
             UMOP_NORMAL,
             64,
             64,
             64,
             64,
             0,
             1,
             0,
             0,
             region_addr(
                 PAGE * (1 + n) + 64 * $urandom_range(50)
             ),
             (n % 3 == 0) ? 8 : 8 + 8 * (n % 3)
             ));
        while (port_rd_out < 4 || port_wr_out < 2) begin
          @(posedge clk);
          if (++waited > 4000)
            fail($sformatf(
                 "%s: %0d reads and %0d writes out, expected at least 4 and 2",
                 what,
                 port_rd_out,
                 port_wr_out
                 ));
        end
      end
      1: begin
        for (int r = 8; r < 16; r++) set_arch(r, random_vreg());
        push(mk_op(
             1,
             UMOP_NORMAL,
             64,
             64,
             64,
             64,
             0,
             $urandom_range(
                 1
             ),
             0,
             0,
             region_addr(
                 PAGE * $urandom_range(1, 20)
             ),
             8
             ));
        while (!m_vrfb_valid) begin
          @(negedge clk);
          if (++waited > 2000) fail($sformatf("%s: no capture read on port B", what));
        end
        repeat ($urandom_range(3)) @(negedge clk);
      end
      2: begin
        // Commits wait until the kill is driven, because an op committed
        // between the choice and the kill could no longer be killed
        commit_hold = 1;
        for (int n = 0; n < 6; n++) push(random_op(REGION_VA, REGION_PAGES * PAGE, 0));
        while (rob.size() < 2 || !rob[rob.size()-1].accepted) begin
          @(posedge clk);
          if (++waited > 4000) fail($sformatf("%s: ops not accepted", what));
        end
        kill_request_seq = rob[$urandom_range(rob.size()-1)].seq;
        kill_request_at  = now;
        while (!s_kill_valid) begin
          @(negedge clk);
          if (++waited > 4000) fail($sformatf("%s: the kill was never driven", what));
        end
        commit_hold = 0;
      end
      default: begin
        commit_hold = 1;
        for (int n = 0; n < 6; n++) push(random_op(REGION_VA, REGION_PAGES * PAGE, 0));
        while (!(rob.size() != 0 && rob[0].completed && rob.size() > 1 &&
                 rob[rob.size()-1].accepted)) begin
          @(posedge clk);
          if (++waited > 4000) fail($sformatf("%s: no completed op to commit in reset", what));
        end
        reset_cycle_commit_tag = rob[0].tag;
        reset_cycle_kill_tag = rob[rob.size()-1].tag;
        reset_cycle_drive = 1;
        commit_hold = 0;
      end
    endcase
    reset_with_first_cycle(round, what);
  end
endtask

// Errors logged and the interrupt raised before a reset in mid-traffic: the
// log, the status, the enables and the limits are back at their reset values
task automatic test_reset_errors();
  map_region(REGION_VA, REGION_PAGES);
  quick_models();
  redispatch_percent = 0;
  for (int round = 0; round < 6; round++) begin
    longint unsigned va = REGION_VA + longint'((REGION_PAGES + 8 + round) * PAGE);
    string what = $sformatf("round %0d", round);
    int waited = 0;
    logic [31:0] status;
    wait_ops_done();
    drain();
    reg_wr(REG_IRQ_ENABLE, 32'h7);
    reg_wr(REG_RD_WDOG, 32'h2000 + $urandom_range(16'hDFFF));
    reg_wr(REG_WR_WDOG, 32'h2000 + $urandom_range(16'hDFFF));

    // Up to seven BRESP errors, so the log can also overflow. The page lies
    // outside the region of the random ops, which must log nothing after reset.
    map_page(va >> 12, region_ppn(va >> 12));
    for (int r = 0; r < 2 + round; r++) wr_err[pm_line(va+64*r, 1)] = 2'($urandom_range(2, 3));
    set_arch(8, random_vreg());
    push(mk_op(1, UMOP_NORMAL, 64, 64, 64, 64, 0, 1, 0, 0, va, 8));
    while (!irq) begin
      @(posedge clk);
      if (++waited > 3000) fail($sformatf("%s: no irq after BRESP errors", what));
    end
    for (int n = 0; n < 30; n++) push(random_op(REGION_VA, REGION_PAGES * PAGE, 2));
    repeat (50 + $urandom_range(200)) @(posedge clk);
    reg_rd(REG_ELOG_STATUS, status);
    if (status[2:0] == 0) fail($sformatf("%s: ELOG_STATUS = %h before reset", what, status));
    reset_with_first_cycle(round, what);
  end
endtask

// Corrected-error counts and a write timeout before a reset are cleared by it
task automatic test_reset_ecc_state();
  wm_setup();
  for (int round = 0; round < 4; round++) begin
    longint unsigned va = region_addr(PAGE * (2 + round) + 64 * $urandom_range(60));
    longint unsigned held_va, line;
    string what = $sformatf("round %0d", round);
    int rb, sd, oi, aw_id, waited = 0;
    longint unsigned aw_at;
    wm_round_start();
    inj_clear();
    reg_wr(REG_IRQ_ENABLE, 32'h7);
    reg_wr(REG_WR_WDOG, 32'd100);
    inj_every[ECC_RB] = 1;
    inj_every[ECC_SD] = 1;
    set_arch(8, random_vreg());
    push(mk_op(0, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, va + 4096, 8));
    push(mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, va + 8192, 16));
    pm_wait_ops_done(3000, what);
    drain();
    inj_clear();
    ce_read(rb, sd, oi);
    if (rb == 0 || sd == 0)
      fail($sformatf("%s: CE_RB = %0d and CE_SD = %0d after single errors", what, rb, sd));

    // The write that never gets its B lies outside the region of the random
    // ops, because a load of its line may read the bytes from before it
    held_va = REGION_VA + longint'((REGION_PAGES + 8 + round) * PAGE + 64 * $urandom_range(60));
    map_page(held_va >> 12, region_ppn(held_va >> 12));
    line = pm_line(held_va, 1);
    wr_hold[line] = NEVER;
    push(mk_op(1, UMOP_NORMAL, 64, 64, 8, 8, 0, 1, 0, 0, held_va, 8));
    wm_wait_aw(line, 0, 2000, what, aw_id, aw_at);
    wr_hold.delete(line);
    while (!irq) begin
      @(posedge clk);
      if (++waited > 1000) fail($sformatf("%s: no irq after a write timeout", what));
    end
    for (int n = 0; n < 20; n++) push(random_op(REGION_VA, REGION_PAGES * PAGE, 2));
    repeat (20 + $urandom_range(100)) @(posedge clk);
    reset_with_first_cycle(round, what);
    map_region(REGION_VA, REGION_PAGES);
    quick_models();
  end
endtask

// ---------------------------------------------------------------------------
// APB during traffic
// ---------------------------------------------------------------------------

// Listed registers other than ELOG_POP, which has no read value
function automatic bit apb_listed(logic [11:0] addr);
  return addr inside {12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h020, 12'h024,
                      12'h028, 12'h030, 12'h034, 12'h038, 12'h03C, 12'h040};
endfunction

function automatic logic [11:0] apb_unlisted();
  logic [11:0] addr;
  do addr = {$urandom_range(12'hFFF) >> 2, 2'b00}; while (apb_listed(addr));
  return addr;
endfunction

// Random APB reads and writes beside a random mix of ops. No op logs an
// error, so the status, log and counters stay zero and irq stays low.
task automatic test_apb_during_traffic();
  int expect_rd = WDOG_RESET;
  int expect_wr = WDOG_RESET;
  logic [2:0] expect_enable = 0;
  bit done = 0;
  int accesses = 0;
  map_region(REGION_VA, REGION_PAGES);
  stress_models();
  kill_per_mille = 5;
  for (int n = 0; n < 600; n++) push(random_op(REGION_VA, REGION_PAGES * PAGE, 3));
  fork
    begin
      wait_ops_done();
      done = 1;
    end
    begin
      while (!done) begin
        logic [31:0] data, value;
        logic [11:0] addr;
        bit slverr;
        int pick = $urandom_range(9);
        value = $urandom();
        case (pick)
          0, 1: begin
            // Large limits or off, so no read or write of this mix times out
            addr = pick ? REG_WR_WDOG : REG_RD_WDOG;
            if ($urandom_range(4) == 0) value[15:0] = 0;
            else value[15:0] = 16'($urandom_range(16'h0400, 16'hFFFF));
            reg_wr(addr, value);
            if (pick) expect_wr = value[15:0];
            else expect_rd = value[15:0];
          end
          2: begin
            reg_wr(REG_IRQ_ENABLE, value);
            expect_enable = value[2:0];
          end
          3: reg_wr(12'h020 + 12'(4 * $urandom_range(2)), value);
          4: reg_wr(REG_ELOG_POP, value);
          5: reg_wr(REG_IRQ_STATUS, value);
          6, 7: begin
            addr = apb_unlisted();
            if ($urandom_range(1)) begin
              u_apb.write(addr, value, slverr);
              if (!slverr)
                fail($sformatf("APB: write of unlisted address %h without pslverr", addr));
            end else begin
              u_apb.read(addr, data, slverr);
              if (!slverr || data != 0)
                fail($sformatf(
                     "APB: read of unlisted address %h gave %h, pslverr %0d", addr, data, slverr));
            end
          end
          default: begin
            logic [11:0] regs[13] = '{
                12'h000,
                12'h004,
                12'h008,
                12'h00C,
                12'h010,
                12'h014,
                12'h020,
                12'h024,
                12'h028,
                12'h030,
                12'h034,
                12'h038,
                12'h03C
            };
            logic [31:0] want, mask;
            addr = regs[$urandom_range(12)];
            reg_rd(addr, data);
            mask = 32'hFFFF_FFFF;
            case (addr)
              12'h000: want = 32'h4F4A5610;
              12'h004: want = {8'd32, 8'd64, 16'd512};
              12'h008: {want, mask} = {32'(expect_rd), 32'hFFFF};
              12'h00C: {want, mask} = {32'(expect_wr), 32'hFFFF};
              12'h014: {want, mask} = {32'(expect_enable), 32'h7};
              default: want = 0;
            endcase
            if ((data & mask) != want)
              fail($sformatf(
                   "APB: register %h reads %h, expected %h under mask %h", addr, data, want, mask));
          end
        endcase
        accesses++;
        if (irq) fail("irq high with no error logged");
        repeat ($urandom_range(6)) @(posedge clk);
      end
    end
  join
  info($sformatf("APB accesses during traffic: %0d", accesses));
  if (accesses < 200) fail($sformatf("only %0d APB accesses during the traffic", accesses));
  reg_wr(REG_RD_WDOG, WDOG_RESET);
  reg_wr(REG_WR_WDOG, WDOG_RESET);
endtask
