// Figures without a target: ordered indexed ops and dense segment loads and stores

// Memory, TLB and core of the targets
function automatic void perf_list_models(int pages);
  map_region(REGION_VA, pages);
  u_axi.rd_min_latency = 60;
  u_axi.rd_max_latency = 60;
  u_axi.wr_min_latency = 20;
  u_axi.wr_max_latency = 20;
  u_axi.ar_ready_percent = 100;
  u_axi.aw_ready_percent = 100;
  u_axi.w_ready_percent = 100;
  u_tlb.min_latency = 2;
  u_tlb.max_latency = 2;
  disp_gap_percent = 0;
  commit_max_delay = 0;
endfunction

// Physical blocks no architectural register uses, for raw loads
function automatic void perf_free_blocks(output int blocks[$]);
  blocks.delete();
  for (int b = 0; b < NUM_BLOCKS; b++) if (block_refs[b] == 0) blocks.push_back(b);
  if (blocks.size() < 3) fail("tb: fewer than three free register blocks for raw loads");
endfunction

// vloxei64 and vsoxei64 with random indices over 1 MiB at LMUL 8. The
// ordered forms issue one read (one write) at a time, so these figures sit far
// below the unordered gather's. Reads or writes per line divide the AXI
// requests by the distinct lines of each op's elements.
task automatic test_perf_ordered(bit store);
  int ops = 6;
  int elements = 0, lines = 0, requests;
  int blocks[$];
  int index_base = 0, next_dest = 0;
  longint unsigned offsets[$];
  longint unsigned cycles;
  real per_cycle, per_line;
  string name = store ? "vsoxei64_random" : "vloxei64_random";
  string requests_name = store ? "writes" : "reads";
  perf_list_models(272);

  // Random 8-byte offsets, one set for every op
  for (int i = 0; i < 64; i++) offsets.push_back(longint'($urandom_range(1024 * 1024 / 8 - 1)) * 8);
  if (store) begin
    set_indices(24, 8, offsets);
    for (int r = 8; r < 16; r++) set_arch(r, random_vreg());
  end else begin
    perf_free_blocks(blocks);
    index_base = blocks[0] * 8;
    for (int r = 0; r < 8; r++) begin
      vreg_t v;
      for (int i = 0; i < 8; i++) v[i*64+:64] = offsets[r*8+i];
      vrf[index_base+r] = v;
    end
  end

  u_axi.perf_clear();
  for (int n = 0; n < ops; n++) begin
    longint unsigned base = REGION_VA + longint'(8 * $urandom_range(2000));
    longint unsigned touched[longint unsigned];
    op_t op = mk_list(store, 3, 64, 64, 64, 0, 64, 0, 1, 1, 1, base, 0, 8, 24);
    if (!store) begin
      op.raw = 1;
      op.vs2 = index_base;
      op.vmask = blocks[1] * 8;
      op.vd = blocks[2+next_dest] * 8;
      next_dest = (next_dest + 1) % (blocks.size() - 2);
    end
    foreach (offsets[i]) touched[(base+offsets[i])>>6] = 1;
    lines += touched.num();
    elements += op.vl;
    push(op);
  end
  drain();

  if (store) begin
    requests = u_axi.aw_count;
    cycles   = u_axi.last_b - u_axi.first_aw + 1;
  end else begin
    requests = u_axi.ar_count;
    cycles   = u_axi.last_r - u_axi.first_ar + 1;
  end
  per_cycle = real'(elements) / real'(cycles);
  per_line  = real'(requests) / real'(lines);
  $display("PERF %s %0.3f elements/cycle, %0.2f %s per line (%0d over %0d lines), no target", name,
           per_cycle, per_line, requests_name, requests, lines);
endtask

// vlseg2e32, vlseg4e16 and vlseg8e8 at LMUL 1, or the vsseg stores of the
// same shapes, back to back on line-aligned bases. Each line holds 16, 32 or
// 64 field elements, and a line with more than eight pieces is read (written)
// once per eight pieces. The stores read v8 onwards through the core model.
task automatic test_perf_segment(int fields, bit store);
  int ops = 64;
  int eew = 64 / fields;
  int blocks[$];
  int slots, next_dest = 0, elements = 0, lines = 0, requests;
  longint unsigned cycles;
  real per_cycle, lines_per_cycle, per_line;
  string name = $sformatf("%s%0de%0d_lmul1", store ? "vsseg" : "vlseg", fields, eew);
  string requests_name = store ? "writes" : "reads";
  perf_list_models(REGION_PAGES);
  if (!store) begin
    perf_free_blocks(blocks);
    slots = (blocks.size() - 1) * (8 / fields);
  end

  u_axi.perf_clear();
  for (int n = 0; n < ops; n++) begin
    longint unsigned base = REGION_VA + longint'(n * 512);
    int vl = vlmax(eew, 8);
    op_t op = mk_list(store, 0, eew, eew, 8, fields - 1, vl, 0, 1, 1, 1, base, 0, store ? 8 : 0, 0);
    if (!store) begin
      op.raw = 1;
      op.vmask = blocks[0] * 8;
      op.vd = blocks[1+next_dest/(8/fields)] * 8 + (next_dest % (8 / fields)) * fields;
      next_dest = (next_dest + 1) % slots;
    end
    elements += vl * fields;
    lines += vl * fields * eew / 8 / 64;
    push(op);
  end
  drain();

  if (store) begin
    requests = u_axi.aw_count;
    cycles   = u_axi.last_b - u_axi.first_aw + 1;
  end else begin
    requests = u_axi.ar_count;
    cycles   = u_axi.last_r - u_axi.first_ar + 1;
  end
  per_cycle = real'(elements) / real'(cycles);
  lines_per_cycle = real'(lines) / real'(cycles);
  per_line = real'(requests) / real'(lines);
  $display(
      "PERF %s %0.3f elements/cycle, %0.3f lines/cycle, %0.2f %s per line (%0d over %0d lines), no target",
      name, per_cycle, lines_per_cycle, per_line, requests_name, requests, lines);
endtask

`OJV_TEST(750, test_perf_ordered(test_a0))
`OJV_TEST(751, test_perf_segment(test_a0, test_a1))
