// Top-level testbench of ojv_lsu: core, vector issue, VRF, scoreboard and tests
// Model arithmetic mixes int with narrow port fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module ojv_tb_top;
  import ojv_ref_pkg::*;

  localparam int NUM_TAGS = 64;
  localparam int NUM_BLOCKS = NUM_PREGS / 8;
  localparam int WATCHDOG = 20000;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  // DUT ports
  logic s_disp_valid, s_disp_ready;
  logic [5:0] s_disp_tag;
  logic s_disp_store;
  logic [1:0] s_disp_mop;
  logic [4:0] s_disp_umop;
  logic [2:0] s_disp_nf;
  logic [2:0] s_disp_width;
  logic s_disp_vm;
  logic [7:0] s_disp_vtype;
  logic s_disp_vill;
  logic [9:0] s_disp_vl, s_disp_vstart;
  logic [63:0] s_disp_base, s_disp_stride;
  logic [6:0] s_disp_vd, s_disp_vs2, s_disp_vmask, s_disp_vdold;
  logic s_commit_valid;
  logic [5:0] s_commit_tag;
  logic s_kill_valid;
  logic [5:0] s_kill_tag;
  logic s_fence_valid, s_fence_ready;
  logic m_cpl_valid;
  logic [5:0] m_cpl_tag;
  logic m_cpl_trap;
  logic [4:0] m_cpl_cause;
  logic [9:0] m_cpl_vstart;
  logic m_cpl_vl_valid;
  logic [9:0] m_cpl_vl;
  logic m_vrfa_valid;
  logic [6:0] m_vrfa_reg;
  logic [511:0] s_vrfa_data;
  logic m_vrfb_valid;
  logic [6:0] m_vrfb_reg;
  logic [511:0] s_vrfb_data;
  logic m_vrfw_valid;
  logic [6:0] m_vrfw_reg;
  logic [511:0] m_vrfw_data;
  logic [63:0] m_vrfw_be;
  logic m_tlb_valid;
  logic [51:0] m_tlb_vpn;
  logic m_tlb_store;
  logic s_tlb_valid;
  logic [1:0] s_tlb_status;
  logic [35:0] s_tlb_ppn;
  logic m_axi_arvalid, m_axi_arready;
  logic [ 5:0] m_axi_arid;
  logic [47:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic m_axi_rvalid, m_axi_rready;
  logic [5:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_awvalid, m_axi_awready;
  logic [ 5:0] m_axi_awid;
  logic [47:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic m_axi_wvalid, m_axi_wready;
  logic [511:0] m_axi_wdata;
  logic [63:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready;
  logic [5:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic s_apb_psel, s_apb_penable, s_apb_pwrite;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata, s_apb_prdata;
  logic s_apb_pready, s_apb_pslverr;
  logic irq;

  ojv_lsu dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_disp_valid  (s_disp_valid),
      .s_disp_ready  (s_disp_ready),
      .s_disp_tag    (s_disp_tag),
      .s_disp_store  (s_disp_store),
      .s_disp_mop    (s_disp_mop),
      .s_disp_umop   (s_disp_umop),
      .s_disp_nf     (s_disp_nf),
      .s_disp_width  (s_disp_width),
      .s_disp_vm     (s_disp_vm),
      .s_disp_vtype  (s_disp_vtype),
      .s_disp_vill   (s_disp_vill),
      .s_disp_vl     (s_disp_vl),
      .s_disp_vstart (s_disp_vstart),
      .s_disp_base   (s_disp_base),
      .s_disp_stride (s_disp_stride),
      .s_disp_vd     (s_disp_vd),
      .s_disp_vs2    (s_disp_vs2),
      .s_disp_vmask  (s_disp_vmask),
      .s_disp_vdold  (s_disp_vdold),
      .s_commit_valid(s_commit_valid),
      .s_commit_tag  (s_commit_tag),
      .s_kill_valid  (s_kill_valid),
      .s_kill_tag    (s_kill_tag),
      .s_fence_valid (s_fence_valid),
      .s_fence_ready (s_fence_ready),
      .m_cpl_valid   (m_cpl_valid),
      .m_cpl_tag     (m_cpl_tag),
      .m_cpl_trap    (m_cpl_trap),
      .m_cpl_cause   (m_cpl_cause),
      .m_cpl_vstart  (m_cpl_vstart),
      .m_cpl_vl_valid(m_cpl_vl_valid),
      .m_cpl_vl      (m_cpl_vl),
      .m_vrfa_valid  (m_vrfa_valid),
      .m_vrfa_reg    (m_vrfa_reg),
      .s_vrfa_data   (s_vrfa_data),
      .m_vrfb_valid  (m_vrfb_valid),
      .m_vrfb_reg    (m_vrfb_reg),
      .s_vrfb_data   (s_vrfb_data),
      .m_vrfw_valid  (m_vrfw_valid),
      .m_vrfw_reg    (m_vrfw_reg),
      .m_vrfw_data   (m_vrfw_data),
      .m_vrfw_be     (m_vrfw_be),
      .m_tlb_valid   (m_tlb_valid),
      .m_tlb_vpn     (m_tlb_vpn),
      .m_tlb_store   (m_tlb_store),
      .s_tlb_valid   (s_tlb_valid),
      .s_tlb_status  (s_tlb_status),
      .s_tlb_ppn     (s_tlb_ppn),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq)
  );

  ojv_tb_tlb u_tlb (
      .clk         (clk),
      .rst_n       (rst_n),
      .m_tlb_valid (m_tlb_valid),
      .m_tlb_vpn   (m_tlb_vpn),
      .m_tlb_store (m_tlb_store),
      .s_tlb_valid (s_tlb_valid),
      .s_tlb_status(s_tlb_status),
      .s_tlb_ppn   (s_tlb_ppn)
  );

  ojv_tb_axi u_axi (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  ojv_tb_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  // ---------------------------------------------------------------------------
  // Core and vector issue settings
  // ---------------------------------------------------------------------------
  int disp_gap_percent = 0;
  int commit_max_delay = 0;
  int kill_per_mille = 0;
  bit kill_presented_draws = 0;
  int redispatch_percent = 50;
  bit check_kill_latency = 0;
  bit trace_ops = 0;
  bit commit_hold = 0;
  bit break_contract = 0;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  typedef struct {
    op_t op;
    dec_t d;
    int tag;
    int seq;
    bit accepted;
    bit completed;
    bit commit_sent;
    longint unsigned accepted_at;
    longint unsigned completed_at;
    longint unsigned commit_at;
    cpl_t expected;
    cpl_t got;
    dec_t cd;
    bit renamed;
    int arch_block;
    int new_block;
    int old_block;
    bit [NUM_BLOCKS-1:0] src_blocks;
    vreg_t snap[8];
    longint unsigned kill_at;
    bit kill_at_accept;
  } entry_t;

  // kill_after value of push: the core kills the op in the cycle it is accepted
  localparam int KILL_AT_ACCEPT = -2;

  // Program templates: ops still to dispatch, in program order
  op_t program_ops[$];
  int program_kill_after[$];
  int program_barrier[$];

  entry_t rob[$];
  int tag_free[$];
  int seq_next = 0;
  longint unsigned now = 0;
  longint unsigned last_progress = 0;

  vreg_t vrf[NUM_PREGS];
  vreg_t ref_arch[32];
  int block_map[4];
  int block_refs[NUM_BLOCKS];
  longint unsigned block_freed_at[NUM_BLOCKS];
  longint unsigned reg_ready_at[NUM_PREGS];

  // VRF monitor
  int owner_seq[NUM_PREGS];
  bit [63:0] written[NUM_PREGS];
  bit [63:0] no_write[NUM_PREGS];
  bit [63:0] rewritten[NUM_PREGS];

  // VRF read pipes
  logic pipe_a_valid, pipe_b_valid;
  logic [6:0] pipe_a_reg, pipe_b_reg;

  // Statistics and hooks
  int completions = 0, commits = 0, kills = 0, kills_ops = 0, traps = 0, trims = 0;
  int kills_at_accept = 0;
  int dropped_completions = 0;
  int accepts = 0;
  longint unsigned last_kill_at = 0;
  bit kill_pending_latency = 0;
  int max_kill_latency = 0;
  int kill_request_seq = -1;
  longint unsigned kill_request_at = 0;
  int reset_request = 0;
  bit first_cycle_accesses = 0;
  bit first_cycle_dispatch = 0;
  int fence_request = 0;
  int fence_done = 0;
  event reset_exit_ev;

  // Port-level view of requests without a response, and TLB requests by page
  typedef struct {
    longint unsigned vpn;
    longint unsigned at;
  } tlb_event_t;

  int port_tlb_out = 0;
  int port_rd_out = 0;
  int port_wr_out = 0;
  bit fence_ready_strict = 0;
  bit log_tlb = 0;
  tlb_event_t tlb_log[$];
  longint unsigned last_tlb_reply_at = 0;
  longint unsigned fence_accept_at = 0;

  // Page-table entries a store saw at its check, by sequence number
  pte_t check_pte[int][longint unsigned];

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int rob_find_tag(int tag);
    foreach (rob[i]) if (rob[i].accepted && rob[i].tag == tag) return i;
    return -1;
  endfunction

  function automatic int rob_find_seq(int seq);
    foreach (rob[i]) if (rob[i].seq == seq) return i;
    return -1;
  endfunction

  function automatic int phys(int arch_reg);
    return block_map[arch_reg/8] * 8 + arch_reg % 8;
  endfunction

  string block_note[NUM_BLOCKS];
  bit block_killed[NUM_BLOCKS];

  // Reads already under way for a killed op may still arrive for a few cycles
  localparam int KILL_READ_WINDOW = 4;

  function automatic void block_release(int b, string why = "", bit by_kill = 0);
    block_note[b]   = $sformatf("%s at cycle %0d", why, now);
    block_killed[b] = by_kill;
    block_refs[b]--;
    if (block_refs[b] < 0) fail($sformatf("tb: block %0d released too often", b));
    if (block_refs[b] == 0) block_freed_at[b] = now;
  endfunction

  function automatic int block_alloc();
    int candidates[$];
    for (int b = 0; b < NUM_BLOCKS; b++)
    if (block_refs[b] == 0 && now > block_freed_at[b]) candidates.push_back(b);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic vreg_t random_vreg();
    vreg_t v;
    for (int k = 0; k < 16; k++) v[k*32+:32] = $urandom();
    return v;
  endfunction

  function automatic bit reg_ready(int r);
    return now >= reg_ready_at[r];
  endfunction

  // Initial architectural state: four blocks on random physical blocks
  function automatic void init_state();
    int order[$];
    for (int b = 0; b < NUM_BLOCKS; b++) begin
      order.push_back(b);
      block_refs[b] = 0;
      block_freed_at[b] = 0;
    end
    order.shuffle();
    for (int a = 0; a < 4; a++) begin
      block_map[a] = order[a];
      block_refs[order[a]] = 1;
    end
    for (int r = 0; r < NUM_PREGS; r++) begin
      vrf[r] = random_vreg();
      reg_ready_at[r] = 0;
      owner_seq[r] = -1;
      written[r] = 0;
      no_write[r] = 0;
      rewritten[r] = 0;
    end
    for (int a = 0; a < 32; a++) ref_arch[a] = vrf[phys(a)];
    tag_free.delete();
    for (int t = 0; t < NUM_TAGS; t++) tag_free.push_back(t);
    tag_free.shuffle();
  endfunction

  // Architectural register write by a test (no op in flight)
  function automatic void set_arch(int a, vreg_t v);
    ref_arch[a]  = v;
    vrf[phys(a)] = v;
  endfunction

  // ---------------------------------------------------------------------------
  // VRF model: write port with the exactly-once monitor, read ports
  // ---------------------------------------------------------------------------
  function automatic void vrf_write_port();
    int r, i;
    if (!m_vrfw_valid) return;
    r = m_vrfw_reg;
    if (owner_seq[r] < 0)
      fail($sformatf("VRF: write to p%0d (be %h), which no live load owns", r, m_vrfw_be));
    i = rob_find_seq(owner_seq[r]);
    if ((written[r] & m_vrfw_be) != 0 && i >= 0 && rob[i].d.indexed) begin
      // Restore of a trapping indexed load; checked at its completion
      rewritten[r] |= written[r] & m_vrfw_be;
    end else if ((written[r] & m_vrfw_be) != 0) begin
      fail($sformatf(
           "VRF: bytes %h of p%0d written twice by tag %0d (%s)",
           written[r] & m_vrfw_be,
           r,
           rob[i].tag,
           op_str(
               rob[i].op
           )
           ));
    end
    if ((no_write[r] & m_vrfw_be) != 0) begin
      i = rob_find_seq(owner_seq[r]);
      fail($sformatf(
           "VRF: prestart bytes %h of p%0d written by tag %0d (%s)",
           no_write[r] & m_vrfw_be,
           r,
           rob[i].tag,
           op_str(
               rob[i].op
           )
           ));
    end
    written[r] |= m_vrfw_be;
    for (int k = 0; k < 64; k++) if (m_vrfw_be[k]) vrf[r][k*8+:8] = m_vrfw_data[k*8+:8];
  endfunction

  function automatic void vrf_read_check(logic [6:0] r, string port);
    if (block_refs[r/8] == 0 && !(block_killed[r/8] && now <= block_freed_at[r/8] + KILL_READ_WINDOW))
      fail($sformatf(
           "VRF: port %s reads p%0d at cycle %0d, which no op may read (last released: %s)",
           port,
           r,
           now,
           block_note[r/8]
           ));
    if (owner_seq[r] >= 0)
      fail($sformatf("VRF: port %s reads p%0d while a live load writes it", port, r));
  endfunction

  function automatic void vrf_read_ports();
    s_vrfa_data  <= pipe_a_valid ? vrf[pipe_a_reg] : random_vreg();
    s_vrfb_data  <= pipe_b_valid ? vrf[pipe_b_reg] : random_vreg();
    pipe_a_valid <= rst_n && m_vrfa_valid;
    pipe_a_reg   <= m_vrfa_reg;
    pipe_b_valid <= rst_n && m_vrfb_valid;
    pipe_b_reg   <= m_vrfb_reg;
    if (rst_n && m_vrfa_valid) vrf_read_check(m_vrfa_reg, "A");
    if (rst_n && m_vrfb_valid) vrf_read_check(m_vrfb_reg, "B");
  endfunction

  // ---------------------------------------------------------------------------
  // Core: acceptance, completion, commit, kill
  // ---------------------------------------------------------------------------
  function automatic void take_ownership(int idx);
    entry_t e = rob[idx];
    if (!(e.renamed || (e.op.raw && !e.op.store)) || !e.d.legal || e.d.noop) return;
    for (int r = 0; r < e.d.group_regs; r++) begin
      int p = e.op.vd + r;
      owner_seq[p] = e.seq;
      written[p]   = 0;
      rewritten[p] = 0;
      for (int k = 0; k < 64; k++) no_write[p][k] = is_prestart(e.op, e.d, r, k);
    end
  endfunction

  function automatic void drop_ownership(int idx);
    for (int p = 0; p < NUM_PREGS; p++) if (owner_seq[p] == rob[idx].seq) owner_seq[p] = -1;
  endfunction

  function automatic void release_sources(int idx, string why);
    for (int b = 0; b < NUM_BLOCKS; b++)
    if (rob[idx].src_blocks[b])
      block_release(b, $sformatf(
                    "source of tag %0d %s after %s", rob[idx].tag, op_str(rob[idx].op), why),
                    why == "kill");
    rob[idx].src_blocks = 0;
  endfunction

  function automatic void handle_accept();
    int idx;
    if (!(s_disp_valid && s_disp_ready)) return;
    idx = rob.size() - 1;
    if (idx < 0 || rob[idx].accepted) fail("tb: dispatch handshake without a presented op");
    rob[idx].accepted = 1;
    rob[idx].accepted_at = now;
    if (trace_ops)
      info($sformatf(
           "accept tag %0d seq %0d at cycle %0d: %s",
           rob[idx].tag,
           rob[idx].seq,
           now,
           op_str(
               rob[idx].op
           )
           ));
    accepts++;
    take_ownership(idx);
    if (kill_pending_latency) begin
      int latency = int'(now - last_kill_at);
      kill_pending_latency = 0;
      if (latency > max_kill_latency) max_kill_latency = latency;
      if (check_kill_latency && latency > 6)
        fail($sformatf("core: first op after a kill accepted %0d cycles after the kill", latency));
    end
  endfunction

  function automatic bit in_kill_set(int idx);
    int k;
    if (!s_kill_valid) return 0;
    k = rob_find_tag(s_kill_tag);
    return k >= 0 && idx >= k;
  endfunction

  function automatic void handle_completion();
    int idx;
    cpl_t exp;
    string what;
    if (!m_cpl_valid) return;
    idx = rob_find_tag(m_cpl_tag);
    if (idx < 0) fail($sformatf("completion for tag %0d, which is not held", m_cpl_tag));
    if (rob[idx].completed) fail($sformatf("second completion for tag %0d", m_cpl_tag));
    // The LSU may still present a completion in the cycle that kills its tag
    if (in_kill_set(idx)) begin
      dropped_completions++;
      if (trace_ops)
        info($sformatf("completion of tag %0d dropped in its kill cycle %0d", m_cpl_tag, now));
      return;
    end
    exp = rob[idx].expected;
    what = $sformatf(
        "tag %0d %s: got %s cause %0d vstart %0d vl_valid %0d vl %0d, expected %s",
        m_cpl_tag,
        op_str(
            rob[idx].op
        ),
        m_cpl_trap ? "trap" : "done",
        m_cpl_cause,
        m_cpl_vstart,
        m_cpl_vl_valid,
        m_cpl_vl,
        cpl_str(
            exp
        )
    );
    if (m_cpl_trap != exp.trap) fail({"completion mismatch: ", what});
    if (exp.trap) begin
      if (!exp.causes[m_cpl_cause] || m_cpl_vstart != exp.vstart || m_cpl_vl_valid)
        fail({"completion mismatch: ", what});
    end else begin
      if (m_cpl_vstart != 0 || m_cpl_vl_valid != exp.vl_valid)
        fail({"completion mismatch: ", what});
      if (exp.vl_valid && m_cpl_vl != exp.vl) fail({"completion mismatch: ", what});
    end
    if (trace_ops)
      info($sformatf(
           "op seq %0d tag %0d accepted %0d completed %0d",
           rob[idx].seq,
           rob[idx].tag,
           rob[idx].accepted_at,
           now
           ));
    check_rewrites(idx, m_cpl_trap ? int'(m_cpl_vstart) : -1);
    rob[idx].completed = 1;
    rob[idx].completed_at = now;
    rob[idx].got = exp;
    rob[idx].got.causes = 1 << m_cpl_cause;
    rob[idx].commit_at = now + ((commit_max_delay > 0) ? $urandom_range(commit_max_delay) : 0);
    if (exp.trap) traps++;
    if (exp.vl_valid) trims++;
    completions++;
    last_progress = now;
    drop_ownership(idx);
    if (rob[idx].op.store) snapshot_pages(idx);
    if (rob[idx].renamed)
      for (int r = 0; r < rob[idx].cd.group_regs; r++) reg_ready_at[rob[idx].op.vd+r] = now + 1;
    release_sources(idx, "completion");
  endfunction

  // Bytes written twice by one load: only the restore of a trapping indexed
  // load may do that, and only at or above the trap element
  function automatic void check_rewrites(int idx, int trap_elem);
    entry_t e = rob[idx];
    if (!(e.renamed || e.op.raw) || e.op.store || !e.d.legal || e.d.noop) return;
    for (int r = 0; r < e.d.group_regs; r++) begin
      int p = e.op.vd + r;
      for (int k = 0; k < 64; k++) begin
        int i = ((r % e.d.rpf) * VLENB + k) / e.d.ebytes;
        if (rewritten[p][k] && (trap_elem < 0 || i < trap_elem))
          fail($sformatf(
               "VRF: byte %0d of p%0d (element %0d) written twice by tag %0d (%s), completion %s",
               k,
               p,
               i,
               e.tag,
               op_str(
                   e.op
               ),
               trap_elem < 0 ? "done" : $sformatf("trap at %0d", trap_elem)
               ));
      end
      rewritten[p] = 0;
    end
  endfunction

  // A store keeps the pages of its check until it performs, so the model
  // applies it through the page table as it was at completion. A test also
  // takes this snapshot for a load whose page check it has seen, because such
  // a load keeps the frames of its check.
  function automatic void snapshot_pages(int idx);
    entry_t e = rob[idx];
    vreg_t index_regs[8];
    pte_t pages[longint unsigned];
    if (e.op.raw || !e.d.legal || e.d.noop) return;
    for (int r = 0; r < 8; r++) index_regs[r] = (e.op.vs2 + r < NUM_PREGS) ? vrf[e.op.vs2+r] : '0;
    for (int i = e.op.vstart; i < e.d.evl; i++) begin
      for (int f = 0; f < e.d.nfields; f++) begin
        longint unsigned va = elem_va(e.op, e.d, index_regs, i, f);
        longint unsigned vpns[2] = '{va >> 12, (va + longint'(e.d.ebytes) - 1) >> 12};
        foreach (vpns[j]) begin
          pte_t pte = '0;
          if (page_table.exists(vpns[j])) pte = page_table[vpns[j]];
          pages[vpns[j]] = pte;
        end
      end
    end
    check_pte[e.seq] = pages;
  endfunction

  // Checked pages in and out of the page table around a commit
  function automatic void pin_checked_pages(int seq, output pte_t saved[longint unsigned]);
    pte_t pages[longint unsigned];
    saved.delete();
    if (!check_pte.exists(seq)) return;
    pages = check_pte[seq];
    foreach (pages[vpn]) begin
      if (page_table.exists(vpn)) saved[vpn] = page_table[vpn];
      page_table[vpn] = pages[vpn];
    end
  endfunction

  function automatic void unpin_checked_pages(int seq, pte_t saved[longint unsigned]);
    pte_t pages[longint unsigned];
    if (!check_pte.exists(seq)) return;
    pages = check_pte[seq];
    foreach (pages[vpn]) begin
      if (saved.exists(vpn)) page_table[vpn] = saved[vpn];
      else page_table.delete(vpn);
    end
    check_pte.delete(seq);
  endfunction

  function automatic void gather_arch(int first, int count, output vreg_t regs[8]);
    for (int r = 0; r < 8; r++) regs[r] = (r < count && first + r < 32) ? ref_arch[first+r] : '0;
  endfunction

  function automatic void handle_commit();
    entry_t e;
    vreg_t mask, idx[8], data[8], old[8], act[8], newv[8];
    cpl_t recheck;
    string err;
    pte_t saved[longint unsigned];
    if (!s_commit_valid) return;
    if (rob.size() == 0 || !rob[0].accepted || rob[0].tag != s_commit_tag)
      fail("tb: commit of an op that is not the oldest");
    e = rob[0];
    mask = ref_arch[0];
    pin_checked_pages(e.seq, saved);
    gather_arch(e.op.avs2, e.d.idx_regs, idx);

    // Sources as the model sees them must give the completion the core saw
    if (!e.op.raw) begin
      recheck = expect_cpl(e.op, e.d, mask, idx);
      if (recheck != e.expected)
        fail($sformatf(
             "tb: mask or index source of tag %0d differs from the model (%s)", e.tag, op_str(e.op)
             ));
    end

    if (!e.op.store && e.renamed) begin
      gather_arch(e.op.avd, e.d.group_regs, old);
      for (int r = 0; r < 8; r++) act[r] = (r < e.d.group_regs) ? vrf[e.op.vd+r] : '0;
      if (e.d.noop) begin
        for (int r = 0; r < e.d.group_regs; r++)
        if (act[r] != old[r])
          fail($sformatf(
               "load result: tag %0d %s is a no-op but vd+%0d changed", e.tag, op_str(e.op), r));
      end
      err = check_load(e.op, e.d, e.expected, mask, idx, old, e.snap, act, newv);
      if (err != "") fail($sformatf("load result: tag %0d %s: %s", e.tag, op_str(e.op), err));
      for (int r = 0; r < e.d.group_regs; r++) ref_arch[e.op.avd+r] = newv[r];
      block_release(e.old_block, $sformatf("old group of committed tag %0d", e.tag));
    end else if (e.op.store && !e.op.raw) begin
      gather_arch(e.op.avd, e.d.group_regs, data);
      apply_store(e.op, e.d, e.expected.trap ? e.expected.vstart : e.d.evl, mask, idx, data, $time,
                  e.seq);
    end else if (!e.op.store && e.op.raw && e.cd.legal && !e.cd.noop) begin
      // Raw loads: sources and the old value are the physical registers
      mask = vrf[e.op.vmask];
      for (int r = 0; r < 8; r++) begin
        idx[r] = (e.op.vs2 + r < NUM_PREGS) ? vrf[e.op.vs2+r] : '0;
        act[r] = (r < e.d.group_regs) ? vrf[e.op.vd+r] : '0;
      end
      err = check_load(e.op, e.d, e.expected, mask, idx, e.snap, e.snap, act, newv);
      if (err != "") fail($sformatf("load result: tag %0d %s: %s", e.tag, op_str(e.op), err));
      for (int r = 0; r < e.cd.group_regs; r++) reg_ready_at[e.op.vd+r] = now + 1;
    end
    unpin_checked_pages(e.seq, saved);
    tag_free.push_front(e.tag);
    void'(rob.pop_front());
    commits++;
    last_progress = now;
  endfunction

  // Undo one op, youngest first; returns the template for a later re-dispatch
  function automatic void undo(int idx);
    entry_t e = rob[idx];
    if (e.op.raw && !e.op.store && e.cd.legal && !e.cd.noop)
      for (int r = 0; r < e.cd.group_regs; r++) reg_ready_at[e.op.vd+r] = now + 1;
    if (e.renamed) begin
      block_map[e.arch_block] = e.old_block;
      block_release(e.new_block, $sformatf("destination of killed tag %0d", e.tag), 1);
    end
    if (!e.completed) release_sources(idx, "kill");
    drop_ownership(idx);
    check_pte.delete(e.seq);
    tag_free.push_front(e.tag);
  endfunction

  function automatic void remove_from(int k, bit allow_redispatch);
    op_t back[$];
    int back_kill[$];
    for (int j = rob.size() - 1; j >= k; j--) begin
      undo(j);
      if (allow_redispatch && $urandom_range(99) < redispatch_percent) begin
        back.push_front(rob[j].op);
        back_kill.push_front(-1);
      end
      if (rob[j].accepted) kills_ops++;
      void'(rob.pop_back());
    end
    for (int j = back.size() - 1; j >= 0; j--) begin
      program_ops.push_front(back[j]);
      program_kill_after.push_front(back_kill[j]);
      program_barrier.push_front(0);
    end
  endfunction

  function automatic void handle_kill();
    int k;
    if (!s_kill_valid) return;
    k = rob_find_tag(s_kill_tag);
    if (k < 0) return;
    if (trace_ops)
      info($sformatf(
           "kill tag %0d (seq %0d, %0d ops) at cycle %0d",
           s_kill_tag,
           rob[k].seq,
           rob.size() - k,
           now
           ));
    if (rob[k].accepted_at == now) kills_at_accept++;
    remove_from(k, 1);
    kills++;
    last_kill_at = now;
    kill_pending_latency = 1;
    last_progress = now;
  endfunction

  // ---------------------------------------------------------------------------
  // Core: next cycle's commit, kill and dispatch
  // ---------------------------------------------------------------------------
  function automatic int oldest_trap();
    foreach (rob[i]) if (rob[i].completed && rob[i].got.trap) return i;
    return -1;
  endfunction

  function automatic bit prepare(op_t op, int kill_after);
    entry_t e;
    int ab, nb, tag;
    vreg_t mask, idx[8];
    bit needs_old;
    int slots;
    bit [NUM_BLOCKS-1:0] src = 0;

    if (tag_free.size() == 0) return 0;
    e = '{default: 0};
    e.op = op;
    e.kill_at = (kill_after >= 0) ? now + longint'(kill_after) : 0;
    e.kill_at_accept = kill_after == KILL_AT_ACCEPT;
    e.arch_block = -1;
    if (!op.raw) begin
      e.op.vmask = phys(0);
      e.op.vs2 = phys(op.avs2);
      e.op.vd = phys(op.avd);
    end
    ab  = op.avd / 8;
    e.d = decode(e.op);

    // The register contract follows the specification's decode, also for
    // kinds this release completes as illegal
    e.cd = decode(e.op);

    // Sources
    if (e.cd.legal && !e.cd.noop) begin
      if (!op.vm) src[e.op.vmask/8] = 1;
      if (e.cd.indexed) src[e.op.vs2/8] = 1;
      if (op.store) src[e.op.vd/8] = 1;
      if (!break_contract) begin
        if (!op.vm && !reg_ready(e.op.vmask)) return 0;
        for (int r = 0; r < e.cd.idx_regs; r++) if (!reg_ready(e.op.vs2 + r)) return 0;
        if (op.store)
          for (int r = 0; r < e.cd.group_regs; r++) if (!reg_ready(e.op.vd + r)) return 0;
      end
    end

    // Raw loads name their destination; it must be free of live loads, and it
    // stays busy until commit so that the result can be checked there
    if (op.raw && !op.store && e.cd.legal && !e.cd.noop) begin
      if (!break_contract)
        for (int r = 0; r < e.cd.group_regs; r++) if (!reg_ready(e.op.vd + r)) return 0;
      for (int r = 0; r < e.cd.group_regs; r++) reg_ready_at[e.op.vd+r] = 64'hFFFF_FFFF_FFFF_FFFF;
      src[e.op.vd/8] = 1;
      for (int r = 0; r < 8; r++) e.snap[r] = (e.op.vd + r < NUM_PREGS) ? vrf[e.op.vd+r] : '0;
    end

    // Destination renaming. An indexed load reads its old group to restore it
    // after a trap, so that group must be complete.
    if (!op.raw && !op.store) begin
      slots = e.d.rpf * VLENB / ((e.d.ebytes == 0) ? 1 : e.d.ebytes);
      needs_old = !e.d.legal || e.d.noop || op.vstart > 0 || (!op.vm && !op.vtype[7]) ||
          (!e.d.whole && !e.d.mask_op && !op.vtype[6] && e.d.evl < slots) || e.d.nfields > 1 ||
          e.cd.indexed;
      for (int k = 0; k < 8; k++) begin
        bit in_group = (k >= op.avd % 8) && (k < op.avd % 8 + e.cd.group_regs);
        if ((needs_old || !in_group) && !reg_ready(block_map[ab] * 8 + k)) return 0;
      end
      nb = block_alloc();
      if (nb < 0) return 0;
      for (int k = 0; k < 8; k++) begin
        bit in_group = (k >= op.avd % 8) && (k < op.avd % 8 + e.cd.group_regs);
        vrf[nb*8+k] = (needs_old || !in_group) ? vrf[block_map[ab]*8+k] : random_vreg();
        reg_ready_at[nb*8+k] = in_group ? 64'hFFFF_FFFF_FFFF_FFFF : 0;
      end
      e.renamed = 1;
      e.arch_block = ab;
      e.old_block = block_map[ab];
      e.new_block = nb;
      e.op.vdold = block_map[ab] * 8 + op.avd % 8;
      e.op.vd = nb * 8 + op.avd % 8;
      block_map[ab] = nb;
      block_refs[nb] = 1;
      e.d  = decode(e.op);
      e.cd = decode(e.op);
      for (int r = 0; r < 8; r++) e.snap[r] = (e.op.vd + r < NUM_PREGS) ? vrf[e.op.vd+r] : '0;
      if (!e.cd.legal || e.cd.noop || e.cd.group_regs == 0)
        for (int r = 0; r < e.cd.group_regs; r++) reg_ready_at[e.op.vd+r] = 0;
    end

    for (int b = 0; b < NUM_BLOCKS; b++) if (src[b]) block_refs[b]++;
    e.src_blocks = src;

    // Expected completion from the sources as dispatched
    mask = vrf[e.op.vmask];
    for (int r = 0; r < 8; r++) idx[r] = (e.op.vs2 + r < NUM_PREGS) ? vrf[e.op.vs2+r] : '0;
    e.expected = expect_cpl(e.op, e.d, mask, idx);

    tag = tag_free.pop_front();
    e.tag = tag;
    e.seq = seq_next++;
    rob.push_back(e);
    return 1;
  endfunction

  function automatic void drive_disp(int idx);
    op_t op = rob[idx].op;
    s_disp_valid <= 1;
    s_disp_tag <= 6'(rob[idx].tag);
    s_disp_store <= op.store;
    s_disp_mop <= op.mop;
    s_disp_umop <= op.umop;
    s_disp_nf <= op.nf;
    s_disp_width <= op.width;
    s_disp_vm <= op.vm;
    s_disp_vtype <= op.vtype;
    s_disp_vill <= op.vill;
    s_disp_vl <= 10'(op.vl);
    s_disp_vstart <= 10'(op.vstart);
    s_disp_base <= op.base;
    s_disp_stride <= op.stride;
    s_disp_vd <= 7'(op.vd);
    s_disp_vs2 <= 7'(op.vs2);
    s_disp_vmask <= 7'(op.vmask);
    s_disp_vdold <= 7'(op.raw ? op.vd : op.vdold);
  endfunction

  function automatic void idle_disp();
    s_disp_valid <= 0;
    s_disp_tag <= 6'($urandom());
    s_disp_base <= {$urandom(), $urandom()};
    s_disp_vl <= 10'($urandom());
  endfunction

  function automatic void decide();
    int trap_idx;
    int kill_idx = -1;
    bit kill_presented = 0;
    bit commit_now = 0;
    bit presented;

    s_commit_valid <= 0;
    s_kill_valid   <= 0;

    // Commit the oldest op once it is done and its younger ops are gone after a trap
    if (rob.size() != 0 && rob[0].accepted && rob[0].completed && now >= rob[0].commit_at) begin
      if (!(rob[0].got.trap && rob.size() > 1)) commit_now = 1;
    end
    if (commit_hold) commit_now = 0;

    // Kill after a trap, on request, or at random
    trap_idx = oldest_trap();
    if (trap_idx >= 0 && trap_idx + 1 < rob.size()) begin
      if (rob[trap_idx+1].accepted) kill_idx = trap_idx + 1;
      else begin
        remove_from(trap_idx + 1, 1);
      end
    end
    if (kill_idx < 0 && kill_request_seq >= 0 && now >= kill_request_at) begin
      int k = rob_find_seq(kill_request_seq);
      if (k >= 0 && rob[k].accepted && !(commit_now && k == 0)) begin
        kill_idx = k;
        kill_request_seq = -1;
      end
    end
    if (kill_idx < 0) begin
      foreach (rob[i]) begin
        if (rob[i].accepted && rob[i].kill_at != 0 && now >= rob[i].kill_at &&
            !(commit_now && i == 0)) begin
          kill_idx = i;
          rob[i].kill_at = 0;
          break;
        end
      end
    end
    if (kill_idx < 0 && kill_per_mille != 0) begin
      int draw = $urandom_range(999);
      if (draw < kill_per_mille) begin
        int candidates[$];
        // Where a test allows it, the lowest eighth of the kill draws,
        // rounded up, names the op presented next instead, so that it is
        // killed in the cycle it is accepted. A held op is still drawn, which
        // keeps the random sequence of the runs as it was up to the first such
        // kill, and tests that do not allow it replay their seeds unchanged.
        kill_presented = kill_presented_draws && draw < (kill_per_mille + 7) / 8;
        foreach (rob[i]) if (rob[i].accepted && !(commit_now && i == 0)) candidates.push_back(i);
        if (candidates.size() != 0) kill_idx = candidates[$urandom_range(candidates.size()-1)];
      end
    end
    if (kill_idx >= 0 && commit_now && kill_idx == 0) commit_now = 0;

    if (commit_now) begin
      s_commit_valid <= 1;
      s_commit_tag   <= 6'(rob[0].tag);
    end else s_commit_tag <= 6'($urandom());
    if (kill_idx >= 0) begin
      s_kill_valid <= 1;
      s_kill_tag   <= 6'(rob[kill_idx].tag);
    end else s_kill_tag <= 6'($urandom());

    // Dispatch: keep a presented op, or present the next one
    presented = rob.size() != 0 && !rob[rob.size()-1].accepted;
    if (!presented && oldest_trap() < 0 && program_ops.size() != 0 &&
        !(program_barrier[0] && rob.size() != 0) &&
        (first_cycle_accesses || !(disp_gap_percent != 0 && $urandom_range(
            99
        ) < disp_gap_percent))) begin
      if (prepare(program_ops[0], program_kill_after[0])) begin
        void'(program_ops.pop_front());
        void'(program_kill_after.pop_front());
        void'(program_barrier.pop_front());
        presented = 1;
      end
    end
    if (presented) drive_disp(rob.size() - 1);
    else idle_disp();

    // Kill of the presented op. It takes effect only if the op is accepted in
    // that cycle; while s_disp_ready is low it names a tag that is not held.
    if (presented && (kill_presented || (kill_idx < 0 && rob[rob.size()-1].kill_at_accept))) begin
      s_kill_valid <= 1;
      s_kill_tag   <= 6'(rob[rob.size()-1].tag);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reset of the core side; committed stores not yet written are lost
  // ---------------------------------------------------------------------------
  function automatic void core_reset();
    if (rob.size() != 0) remove_from(0, 0);
    s_disp_valid   <= 0;
    s_commit_valid <= 0;
    s_kill_valid   <= 0;
    s_fence_valid  <= 0;
    kill_pending_latency = 0;
    for (int p = 0; p < NUM_PREGS; p++) owner_seq[p] = -1;
  endfunction

  function automatic void lose_pending();
    foreach (pending[pa]) begin
      bit [511:0] line = axi_rd_line(pa >> 6);
      ref_mem[pa] = line[pa[5:0]*8+:8];
    end
    pending.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Main clocked process
  // ---------------------------------------------------------------------------
  bit in_reset_seq = 0;
  int reset_edges = 0;

  // reset_outputs checks the ports in reset, from the first reset edge on
  bit check_reset_ports = 0;
  bit strict_reset_outputs = 0;

  function automatic void check_reset_outputs();
    string high = "";
    if (s_disp_ready) high = {high, " s_disp_ready"};
    if (s_fence_ready) high = {high, " s_fence_ready"};
    if (m_cpl_valid) high = {high, " m_cpl_valid"};
    if (m_vrfa_valid) high = {high, " m_vrfa_valid"};
    if (m_vrfb_valid) high = {high, " m_vrfb_valid"};
    if (m_vrfw_valid) high = {high, " m_vrfw_valid"};
    if (m_tlb_valid) high = {high, " m_tlb_valid"};
    if (m_axi_arvalid) high = {high, " m_axi_arvalid"};
    if (m_axi_rready) high = {high, " m_axi_rready"};
    if (m_axi_awvalid) high = {high, " m_axi_awvalid"};
    if (m_axi_wvalid) high = {high, " m_axi_wvalid"};
    if (m_axi_bready) high = {high, " m_axi_bready"};
    if (s_apb_pready) high = {high, " s_apb_pready"};
    if (high != "")
      fail($sformatf("reset: %s high while rst_n is low (reset cycle %0d)", high, reset_edges));
  endfunction

  // Core contract around a kill, on the testbench's own stimulus
  function automatic void check_core_contract();
    int k, c;
    if (!s_kill_valid) return;
    k = rob_find_tag(s_kill_tag);
    if (k < 0) return;
    if (s_commit_valid) begin
      c = rob_find_tag(s_commit_tag);
      assert (c < 0 || c < k)
      else
        fail($sformatf(
             "core: commit of tag %0d in the cycle a kill of tag %0d removes it", s_commit_tag,
             s_kill_tag));
    end
    if (s_disp_valid)
      for (int j = k; j < rob.size(); j++)
      assert (!(rob[j].accepted && rob[j].tag == s_disp_tag))
      else fail($sformatf("core: killed tag %0d dispatched again in the kill cycle", s_disp_tag));
  endfunction

  // A read or write younger than the watchdog limit it was issued under cannot
  // have timed out, so it holds the fence; with a limit of 0 every one does
  int rd_wdog_limit = 32'h1000;
  int wr_wdog_limit = 32'h1000;
  bit rd_busy[64];
  bit wr_busy[64];
  int rd_limit[64];
  int wr_limit[64];
  longint unsigned rd_at[64];
  longint unsigned wr_at[64];

  function automatic int young_requests(bit read);
    int young = 0;
    for (int i = 0; i < 64; i++) begin
      if (read) begin
        if (!rd_busy[i] || (m_axi_rvalid && m_axi_rready && m_axi_rid == i)) continue;
        if (rd_limit[i] == 0 || now - rd_at[i] < longint'(rd_limit[i])) young++;
      end else begin
        if (!wr_busy[i] || (m_axi_bvalid && m_axi_bready && m_axi_bid == i)) continue;
        if (wr_limit[i] == 0 || now - wr_at[i] < longint'(wr_limit[i])) young++;
      end
    end
    return young;
  endfunction

  // An ordered indexed op sends one element's read or write at a time, so a
  // long one under slow responses can outlast the watchdog while it still
  // makes progress. Each of its elements adds one worst-case round trip.
  function automatic longint unsigned watchdog_limit();
    longint unsigned limit = WATCHDOG;
    longint unsigned trip = longint'(u_axi.rd_max_latency + u_axi.wr_max_latency + u_axi.hold_max +
                                     u_tlb.max_latency + 64);
    foreach (rob[i])
      if (!rob[i].completed && rob[i].op.mop == 3)
        limit += longint'(rob[i].d.evl) * longint'(rob[i].op.nf + 1) * trip;
    return limit;
  endfunction

  function automatic void watchdog_tracking();
    if (s_apb_psel && s_apb_penable && s_apb_pwrite && s_apb_pready && !s_apb_pslverr) begin
      if (s_apb_paddr == 12'h008) rd_wdog_limit = s_apb_pwdata[15:0];
      if (s_apb_paddr == 12'h00C) wr_wdog_limit = s_apb_pwdata[15:0];
    end
    if (m_axi_rvalid && m_axi_rready) rd_busy[m_axi_rid] = 0;
    if (m_axi_bvalid && m_axi_bready) wr_busy[m_axi_bid] = 0;
    if (m_axi_arvalid && m_axi_arready) begin
      rd_busy[m_axi_arid]  = 1;
      rd_at[m_axi_arid]    = now;
      rd_limit[m_axi_arid] = rd_wdog_limit;
    end
    if (m_axi_awvalid && m_axi_awready) begin
      wr_busy[m_axi_awid]  = 1;
      wr_at[m_axi_awid]    = now;
      wr_limit[m_axi_awid] = wr_wdog_limit;
    end
  endfunction

  function automatic void watchdog_reset();
    rd_wdog_limit = 32'h1000;
    wr_wdog_limit = 32'h1000;
    for (int i = 0; i < 64; i++) begin
      rd_busy[i] = 0;
      wr_busy[i] = 0;
    end
  endfunction

  // Fence only when no TLB request and no read or write that can still be
  // waited for is without its response
  function automatic void port_monitor();
    int tlb_left = port_tlb_out - int'(s_tlb_valid);
    int rd_left = port_rd_out - int'(m_axi_rvalid && m_axi_rready);
    int wr_left = port_wr_out - int'(m_axi_bvalid && m_axi_bready);
    bit tlb_busy = tlb_left > 0 || m_tlb_valid;
    if (fence_ready_strict && s_fence_ready && tlb_busy)
      fail($sformatf(
           "fence: s_fence_ready high with %0d TLB requests without a reply (request now %0d)",
           tlb_left,
           m_tlb_valid
           ));
    if (s_fence_valid && s_fence_ready) begin
      fence_accept_at = now;
      if (tlb_busy || young_requests(1) > 0 || m_axi_arvalid || young_requests(0) > 0 ||
          m_axi_awvalid || m_axi_wvalid)
        fail($sformatf(
             "fence: accepted with TLB %0d, reads %0d, writes %0d outstanding (tlb %0d ar %0d aw %0d w %0d valid)",
             tlb_left,
             rd_left,
             wr_left,
             m_tlb_valid,
             m_axi_arvalid,
             m_axi_awvalid,
             m_axi_wvalid
             ));
    end
    if (s_tlb_valid) last_tlb_reply_at = now;
    if (m_tlb_valid && log_tlb) tlb_log.push_back('{vpn: m_tlb_vpn, at: now});
    port_tlb_out = tlb_left + int'(m_tlb_valid);
    port_rd_out = rd_left + int'(m_axi_arvalid && m_axi_arready);
    port_wr_out = wr_left + int'(m_axi_awvalid && m_axi_awready);
    watchdog_tracking();
  endfunction

  always @(posedge clk) begin
    now++;
    vrf_read_ports();
    if (reset_request != 0 && !in_reset_seq) begin
      info($sformatf("reset for %0d cycles from cycle %0d", reset_request, now));
      in_reset_seq = 1;
      rst_n <= 0;
    end
    if (!rst_n) begin
      port_tlb_out = 0;
      port_rd_out  = 0;
      port_wr_out  = 0;
      watchdog_reset();
      reset_edges++;
      if (check_reset_ports && (reset_edges > 1 || strict_reset_outputs)) check_reset_outputs();
      core_reset();
      if (reset_request > 0) reset_request--;
      if (in_reset_seq && reset_request == 0) begin
        in_reset_seq = 0;
        lose_pending();
        rst_n <= 1;
        if (first_cycle_accesses) begin
          decide();
          first_cycle_accesses = 0;
          first_cycle_dispatch = rob.size() != 0;
          s_kill_valid <= 1;
          s_kill_tag <= 6'(tag_free[$]);
          s_fence_valid <= 1;
          fence_request++;
        end
        ->reset_exit_ev;
        reset_edges = 0;
      end
      last_progress = now;
    end else if (in_reset_seq) begin
      core_reset();
      drive_in_reset();
    end else begin
      check_core_contract();
      port_monitor();
      vrf_write_port();
      handle_accept();
      handle_completion();
      handle_commit();
      handle_kill();

      // Fence handshake
      if (s_fence_valid && s_fence_ready) begin
        s_fence_valid <= 0;
        fence_done++;
      end else if (!s_fence_valid && fence_request > fence_done) s_fence_valid <= 1;

      decide();

      if ((rob.size() != 0 || program_ops.size() != 0 || s_fence_valid) &&
          now - last_progress > watchdog_limit())
        fail($sformatf(
             "watchdog: no completion for %0d cycles (%0d ops held, %0d to dispatch)",
             watchdog_limit(),
             rob.size(),
             program_ops.size()
             ));
    end
  end

  // ---------------------------------------------------------------------------
  // Test support
  // ---------------------------------------------------------------------------








  function automatic void push(op_t op, int kill_after = -1, bit barrier = 0);
    program_ops.push_back(op);
    program_kill_after.push_back(kill_after);
    program_barrier.push_back(barrier);
  endfunction


  // Wait until every op is committed or killed, then fence (the LSU is idle)
  task automatic wait_ops_done();
    while (program_ops.size() != 0 || rob.size() != 0) @(posedge clk);
  endtask

  task automatic drain();
    int target;
    wait_ops_done();
    target = fence_done + 1;
    fence_request++;
    while (fence_done < target) @(posedge clk);

    // Timed-out reads and writes no longer hold the fence; wait for their late responses
    for (int waited = 0; !u_axi.idle(); waited++) begin
      if (waited > WATCHDOG) fail("drain: AXI responses still outstanding after the fence");
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic final_checks();
    int mismatches = 0;
    if (!u_axi.idle()) fail("end: AXI reads or writes still outstanding after the fence");
    if (u_tlb.requests.size() != 0) fail("end: TLB requests outstanding after the fence");
    foreach (pending[pa]) begin
      byte unsigned value;
      if (owes(pa, value))
        fail($sformatf("end: committed store byte %h (value %02h) never written over AXI", pa, value));
    end
    foreach (ref_mem[pa]) begin
      bit [511:0] line;
      if (wr_err.exists(pa >> 6)) continue;
      line = axi_rd_line(pa >> 6);
      if (line[pa[5:0]*8+:8] != ref_mem[pa])
        fail($sformatf(
             "end: memory byte %h = %02h, expected %02h", pa, line[pa[5:0]*8+:8], ref_mem[pa]));
    end
    foreach (axi_mem[l]) begin
      if (wr_err.exists(l)) continue;
      for (int k = 0; k < 64; k++) begin
        longint unsigned pa = (l << 6) + longint'(k);
        if (axi_mem[l][k*8+:8] != ref_rd(pa))
          fail($sformatf(
               "end: memory byte %h = %02h, expected %02h", pa, axi_mem[l][k*8+:8], ref_rd(pa)));
      end
    end
    for (int a = 0; a < 32; a++)
      if (vrf[phys(a)] != ref_arch[a])
        fail($sformatf("end: v%0d (p%0d) = %h, expected %h", a, phys(a), vrf[phys(a)], ref_arch[a]
             ));
  endtask

  task automatic reset_dut(int cycles);
    reset_request = cycles;
    @(reset_exit_ev);
    @(posedge clk);
  endtask

  function automatic void stress_models();
    u_axi.ar_ready_percent = 70;
    u_axi.aw_ready_percent = 70;
    u_axi.w_ready_percent = 70;
    u_axi.rd_min_latency = 2;
    u_axi.rd_max_latency = 120;
    u_axi.wr_min_latency = 1;
    u_axi.wr_max_latency = 60;
    u_tlb.min_latency = 1;
    u_tlb.max_latency = 8;
    u_tlb.miss_percent = 15;
    disp_gap_percent = 20;
    commit_max_delay = 12;
  endfunction

  function automatic void quick_models();
    u_axi.rd_min_latency = 4;
    u_axi.rd_max_latency = 30;
    u_axi.wr_min_latency = 2;
    u_axi.wr_max_latency = 12;
    u_tlb.min_latency = 1;
    u_tlb.max_latency = 3;
  endfunction

  function automatic void report_stats();
    info($sformatf(
         "stats: accepts %0d completions %0d (dropped at kill %0d) commits %0d traps %0d trims %0d kills %0d (ops %0d, %0d in the accept cycle) AR %0d AW %0d TLB %0d (miss %0d)",
         accepts,
         completions,
         dropped_completions,
         commits,
         traps,
         trims,
         kills,
         kills_ops,
         kills_at_accept,
         u_axi.ar_count,
         u_axi.aw_count,
         u_tlb.requests_total,
         u_tlb.misses_total
         ));
  endfunction

  `include "ojv_tb_ecc.svh"
  `include "ojv_tb_tests.svh"
  `include "ojv_tb_write_reset.svh"
  `include "ojv_tb_perf_list.svh"
  `include "ojv_tb_cosim.svh"
  `undef OJV_TEST

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin
    string name;
    int unsigned s;
    if (!$value$plusargs("test=%s", name)) name = "us_load";
    if (!$value$plusargs("seed=%d", s)) s = 1;
    test_name = name;
    seed = s;
    void'($urandom(s));
    s_disp_valid   = 0;
    s_commit_valid = 0;
    s_kill_valid   = 0;
    s_fence_valid  = 0;
    pipe_a_valid   = 0;
    pipe_b_valid   = 0;
    init_state();
    strict_reset_outputs = (name == "reset_outputs");
    check_reset_ports = (name == "reset_outputs") || $test$plusargs("check_reset_ports");
    trace_ops = $test$plusargs("trace_ops");
    reset_dut(8);
    if (is_cosim_test(name)) run_cosim();
    else run_test(name);
    if (!failed) begin
      report_stats();
      $display("PASS %s seed=%0d", test_name, seed);
      $finish;
    end
  end

endmodule
