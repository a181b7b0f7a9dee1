// Unit testbench of ojv_st
// Run: dv/unit/run_unit.sh st
`include "ojv_defs.vh"

module tb_ojv_st;

  localparam VLEN = 512;
  localparam VLENB = 64;
  localparam NUM_OPS = 8;
  localparam NUM_SLOTS = 32;
  localparam NUM_IMGS = 16;
  localparam NUM_WIDS = 32;
  localparam PA_W = 48;
  localparam AXI_ID_W = 6;
  localparam LINE_W = PA_W - 6;
  localparam MAX_IMG = 9;

  // Entry states of the ord model
  localparam S_FREE = 0;
  localparam S_CAPT = 1;
  localparam S_DONE = 2;
  localparam S_COMMIT = 3;
  localparam S_PERF = 4;
  localparam S_DRAIN = 5;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  reg                    kill_valid;
  reg  [    NUM_OPS-1:0] kill_ent;
  wire [            5:0] st_free_slots;
  wire [            4:0] st_free_imgs;
  reg                    st_alloc_valid;
  reg  [            2:0] st_alloc_ent;
  reg  [  `OJV_OP_W-1:0] st_alloc_rec;
  reg  [`OJV_ELEM_W-1:0] st_alloc_split;
  wire                   cap_done_valid;
  wire [            2:0] cap_done_ent;
  wire                   cap_lo_valid;
  wire [`OJV_ELEM_W-1:0] cap_lo;
  wire                   cap_hi_valid;
  wire [`OJV_ELEM_W-1:0] cap_hi;
  wire                   m_vrfb_valid;
  wire [            6:0] m_vrfb_reg;
  reg  [       VLEN-1:0] s_vrfb_data;
  wire                   pa_st_req_valid;
  reg                    pa_st_req_ready;
  wire [            6:0] pa_st_req_reg;
  reg                    pa_st_rsp_valid;
  reg  [       VLEN-1:0] s_vrfa_data;
  reg                    img_rd_valid;
  reg  [            2:0] img_rd_ent;
  reg  [            3:0] img_rd_idx;
  wire [       VLEN-1:0] img_rd_data;
  wire [            7:0] img_rd_bad;
  reg                    sl_valid;
  wire                   sl_ready;
  reg                    sl_end;
  reg  [            2:0] sl_ent;
  reg  [     LINE_W-1:0] sl_line;
  reg  [      VLENB-1:0] sl_bmask;
  reg  [            3:0] sl_rel;
  reg  [            5:0] sl_rot;
  reg                    sl_list;
  reg                    sl_ord;
  reg  [ `OJV_PCS_W-1:0] sl_pieces;
  wire                   m_axi_awvalid;
  reg                    m_axi_awready;
  wire [   AXI_ID_W-1:0] m_axi_awid;
  wire [       PA_W-1:0] m_axi_awaddr;
  wire [            7:0] m_axi_awlen;
  wire [            2:0] m_axi_awsize;
  wire [            1:0] m_axi_awburst;
  wire                   m_axi_wvalid;
  reg                    m_axi_wready;
  wire [       VLEN-1:0] m_axi_wdata;
  wire [      VLENB-1:0] m_axi_wstrb;
  wire                   m_axi_wlast;
  reg                    m_axi_bvalid;
  wire                   m_axi_bready;
  reg  [   AXI_ID_W-1:0] m_axi_bid;
  reg  [            1:0] m_axi_bresp;
  wire                   st_done_valid;
  wire [            2:0] st_done_ent;
  wire                   werr_valid;
  wire [            3:0] werr_cause;
  wire [     LINE_W-1:0] werr_line;
  wire                   werr_id_valid;
  wire [   AXI_ID_W-1:0] werr_id;
  wire                   asm_err_valid;
  wire [            3:0] asm_err_cause;
  wire [     LINE_W-1:0] asm_err_line;
  wire                   asm_err_id_valid;
  wire [   AXI_ID_W-1:0] asm_err_id;
  wire [            3:0] ce_sd_count;
  wire [            3:0] ce_oi_count;
  reg  [           15:0] wdog_limit = 16'h1000;
  wire                   idle;

  ojv_st #(
      .VLEN     (VLEN),
      .NUM_OPS  (NUM_OPS),
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_IMGS (NUM_IMGS),
      .NUM_WIDS (NUM_WIDS),
      .PA_W     (PA_W),
      .AXI_ID_W (AXI_ID_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .kill_valid       (kill_valid),
      .kill_ent         (kill_ent),
      .st_free_slots    (st_free_slots),
      .st_free_imgs     (st_free_imgs),
      .st_alloc_valid   (st_alloc_valid),
      .st_alloc_ent     (st_alloc_ent),
      .st_alloc_rec     (st_alloc_rec),
      .st_alloc_split   (st_alloc_split),
      .cap_done_valid   (cap_done_valid),
      .cap_done_ent     (cap_done_ent),
      .cap_lo_valid     (cap_lo_valid),
      .cap_lo           (cap_lo),
      .cap_hi_valid     (cap_hi_valid),
      .cap_hi           (cap_hi),
      .m_vrfb_valid     (m_vrfb_valid),
      .m_vrfb_reg       (m_vrfb_reg),
      .s_vrfb_data      (s_vrfb_data),
      .pa_st_req_valid  (pa_st_req_valid),
      .pa_st_req_ready  (pa_st_req_ready),
      .pa_st_req_reg    (pa_st_req_reg),
      .pa_st_rsp_valid  (pa_st_rsp_valid),
      .s_vrfa_data      (s_vrfa_data),
      .img_rd_valid     (img_rd_valid),
      .img_rd_ent       (img_rd_ent),
      .img_rd_idx       (img_rd_idx),
      .img_rd_data      (img_rd_data),
      .img_rd_bad       (img_rd_bad),
      .sl_valid         (sl_valid),
      .sl_ready         (sl_ready),
      .sl_end           (sl_end),
      .sl_ent           (sl_ent),
      .sl_line          (sl_line),
      .sl_bmask         (sl_bmask),
      .sl_rel           (sl_rel),
      .sl_rot           (sl_rot),
      .sl_list          (sl_list),
      .sl_ord           (sl_ord),
      .sl_pieces        (sl_pieces),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .st_done_valid    (st_done_valid),
      .st_done_ent      (st_done_ent),
      .wtrk_err_valid   (werr_valid),
      .wtrk_err_cause   (werr_cause),
      .wtrk_err_line    (werr_line),
      .wtrk_err_id_valid(werr_id_valid),
      .wtrk_err_id      (werr_id),
      .asm_err_valid    (asm_err_valid),
      .asm_err_cause    (asm_err_cause),
      .asm_err_line     (asm_err_line),
      .asm_err_id_valid (asm_err_id_valid),
      .asm_err_id       (asm_err_id),
      .ce_sd_count      (ce_sd_count),
      .ce_oi_count      (ce_oi_count),
      .wr_wdog_limit    (wdog_limit),
      .idle             (idle)
  );

  // Results
  integer passed = 0;
  integer failed = 0;
  integer cycle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // VRF model
  logic [VLEN-1:0] vrf[128];
  logic [6:0] pb_pipe_reg[2];
  logic pb_pipe_valid[2];
  logic [6:0] pa_pipe_reg[2];
  logic pa_pipe_valid[2];

  // Store records of the ord model, by entry
  int st_state[NUM_OPS];
  int st_seq[NUM_OPS];
  int st_id[NUM_OPS];
  bit st_vm[NUM_OPS];
  int st_eew[NUM_OPS];
  int st_evl[NUM_OPS];
  int st_vstart[NUM_OPS];
  int st_nregs[NUM_OPS];
  int st_nimg[NUM_OPS];
  int st_split[NUM_OPS];
  // ord sends the split of a reservation in the next cycle
  logic [`OJV_ELEM_W-1:0] split_due;
  logic [63:0] st_base[NUM_OPS];
  logic [6:0] st_vd[NUM_OPS];
  logic [6:0] st_vmask[NUM_OPS];
  logic [6:0] st_vs2[NUM_OPS];
  logic [VLEN-1:0] st_data[NUM_OPS][8];
  logic [VLEN-1:0] st_img[NUM_OPS][MAX_IMG];
  bit st_list[NUM_OPS];
  int st_lkind[NUM_OPS];
  int st_nf[NUM_OPS];
  int st_demul[NUM_OPS];
  int st_ieew[NUM_OPS];
  int st_iregs[NUM_OPS];
  logic [63:0] st_stride[NUM_OPS];
  int st_lines_left[NUM_OPS];
  int st_wr_inflight[NUM_OPS];
  int seq_next = 0;
  int stores_made = 0;
  int stores_done = 0;
  int stores_killed = 0;

  // Perform order and the current pass
  int perf_q[$];
  int cur_ent = -1;
  logic [LINE_W-1:0] item_line[$];
  logic [VLENB-1:0] item_bmask[$];
  logic [3:0] item_rel[$];
  logic [5:0] item_rot[$];
  bit item_end[$];
  bit item_list[$];
  bit item_ord[$];
  logic [`OJV_PCS_W-1:0] item_pieces[$];

  // Expected writes, in order
  logic [LINE_W-1:0] exp_line[$];
  logic [VLENB-1:0] exp_strb[$];
  logic [VLEN-1:0] exp_data[$];
  int exp_ent[$];
  bit exp_ord[$];

  // AXI slave model
  int aw_id_q[$];
  logic [PA_W-1:0] aw_addr_q[$];
  logic [VLEN-1:0] w_data_q[$];
  logic [VLENB-1:0] w_strb_q[$];
  bit fly_valid[NUM_WIDS];
  logic [LINE_W-1:0] fly_line[NUM_WIDS];
  logic [VLENB-1:0] fly_strb[NUM_WIDS];
  int fly_ent[NUM_WIDS];
  bit fly_paired[NUM_WIDS];
  int fly_due[NUM_WIDS];
  bit fly_ord[NUM_WIDS];
  int b_lat_min = 1;
  int b_lat_max = 30;
  int ready_pct = 70;
  int err_pct = 10;
  int werr_exp_q[$];
  logic [LINE_W-1:0] werr_line_q[$];
  int werr_id_q[$];

  // Write watchdog: AW cycle, timed out, held B responses
  int fly_aw_cycle[NUM_WIDS];
  bit fly_tmo[NUM_WIDS];
  bit fly_overdue[NUM_WIDS];
  int hold_pct = 0;
  int hold_min = 150;
  int hold_max = 250;
  int timeouts_seen = 0;
  int late_bs = 0;
  int late_b_errors = 0;
  int tmo_held_cycles = 0;

  // SECDED errors planted in the RAM models: granule masks per register and image
  bit [7:0] sd_sbe[NUM_OPS][8];
  bit [7:0] sd_dbe[NUM_OPS][8];
  bit [7:0] oi_sbe[NUM_OPS][MAX_IMG];
  bit [7:0] oi_dbe[NUM_OPS][MAX_IMG];
  bit [7:0] touched_regs[NUM_OPS];
  int inj_pct = 0;
  int ce_sd_exp = 0;
  int ce_sd_got = 0;
  int ce_oi_exp = 0;
  int ce_oi_got = 0;
  int slot_sbes = 0;
  int slot_dbes = 0;
  int img_sbes = 0;
  int img_dbes = 0;
  int bad_img_reads = 0;
  int lines_dropped = 0;
  logic [LINE_W-1:0] asm_exp_line[$];
  int writes_seen = 0;
  int holds_seen = 0;
  int held_cycles = 0;
  int capt_kills = 0;

  int tb_seed;

  // List traffic and what it exercised
  int list_pct = 0;
  int ord_b_max = 0;
  int list_lines = 0;
  int multi_slot_lines = 0;
  int dup_byte_lines = 0;
  int split_elems = 0;
  int ord_writes = 0;
  int ord_held_cycles = 0;
  int list_kills = 0;
  int list_stores = 0;
  int max_nimg = 0;

  // Image read checks
  logic [VLEN-1:0] ir_exp[$];
  bit [7:0] ir_bad[$];
  int ir_due[$];

  // Traffic knobs
  int kill_pct = 0;
  int commit_pct = 50;
  int sl_pct = 80;
  bit sl_hold = 1'b0;
  bit gen_on = 1'b0;
  int gen_mode = 0;
  int gen_count = 0;
  int overlap_base = 0;

  int overlap_base_list[2] = '{0, 8};

  // Throughput window
  int tp_first = -1;
  int tp_last = -1;
  int tp_lines = 0;
  bit tp_on = 1'b0;

  function automatic int first_active(int e, int from);
    for (int i = from; i < st_evl[e]; i++) begin
      if (i >= st_vstart[e] && (st_vm[e] || st_img[e][0][i])) return i;
    end
    return -1;
  endfunction

  // Register captured as image j of a store
  function automatic logic [6:0] img_reg(int e, int j);
    if (!st_vm[e] && j == 0) return st_vmask[e];
    return st_vs2[e] + 7'(st_vm[e] ? j : j - 1);
  endfunction

  // New list store: strided, indexed, segment, or free-form pieces
  task automatic make_list_store(input int e);
    int vlmax;
    int ibytes;
    int dup_set[8];
    logic [63:0] v;
    st_list[e]  = 1'b1;
    st_lkind[e] = (gen_mode == 4) ? 2 : $urandom_range(0, 4);
    st_eew[e]   = $urandom_range(0, 3);
    st_demul[e] = $urandom_range(0, 3);
    st_nf[e]    = (st_lkind[e] == 3) ? 1 : 0;
    if (st_lkind[e] == 3 && st_demul[e] == 3) st_demul[e] = 2;
    if ($urandom_range(0, 1) == 0 || st_lkind[e] == 3)
      st_nf[e] = $urandom_range(st_nf[e], (8 >> st_demul[e]) - 1);
    st_nregs[e] = (st_nf[e] + 1) << st_demul[e];
    vlmax = (64 << st_demul[e]) >> st_eew[e];
    st_evl[e] = $urandom_range(1, vlmax);
    st_vstart[e] = 0;
    if ($urandom_range(0, 3) == 0) st_vstart[e] = $urandom_range(0, st_evl[e] - 1);
    st_vm[e] = $urandom_range(0, 1);
    st_ieew[e] = 0;
    st_iregs[e] = 0;
    if (st_lkind[e] == 1 || st_lkind[e] == 2) begin
      st_ieew[e] = $urandom_range(0, 3);
      ibytes = st_evl[e] << st_ieew[e];
      st_iregs[e] = 1;
      while (st_iregs[e] * 64 < ibytes) st_iregs[e] *= 2;
      if (st_iregs[e] > 8) begin
        st_iregs[e] = 8;
        st_evl[e]   = 512 >> st_ieew[e];
        if (st_vstart[e] >= st_evl[e]) st_vstart[e] = 0;
      end
    end
    st_nimg[e] = (st_vm[e] ? 0 : 1) + st_iregs[e];
    st_vd[e] = 7'($urandom_range(0, (128 - st_nregs[e]) >> st_demul[e]) << st_demul[e]);
    st_vmask[e] = 7'($urandom_range(0, 127));
    st_vs2[e] = 7'($urandom_range(0, 128 - 8));
    st_base[e] = 64'h0000_4000_0000 + 64'($urandom_range(0, 4095));
    case ($urandom_range(
        0, 3
    ))
      0: st_stride[e] = 64'(1 << st_eew[e]) * 64'(st_nf[e] + 1);
      1: st_stride[e] = 64'd0;
      2: st_stride[e] = -64'($urandom_range(1, 150));
      default: st_stride[e] = 64'($urandom_range(1, 150));
    endcase

    // Index registers: a few distinct offsets, so lines and bytes repeat
    if (st_iregs[e] > 0) begin
      for (int j = 0; j < 8; j++) dup_set[j] = $urandom_range(0, 191);
      for (int r = 0; r < st_iregs[e]; r++) begin
        if (!reg_in_capture(st_vs2[e] + 7'(r))) begin
          for (int k = 0; k < (64 >> st_ieew[e]); k++) begin
            v = 64'(dup_set[$urandom_range(0, 7)]);
            for (int b = 0; b < (1 << st_ieew[e]); b++)
            vrf[st_vs2[e]+7'(r)][(k*(1<<st_ieew[e])+b)*8+:8] = v[b*8+:8];
          end
        end
      end
    end

    st_split[e] = st_evl[e];
    for (int r = 0; r < 8; r++) st_data[e][r] = (r < st_nregs[e]) ? vrf[st_vd[e]+7'(r)] : '0;
    for (int j = 0; j < MAX_IMG; j++) st_img[e][j] = (j < st_nimg[e]) ? vrf[img_reg(e, j)] : '0;
  endtask

  // New store: pick fields and snapshot its operands
  task automatic make_store(input int e);
    int kind;
    int vlmax;
    logic [63:0] start_a;
    logic [63:0] end_a;
    st_list[e] = 1'b0;
    st_nf[e] = 0;
    st_iregs[e] = 0;
    if (gen_mode >= 3 && $urandom_range(0, 99) < list_pct) begin
      make_list_store(e);
      return;
    end
    kind = $urandom_range(0, 9);
    st_vm[e] = 1'b1;
    st_vstart[e] = 0;
    if (gen_mode == 2) begin
      st_eew[e]   = 3;
      st_nregs[e] = 8;
      st_evl[e]   = 64;
    end else if (kind < 6) begin
      st_eew[e] = $urandom_range(0, 3);
      st_nregs[e] = 1 << $urandom_range(0, 3);
      vlmax = (st_nregs[e] * VLENB) >> st_eew[e];
      st_evl[e] = $urandom_range(1, vlmax);
      st_vm[e] = $urandom_range(0, 1);
      if ($urandom_range(0, 3) == 0) st_vstart[e] = $urandom_range(0, st_evl[e] - 1);
    end else if (kind < 8) begin
      st_eew[e]   = $urandom_range(0, 3);
      st_nregs[e] = 1 << $urandom_range(0, 3);
      st_evl[e]   = (st_nregs[e] * VLENB) >> st_eew[e];
      if ($urandom_range(0, 3) == 0) st_vstart[e] = $urandom_range(0, st_evl[e] - 1);
    end else begin
      st_eew[e]   = 0;
      st_nregs[e] = 1;
      st_evl[e]   = $urandom_range(1, 64);
    end
    st_nimg[e] = (st_vm[e] ? 0 : 1);
    if (gen_mode != 2 && $urandom_range(0, 4) == 0) st_nimg[e] += $urandom_range(1, 2);
    st_vd[e] = 7'($urandom_range(0, 127 / st_nregs[e]) * st_nregs[e]);
    st_vmask[e] = 7'($urandom_range(0, 127));
    st_vs2[e] = 7'($urandom_range(0, 125));
    if (gen_mode >= 3 && !st_vm[e] && $urandom_range(0, 3) == 0) st_nimg[e] = 9;

    // Base: near page ends now and then, a small window in the overlap phase
    if (gen_mode == 1) begin
      st_base[e] = 64'h0000_2000_0000 + 64'(overlap_base) + 64'($urandom_range(0, 200));
    end else if (gen_mode == 2) begin
      st_base[e] = 64'h0000_3000_0000 + 64'(stores_made) * 512 + 64'(overlap_base);
    end else if ($urandom_range(0, 2) == 0) begin
      st_base[e] = 64'h0000_1000_0000 + 64'($urandom_range(1, 64)) * 4096 -
          64'($urandom_range(0, 600));
    end else begin
      st_base[e] = 64'h0000_1000_0000 + 64'($urandom_range(0, 1 << 20));
    end
    start_a = st_base[e] + 64'(st_vstart[e] << st_eew[e]);
    end_a   = st_base[e] + 64'(st_evl[e] << st_eew[e]);
    if (((end_a - 1) >> 12) != (start_a >> 12)) begin
      st_split[e] = int'((((end_a - 1) & ~64'hFFF) - st_base[e]) >> st_eew[e]);
    end else begin
      st_split[e] = st_evl[e];
    end

    for (int r = 0; r < 8; r++) st_data[e][r] = (r < st_nregs[e]) ? vrf[st_vd[e]+7'(r)] : '0;
    for (int j = 0; j < MAX_IMG; j++) st_img[e][j] = (j < st_nimg[e]) ? vrf[img_reg(e, j)] : '0;
  endtask

  // Line items of a perform pass, as the AGU and xlat would send them
  task automatic make_items(input int e);
    logic [63:0] start_a;
    logic [63:0] end_a;
    logic [63:0] la;
    logic [63:0] d;
    logic [VLENB-1:0] bm;
    logic [VLENB-1:0] trim;
    int el;
    bit any;
    bit last_is_line;
    item_line.delete();
    item_bmask.delete();
    item_rel.delete();
    item_rot.delete();
    item_end.delete();
    item_list.delete();
    item_ord.delete();
    item_pieces.delete();
    start_a = st_base[e] + 64'(st_vstart[e] << st_eew[e]);
    end_a = st_base[e] + 64'(st_evl[e] << st_eew[e]);
    last_is_line = 1'b0;
    for (la = start_a & ~64'h3F; la < end_a; la += 64) begin
      bm = '0;
      for (int k = 0; k < VLENB; k++) begin
        d  = la + 64'(k) - st_base[e];
        el = int'(d >> st_eew[e]);
        if (la + 64'(k) >= st_base[e] && el >= st_vstart[e] && el < st_evl[e] &&
            (st_vm[e] || st_img[e][0][el]))
          bm[k] = 1'b1;
      end
      if (gen_mode != 2 && $urandom_range(0, 9) == 0) begin
        trim = {$urandom(), $urandom()};
        bm &= trim;
      end
      any = |bm;
      last_is_line = any;
      if (any) begin
        item_line.push_back(la[PA_W-1:6]);
        item_bmask.push_back(bm);
        item_rel.push_back(4'((la - (st_base[e] & ~64'h3F)) >> 6));
        item_rot.push_back(st_base[e][5:0]);
        item_end.push_back(1'b0);
        item_list.push_back(1'b0);
        item_ord.push_back(1'b0);
        item_pieces.push_back('0);
      end
    end
    if (last_is_line && $urandom_range(0, 1) == 0) begin
      item_end[item_end.size()-1] = 1'b1;
    end else begin
      item_line.push_back('0);
      item_bmask.push_back('0);
      item_rel.push_back('0);
      item_rot.push_back('0);
      item_end.push_back(1'b1);
      item_list.push_back(1'b0);
      item_ord.push_back(1'b0);
      item_pieces.push_back('0);
    end
    st_lines_left[e] = 0;
  endtask

  // Open list line of the run coalescer
  logic [LINE_W-1:0] run_line;
  logic [`OJV_PCS_W-1:0] run_pieces;
  int run_count;

  function automatic logic [VLENB-1:0] pieces_bmask(logic [`OJV_PCS_W-1:0] pcs);
    logic [VLENB-1:0] m;
    logic [`OJV_PC_W-1:0] pc;
    m = '0;
    for (int p = 0; p < `OJV_PIECES; p++) begin
      pc = pcs[p*`OJV_PC_W+:`OJV_PC_W];
      if (pc[`OJV_PC_VALID])
        for (int b = 0; b <= int'(pc[`OJV_PC_LEN]); b++) m[int'(pc[`OJV_PC_OFF])+b] = 1'b1;
    end
    return m;
  endfunction

  task automatic run_close(input int e);
    if (run_count > 0) begin
      item_line.push_back(run_line);
      item_bmask.push_back(pieces_bmask(run_pieces));
      item_rel.push_back(4'($urandom()));
      item_rot.push_back(6'($urandom()));
      item_end.push_back(1'b0);
      item_list.push_back(1'b1);
      item_ord.push_back(st_lkind[e] == 2);
      item_pieces.push_back(run_pieces);
    end
    run_count  = 0;
    run_pieces = '0;
  endtask

  task automatic run_add(input int e, input logic [LINE_W-1:0] line, input int off, input int len,
                         input int rel, input int rby, input int elem);
    logic [`OJV_PC_W-1:0] pc;
    if (run_count > 0 && (line != run_line || run_count == `OJV_PIECES)) run_close(e);
    run_line = line;
    pc = '0;
    pc[`OJV_PC_VALID] = 1'b1;
    pc[`OJV_PC_OFF] = 6'(off);
    pc[`OJV_PC_LEN] = 3'(len - 1);
    pc[`OJV_PC_REL] = 3'(rel);
    pc[`OJV_PC_RBY] = 6'(rby);
    pc[`OJV_PC_ELEM] = 10'(elem);
    run_pieces[run_count*`OJV_PC_W+:`OJV_PC_W] = pc;
    run_count++;
  endtask

  // Line items of a list store's perform pass: field elements in walk order,
  // split at line ends, joined into runs of one line and at most 8 pieces
  task automatic make_list_items(input int e);
    int limit;
    int rel;
    int rby;
    int bytes;
    int img;
    int ioff;
    int first;
    int n;
    int np;
    logic [63:0] idx;
    logic [63:0] a;
    logic [63:0] a2;
    item_line.delete();
    item_bmask.delete();
    item_rel.delete();
    item_rot.delete();
    item_end.delete();
    item_list.delete();
    item_ord.delete();
    item_pieces.delete();
    run_count = 0;
    run_pieces = '0;
    limit = st_evl[e];
    if ($urandom_range(0, 4) == 0) limit = $urandom_range(st_vstart[e], st_evl[e]);
    bytes = 1 << st_eew[e];
    if (st_lkind[e] == 4) begin
      // Free-form pieces: any register, overlapping bytes, any order
      n = $urandom_range(1, 12);
      for (int l = 0; l < n; l++) begin
        a  = st_base[e] + 64'($urandom_range(0, 3) * 64);
        np = $urandom_range(1, 8);
        for (int p = 0; p < np; p++) begin
          bytes = $urandom_range(1, 8);
          ioff  = $urandom_range(0, 64 - bytes);
          run_add(e, a[PA_W-1:6], ioff, bytes, $urandom_range(0, st_nregs[e] - 1), $urandom_range(
                  0, 64 - bytes), l);
        end
        run_close(e);
      end
    end else begin
      for (int i = st_vstart[e]; i < limit; i++) begin
        if (!st_vm[e] && !st_img[e][0][i]) continue;
        idx = '0;
        if (st_iregs[e] > 0) begin
          img  = (st_vm[e] ? 0 : 1) + ((i << st_ieew[e]) >> 6);
          ioff = (i << st_ieew[e]) & 63;
          for (int b = 0; b < (1 << st_ieew[e]); b++) idx[b*8+:8] = st_img[e][img][(ioff+b)*8+:8];
        end
        for (int f = 0; f <= st_nf[e]; f++) begin
          case (st_lkind[e])
            0: a = st_base[e] + 64'(i) * st_stride[e] + 64'(f << st_eew[e]);
            3: a = st_base[e] + (64'(i * (st_nf[e] + 1) + f) << st_eew[e]);
            default: a = st_base[e] + idx + 64'(f << st_eew[e]);
          endcase
          rel   = (f << st_demul[e]) + ((i << st_eew[e]) >> 6);
          rby   = (i << st_eew[e]) & 63;
          first = 64 - int'(a[5:0]);
          if (first >= bytes) begin
            run_add(e, a[PA_W-1:6], int'(a[5:0]), bytes, rel, rby, i);
          end else begin
            a2 = a + 64'(first);
            run_add(e, a[PA_W-1:6], int'(a[5:0]), first, rel, rby, i);
            run_add(e, a2[PA_W-1:6], 0, bytes - first, rel, rby + first, i);
            split_elems++;
          end
        end
      end
      run_close(e);
    end
    if (item_line.size() > 0 && $urandom_range(0, 1) == 0) begin
      item_end[item_end.size()-1] = 1'b1;
    end else begin
      item_line.push_back('0);
      item_bmask.push_back('0);
      item_rel.push_back('0);
      item_rot.push_back('0);
      item_end.push_back(1'b1);
      item_list.push_back($urandom_range(0, 1));
      item_ord.push_back(1'b0);
      item_pieces.push_back('0);
    end
    st_lines_left[e] = 0;
  endtask

  // Expected list line: pieces applied in order, so a later piece wins
  function automatic logic [VLEN-1:0] list_line_data(int e, logic [`OJV_PCS_W-1:0] pcs);
    logic [VLEN-1:0] v;
    logic [`OJV_PC_W-1:0] pc;
    v = '0;
    for (int p = 0; p < `OJV_PIECES; p++) begin
      pc = pcs[p*`OJV_PC_W+:`OJV_PC_W];
      if (pc[`OJV_PC_VALID]) begin
        for (int b = 0; b <= int'(pc[`OJV_PC_LEN]); b++)
        v[(int'(pc[`OJV_PC_OFF])+b)*8+:8] =
              st_data[e][pc[`OJV_PC_REL]][(int'(pc[`OJV_PC_RBY])+b)*8+:8];
      end
    end
    return v;
  endfunction

  // What a list line exercises: several registers, bytes written twice
  task automatic note_list_line(logic [`OJV_PCS_W-1:0] pcs);
    bit [7:0] rels;
    bit [VLENB-1:0] seen;
    bit dup;
    logic [`OJV_PC_W-1:0] pc;
    rels = '0;
    seen = '0;
    dup  = 1'b0;
    for (int p = 0; p < `OJV_PIECES; p++) begin
      pc = pcs[p*`OJV_PC_W+:`OJV_PC_W];
      if (pc[`OJV_PC_VALID]) begin
        rels[pc[`OJV_PC_REL]] = 1'b1;
        for (int b = 0; b <= int'(pc[`OJV_PC_LEN]); b++) begin
          if (seen[int'(pc[`OJV_PC_OFF])+b]) dup = 1'b1;
          seen[int'(pc[`OJV_PC_OFF])+b] = 1'b1;
        end
      end
    end
    list_lines++;
    if ($countones(rels) > 1) multi_slot_lines++;
    if (dup) dup_byte_lines++;
  endtask

  function automatic logic [VLEN-1:0] line_data(int e, logic [LINE_W-1:0] line);
    logic [VLEN-1:0] v;
    logic [63:0] d;
    v = '0;
    for (int k = 0; k < VLENB; k++) begin
      d = {line, 6'd0} + 64'(k) - st_base[e];
      if ({line, 6'd0} + 64'(k) >= st_base[e] && d < 64'(st_nregs[e] * 64))
        v[k*8+:8] = st_data[e][d>>6][(d&63)*8+:8];
    end
    return v;
  endfunction

  function automatic bit strobed_equal(logic [VLEN-1:0] a, logic [VLEN-1:0] b, logic [VLENB-1:0] s);
    for (int k = 0; k < VLENB; k++) begin
      if (s[k] && a[k*8+:8] !== b[k*8+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit reg_in_capture(logic [6:0] r);
    for (int e = 0; e < NUM_OPS; e++) begin
      if (st_state[e] == S_CAPT) begin
        if (int'(r) >= int'(st_vd[e]) && int'(r) < int'(st_vd[e]) + st_nregs[e]) return 1'b1;
        for (int j = 0; j < st_nimg[e]; j++) if (r == img_reg(e, j)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Flip one or two bits of granule g in the RAM model of a slot or an image
  task automatic flip_bits(input bit image, input int addr, input int g, input int nbits);
    int pos[2];
    int b;
    pos[0] = $urandom_range(0, 71);
    pos[1] = (pos[0] + $urandom_range(1, 71)) % 72;
    for (int n = 0; n < nbits; n++) begin
      b = (pos[n] < 64) ? g * 64 + pos[n] : VLEN + g * 8 + pos[n] - 64;
      if (image) dut.u_img_ram.mem_reg[addr][b] = ~dut.u_img_ram.mem_reg[addr][b];
      else dut.u_slot_ram.mem_reg[addr][b] = ~dut.u_slot_ram.mem_reg[addr][b];
    end
  endtask

  // Plant single- and double-bit errors in a captured store's slots and images
  task automatic inject(input int e);
    int r;
    int g;
    int addr;
    bit dbe;
    for (int n = $urandom_range(1, 3); n > 0; n--) begin
      g   = $urandom_range(0, 7);
      dbe = ($urandom_range(0, 3) == 0);
      if (st_nimg[e] > 0 && $urandom_range(0, 2) == 0) begin
        r = $urandom_range(0, st_nimg[e] - 1);
        if (oi_sbe[e][r][g] || oi_dbe[e][r][g]) continue;
        addr = int'(dut.u_cap.u_img.img_map_reg[(e*MAX_IMG+r)*4+:4]);
        flip_bits(1'b1, addr, g, dbe ? 2 : 1);
        if (dbe) begin
          oi_dbe[e][r][g] = 1'b1;
          img_dbes++;
        end else begin
          oi_sbe[e][r][g] = 1'b1;
          img_sbes++;
        end
      end else begin
        r = $urandom_range(0, st_nregs[e] - 1);
        if (sd_sbe[e][r][g] || sd_dbe[e][r][g]) continue;
        addr = int'(dut.u_cap.u_data.slot_map_reg[(e*8+r)*5+:5]);
        flip_bits(1'b0, addr, g, dbe ? 2 : 1);
        if (dbe) begin
          sd_dbe[e][r][g] = 1'b1;
          slot_dbes++;
        end else begin
          sd_sbe[e][r][g] = 1'b1;
          slot_sbes++;
        end
      end
    end
  endtask

  // A contiguous line is dropped when a strobed byte comes from a bad granule
  function automatic bit contig_line_bad(int e, logic [LINE_W-1:0] line, logic [VLENB-1:0] bm);
    logic [63:0] d;
    for (int k = 0; k < VLENB; k++) begin
      if (bm[k]) begin
        d = {line, 6'd0} + 64'(k) - st_base[e];
        if (sd_dbe[e][d>>6][(d&63)>>3]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Same for a list line, where the last piece on a byte supplies it
  function automatic bit list_line_bad(int e, logic [`OJV_PCS_W-1:0] pcs);
    int src_rel[VLENB];
    int src_byte[VLENB];
    bit [VLENB-1:0] used;
    logic [`OJV_PC_W-1:0] pc;
    used = '0;
    for (int p = 0; p < `OJV_PIECES; p++) begin
      pc = pcs[p*`OJV_PC_W+:`OJV_PC_W];
      if (pc[`OJV_PC_VALID]) begin
        for (int b = 0; b <= int'(pc[`OJV_PC_LEN]); b++) begin
          used[int'(pc[`OJV_PC_OFF])+b] = 1'b1;
          src_rel[int'(pc[`OJV_PC_OFF])+b] = int'(pc[`OJV_PC_REL]);
          src_byte[int'(pc[`OJV_PC_OFF])+b] = int'(pc[`OJV_PC_RBY]) + b;
        end
      end
    end
    for (int k = 0; k < VLENB; k++) begin
      if (used[k] && sd_dbe[e][src_rel[k]][src_byte[k]>>3]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Corrected granules met by a list line: one read per distinct register
  function automatic int list_line_ce(int e, logic [`OJV_PCS_W-1:0] pcs);
    bit [7:0] rels;
    logic [`OJV_PC_W-1:0] pc;
    int n;
    rels = '0;
    n = 0;
    for (int p = 0; p < `OJV_PIECES; p++) begin
      pc = pcs[p*`OJV_PC_W+:`OJV_PC_W];
      if (pc[`OJV_PC_VALID]) rels[pc[`OJV_PC_REL]] = 1'b1;
    end
    for (int r = 0; r < 8; r++) if (rels[r]) n += $countones(sd_sbe[e][r]);
    return n;
  endfunction

  function automatic bit any_in_flight();
    for (int i = 0; i < NUM_WIDS; i++) if (fly_valid[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Inputs of one cycle, driven just after the clock edge
  task automatic drive();
    int free_e;
    int kx;
    int oldest;
    int cand[$];
    kill_valid = 1'b0;
    kill_ent = '0;
    st_alloc_split = split_due;
    st_alloc_valid = 1'b0;
    st_alloc_rec = '0;
    img_rd_valid = 1'b0;
    img_rd_ent = $urandom();
    img_rd_idx = $urandom();

    // Kill of the youngest uncommitted stores
    if (kill_pct > 0 && $urandom_range(0, 99) < kill_pct) begin
      cand.delete();
      for (int e = 0; e < NUM_OPS; e++)
      if (st_state[e] == S_CAPT || st_state[e] == S_DONE) cand.push_back(e);
      if (cand.size() > 0) begin
        kx = cand[$urandom_range(0, cand.size()-1)];
        kill_valid = 1'b1;
        for (int e = 0; e < NUM_OPS; e++)
        if ((st_state[e] == S_CAPT || st_state[e] == S_DONE) && st_seq[e] >= st_seq[kx])
          kill_ent[e] = 1'b1;
      end
    end

    // Reservation, checked against the free counts as ord does
    if (!kill_valid && gen_on && gen_count > 0) begin
      free_e = -1;
      for (int e = NUM_OPS - 1; e >= 0; e--) if (st_state[e] == S_FREE) free_e = e;
      if (free_e >= 0) begin
        make_store(free_e);
        if (st_free_slots >= 6'(st_nregs[free_e]) && st_free_imgs >= 5'(st_nimg[free_e])) begin
          st_alloc_valid = 1'b1;
          st_alloc_ent = 3'(free_e);
          st_alloc_rec[`OJV_OP_VM] = st_vm[free_e];
          st_alloc_rec[`OJV_OP_EEW] = 2'(st_eew[free_e]);
          st_alloc_rec[`OJV_OP_EVL] = 10'(st_evl[free_e]);
          st_alloc_rec[`OJV_OP_VSTART] = 10'(st_vstart[free_e]);
          st_alloc_rec[`OJV_OP_BASE] = st_base[free_e];
          st_alloc_rec[`OJV_OP_VD] = st_vd[free_e];
          st_alloc_rec[`OJV_OP_VMASK] = st_vmask[free_e];
          st_alloc_rec[`OJV_OP_VS2] = st_vs2[free_e];
          st_alloc_rec[`OJV_OP_NREGS] = 4'(st_nregs[free_e]);
          st_alloc_rec[`OJV_OP_NIMG] = 4'(st_nimg[free_e]);
          st_alloc_rec[`OJV_OP_STORE] = 1'b1;
          if (st_list[free_e]) begin
            st_alloc_rec[`OJV_OP_MOP] = (st_lkind[free_e] == 1) ? `OJV_MOP_IDXU :
                (st_lkind[free_e] == 2) ? `OJV_MOP_IDXO :
                (st_lkind[free_e] == 3) ? `OJV_MOP_UNIT : `OJV_MOP_STRIDE;
            st_alloc_rec[`OJV_OP_NF] = 3'(st_nf[free_e]);
            st_alloc_rec[`OJV_OP_DEMUL] = 2'(st_demul[free_e]);
            st_alloc_rec[`OJV_OP_IEEW] = 2'(st_ieew[free_e]);
            st_alloc_rec[`OJV_OP_STRIDE] = st_stride[free_e];
          end
          split_due = 10'(st_split[free_e]);
        end
      end
    end

    // Image read of a captured store
    if ($urandom_range(0, 3) == 0) begin
      cand.delete();
      for (int e = 0; e < NUM_OPS; e++)
      if (st_state[e] >= S_DONE && st_state[e] <= S_PERF && st_nimg[e] > 0 &&
            !(kill_valid && kill_ent[e]))
        cand.push_back(e);
      if (cand.size() > 0) begin
        kx = cand[$urandom_range(0, cand.size()-1)];
        img_rd_valid = 1'b1;
        img_rd_ent = 3'(kx);
        img_rd_idx = 4'($urandom_range(0, st_nimg[kx] - 1));
      end
    end

    // Store line stream
    sl_valid = 1'b0;
    if (cur_ent < 0 && perf_q.size() > 0) begin
      cur_ent = perf_q.pop_front();
      st_state[cur_ent] = S_PERF;
      if (st_list[cur_ent]) make_list_items(cur_ent);
      else make_items(cur_ent);
    end
    if (cur_ent >= 0 && item_line.size() > 0 && (sl_hold || $urandom_range(0, 99) < sl_pct)) begin
      sl_valid = 1'b1;
      sl_end   = item_end[0];
      sl_ent   = 3'(cur_ent);
      sl_line  = item_line[0];
      sl_bmask = item_bmask[0];
      sl_rel   = item_rel[0];
      sl_rot   = item_rot[0];
      sl_list   = item_list[0];
      sl_ord    = item_ord[0];
      sl_pieces = item_pieces[0];
    end else begin
      sl_end   = $urandom();
      sl_ent   = $urandom();
      sl_line  = {$urandom(), $urandom()};
      sl_bmask = {$urandom(), $urandom()};
      sl_rel   = $urandom();
      sl_rot   = $urandom();
      sl_list   = $urandom();
      sl_ord    = $urandom();
      sl_pieces = {8{$urandom()}};
    end

    // VRF ports
    s_vrfb_data = pb_pipe_valid[1] ? vrf[pb_pipe_reg[1]] : {16{$urandom()}};
    pa_st_rsp_valid = pa_pipe_valid[1];
    s_vrfa_data = pa_pipe_valid[1] ? vrf[pa_pipe_reg[1]] : {16{$urandom()}};
    pa_st_req_ready = ($urandom_range(0, 99) < 60);

    // AXI slave
    m_axi_awready = ($urandom_range(0, 99) < ready_pct);
    m_axi_wready = ($urandom_range(0, 99) < ready_pct);
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = 2'b00;
    cand.delete();
    for (int i = 0; i < NUM_WIDS; i++)
      if (fly_valid[i] && fly_paired[i] && fly_due[i] <= cycle) cand.push_back(i);
    if (cand.size() > 0) begin
      kx = cand[$urandom_range(0, cand.size()-1)];
      m_axi_bvalid = 1'b1;
      m_axi_bid = 6'(kx);
      if ($urandom_range(0, 99) < err_pct) m_axi_bresp = $urandom_range(0, 1) ? 2'b10 : 2'b11;
    end
  endtask

  // Outputs and handshakes of the cycle, sampled before the next edge
  task automatic sample ();
    int e;
    int id;
    logic [VLENB-1:0] s;
    int lo_e;
    int hi_e;
    bit reuse;
    reuse = 1'b0;

    // Expected write errors from the previous cycle's B; timeouts otherwise
    if (werr_exp_q.size() > 0) begin
      check(
          werr_valid && werr_cause == 4'(werr_exp_q[0]) && werr_line == werr_line_q[0] &&
                werr_id_valid && werr_id == 6'(werr_id_q[0]),
          $sformatf(
          "werr cause %0d line %h id %0d, want %0d %h %0d",
          werr_cause,
          werr_line,
          werr_id,
          werr_exp_q[0],
          werr_line_q[0],
          werr_id_q[0]
          ));
      void'(werr_exp_q.pop_front());
      void'(werr_line_q.pop_front());
      void'(werr_id_q.pop_front());
    end else if (werr_valid) begin
      id = int'(werr_id);
      check(
          werr_cause == 4'd3 && werr_id_valid && id < NUM_WIDS && fly_valid[id] && fly_paired[id] &&
                !fly_tmo[id] && werr_line == fly_line[id] &&
                cycle - fly_aw_cycle[id] > int'(wdog_limit) &&
                cycle - fly_aw_cycle[id] <= int'(wdog_limit) + int'(wdog_limit) / 4 + 10 + NUM_WIDS,
          $sformatf(
          "timeout report cause %0d id %0d line %h, %0d cycles after AW",
          werr_cause,
          id,
          werr_line,
          cycle - fly_aw_cycle[id]
          ));
      if (id < NUM_WIDS && fly_valid[id] && !fly_tmo[id]) begin
        fly_tmo[id] = 1'b1;
        st_wr_inflight[fly_ent[id]]--;
        timeouts_seen++;
      end
    end

    // Every write held past the bound has been reported
    for (int i = 0; i < NUM_WIDS; i++) begin
      if (fly_valid[i] && fly_paired[i] && !fly_tmo[i] && !fly_overdue[i] &&
          cycle - fly_aw_cycle[i] > int'(wdog_limit) + int'(wdog_limit) / 4 + 10 + NUM_WIDS) begin
        fly_overdue[i] = 1'b1;
        check(1'b0, $sformatf("write %0d not timed out after %0d cycles", i, cycle - fly_aw_cycle[i]
              ));
      end
    end

    // Slot errors: dropped lines in order, corrected counts
    ce_sd_got += int'(ce_sd_count);
    ce_oi_got += int'(ce_oi_count);
    if (asm_err_valid) begin
      check(
          asm_exp_line.size() > 0 && asm_err_line == asm_exp_line[0] && asm_err_cause == 4'd4 &&
                !asm_err_id_valid,
          $sformatf("asm_err line %h", asm_err_line));
      if (asm_exp_line.size() > 0) void'(asm_exp_line.pop_front());
    end

    // Capture done
    if (cap_done_valid) begin
      e = cap_done_ent;
      check(st_state[e] == S_CAPT && !(kill_valid && kill_ent[e]), $sformatf(
            "cap_done for entry %0d in state %0d", e, st_state[e]));
      if (!st_vm[e]) begin
        lo_e = first_active(e, st_vstart[e]);
        hi_e = first_active(e, st_split[e]);
        check(cap_lo_valid == (lo_e >= 0) && (lo_e < 0 || cap_lo == 10'(lo_e)), $sformatf(
              "cap_lo %0d/%0d want %0d", cap_lo_valid, cap_lo, lo_e));
        check(cap_hi_valid == (hi_e >= 0) && (hi_e < 0 || cap_hi == 10'(hi_e)), $sformatf(
              "cap_hi %0d/%0d want %0d", cap_hi_valid, cap_hi, hi_e));
      end
      st_state[e] = S_DONE;
      reuse = 1'b1;
      if (inj_pct > 0 && $urandom_range(0, 99) < inj_pct) inject(e);
    end

    // Image read data two cycles after the request, corrected, bad granules flagged
    if (ir_due.size() > 0 && ir_due[0] == cycle) begin
      check(img_rd_bad == ir_bad[0], $sformatf("img_rd_bad %h want %h", img_rd_bad, ir_bad[0]));
      for (int g = 0; g < 8; g++) begin
        if (!ir_bad[0][g]) check(img_rd_data[g*64+:64] === ir_exp[0][g*64+:64], "image read data");
      end
      void'(ir_due.pop_front());
      void'(ir_exp.pop_front());
      void'(ir_bad.pop_front());
    end
    if (img_rd_valid) begin
      ir_due.push_back(cycle + 2);
      ir_exp.push_back(st_img[img_rd_ent][img_rd_idx]);
      ir_bad.push_back(oi_dbe[img_rd_ent][img_rd_idx]);
      ce_oi_exp += $countones(oi_sbe[img_rd_ent][img_rd_idx]);
      if (oi_dbe[img_rd_ent][img_rd_idx] != 0) bad_img_reads++;
    end

    // Kill frees the entries at once
    if (kill_valid) begin
      for (int k = 0; k < NUM_OPS; k++) begin
        if (kill_ent[k]) begin
          if (st_state[k] == S_CAPT) capt_kills++;
          if (st_list[k]) list_kills++;
          st_state[k] = S_FREE;
          stores_killed++;
        end
      end
    end

    // Store done
    if (st_done_valid) begin
      e = st_done_ent;
      check(st_state[e] == S_DRAIN && st_wr_inflight[e] == 0 && st_lines_left[e] == 0, $sformatf(
            "st_done entry %0d state %0d inflight %0d left %0d",
            e,
            st_state[e],
            st_wr_inflight[e],
            st_lines_left[e]
            ));
      st_state[e] = S_FREE;
      stores_done++;
    end

    if (st_alloc_valid) begin
      st_state[st_alloc_ent] = S_CAPT;
      st_seq[st_alloc_ent] = seq_next++;
      st_wr_inflight[st_alloc_ent] = 0;
      touched_regs[st_alloc_ent] = '0;
      for (int r = 0; r < 8; r++) begin
        sd_sbe[st_alloc_ent][r] = '0;
        sd_dbe[st_alloc_ent][r] = '0;
      end
      for (int j = 0; j < MAX_IMG; j++) begin
        oi_sbe[st_alloc_ent][j] = '0;
        oi_dbe[st_alloc_ent][j] = '0;
      end
      stores_made++;
      gen_count--;
      if (st_list[st_alloc_ent]) list_stores++;
      if (st_nimg[st_alloc_ent] > max_nimg) max_nimg = st_nimg[st_alloc_ent];
    end

    // Commit the oldest captured store now and then
    e = -1;
    for (int k = 0; k < NUM_OPS; k++) begin
      if ((st_state[k] == S_CAPT || st_state[k] == S_DONE) && (e < 0 || st_seq[k] < st_seq[e]))
        e = k;
    end
    if (e >= 0 && st_state[e] == S_DONE && $urandom_range(0, 99) < commit_pct) begin
      st_state[e] = S_COMMIT;
      perf_q.push_back(e);
    end

    // Store items; an offered item stays until taken
    sl_hold = sl_valid && !sl_ready;
    if (sl_valid && sl_ready) begin
      if (sl_bmask != '0 && (sl_list ? list_line_bad(
              cur_ent, sl_pieces
          ) : contig_line_bad(
              cur_ent, sl_line, sl_bmask
          ))) begin
        asm_exp_line.push_back(sl_line);
        lines_dropped++;
      end else if (sl_bmask != '0) begin
        exp_line.push_back(sl_line);
        exp_strb.push_back(sl_bmask);
        if (sl_list) begin
          exp_data.push_back(list_line_data(cur_ent, sl_pieces));
          note_list_line(sl_pieces);
        end else begin
          exp_data.push_back(line_data(cur_ent, sl_line));
        end
        exp_ent.push_back(cur_ent);
        exp_ord.push_back(sl_ord);
        st_lines_left[cur_ent]++;
      end

      // A contiguous store reads each register it strobes once; a list line
      // reads every register its pieces name
      if (sl_list && sl_bmask != '0) begin
        ce_sd_exp += list_line_ce(cur_ent, sl_pieces);
      end else if (sl_bmask != '0) begin
        for (int k = 0; k < VLENB; k++) begin
          if (sl_bmask[k])
            touched_regs[cur_ent][({sl_line, 6'd0}+64'(k)-st_base[cur_ent])>>6] = 1'b1;
        end
      end
      if (sl_end) begin
        for (int r = 0; r < 8; r++)
        if (touched_regs[cur_ent][r]) ce_sd_exp += $countones(sd_sbe[cur_ent][r]);
        touched_regs[cur_ent] = '0;
      end
      void'(item_list.pop_front());
      void'(item_ord.pop_front());
      void'(item_pieces.pop_front());
      void'(item_line.pop_front());
      void'(item_bmask.pop_front());
      void'(item_rel.pop_front());
      void'(item_rot.pop_front());
      void'(item_end.pop_front());
      if (sl_end) begin
        st_state[cur_ent] = S_DRAIN;
        cur_ent = -1;
      end
    end

    // VRF request pipes
    pb_pipe_valid[1] = pb_pipe_valid[0];
    pb_pipe_reg[1]   = pb_pipe_reg[0];
    pb_pipe_valid[0] = m_vrfb_valid;
    pb_pipe_reg[0]   = m_vrfb_reg;
    pa_pipe_valid[1] = pa_pipe_valid[0];
    pa_pipe_reg[1]   = pa_pipe_reg[0];
    pa_pipe_valid[0] = pa_st_req_valid && pa_st_req_ready;
    pa_pipe_reg[0]   = pa_st_req_reg;

    // AW and W
    check(m_axi_bready, "bready low");
    if (m_axi_awvalid && m_axi_awready) begin
      id = int'(m_axi_awid);
      s  = m_axi_wvalid ? m_axi_wstrb : w_strb_q[0];
      check(
          m_axi_awlen == 0 && m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 &&
                m_axi_awaddr[5:0] == 0 && id < NUM_WIDS && !fly_valid[id],
          $sformatf("AW fields id %0d", id));
      for (int i = 0; i < NUM_WIDS; i++) begin
        if (fly_valid[i] && fly_line[i] == m_axi_awaddr[PA_W-1:6]) begin
          holds_seen++;
          check((fly_strb[i] & s) == '0, $sformatf("write %0d overlaps write %0d in flight", id, i
                ));
        end
      end
      fly_ord[id] = (aw_id_q.size() < exp_ord.size()) && exp_ord[aw_id_q.size()];
      if (fly_ord[id]) begin
        ord_writes++;
        for (int i = 0; i < NUM_WIDS; i++)
        check(!(fly_valid[i] && fly_ord[i]), $sformatf(
              "ordered write %0d sent before ordered write %0d had its B", id, i));
      end
      fly_valid[id]  = 1'b1;
      fly_tmo[id]    = 1'b0;
      fly_overdue[id] = 1'b0;
      fly_aw_cycle[id] = cycle;
      fly_line[id]   = m_axi_awaddr[PA_W-1:6];
      fly_strb[id]   = s;
      fly_paired[id] = 1'b0;
      aw_id_q.push_back(id);
      aw_addr_q.push_back(m_axi_awaddr);
      writes_seen++;
      if (tp_on) begin
        if (tp_first < 0) tp_first = cycle;
        tp_last = cycle;
        tp_lines++;
      end
    end
    if (m_axi_wvalid && m_axi_wready) begin
      check(m_axi_wlast, "wlast low");
      w_data_q.push_back(m_axi_wdata);
      w_strb_q.push_back(m_axi_wstrb);
    end
    while (aw_id_q.size() > 0 && w_data_q.size() > 0) begin
      id = aw_id_q.pop_front();
      if (exp_line.size() == 0) begin
        check(1'b0, "write with nothing expected");
      end else begin
        check(aw_addr_q[0][PA_W-1:6] == exp_line[0] && w_strb_q[0] == exp_strb[0] && strobed_equal(
              w_data_q[0], exp_data[0], exp_strb[0]), $sformatf(
              "write line %h strb %h, want line %h strb %h",
              aw_addr_q[0][PA_W-1:6],
              w_strb_q[0],
              exp_line[0],
              exp_strb[0]
              ));
        if (!strobed_equal(w_data_q[0], exp_data[0], exp_strb[0]) && failed < 20) begin
          for (int k = 0; k < VLENB; k++)
          if (exp_strb[0][k] && w_data_q[0][k*8+:8] !== exp_data[0][k*8+:8])
            $display(
                "  byte %0d got %h want %h ent %0d base %h vd %0d nregs %0d",
                k,
                w_data_q[0][k*8+:8],
                exp_data[0][k*8+:8],
                exp_ent[0],
                st_base[exp_ent[0]],
                st_vd[exp_ent[0]],
                st_nregs[exp_ent[0]]
            );
        end
        fly_ent[id] = exp_ent[0];
        st_wr_inflight[exp_ent[0]]++;
        st_lines_left[exp_ent[0]]--;
        void'(exp_line.pop_front());
        void'(exp_strb.pop_front());
        void'(exp_data.pop_front());
        void'(exp_ent.pop_front());
        void'(exp_ord.pop_front());
      end
      fly_paired[id] = 1'b1;
      fly_due[id] = cycle + $urandom_range(b_lat_min, b_lat_max);
      if (fly_ord[id] && ord_b_max > 0) fly_due[id] = cycle + $urandom_range(b_lat_min, ord_b_max);
      if (hold_pct > 0 && $urandom_range(0, 99) < hold_pct)
        fly_due[id] = cycle + $urandom_range(hold_min, hold_max);
      void'(aw_addr_q.pop_front());
      void'(w_data_q.pop_front());
      void'(w_strb_q.pop_front());
    end

    // Lines held back by a write in flight (a coverage count only)
    if (dut.u_wtrk.q_valid && dut.u_wtrk.q_is_line && dut.u_wtrk.conflict) held_cycles++;
    if (dut.u_wtrk.q_valid && dut.u_wtrk.q_is_line && dut.u_wtrk.q_ord && dut.u_wtrk.ord_busy)
      ord_held_cycles++;
    if (dut.u_wtrk.q_valid && dut.u_wtrk.q_is_line &&
        |(dut.u_wtrk.overlap & dut.u_wtrk.timeout_reg))
      tmo_held_cycles++;

    // Vector issue may reuse registers once no capture needs them
    if (reuse) begin
      for (int k = 0; k < 4; k++) begin
        lo_e = $urandom_range(0, 127);
        if (!reg_in_capture(7'(lo_e))) vrf[lo_e] = {16{$urandom()}};
      end
    end

    // B; a late B after a timeout only frees the entry
    if (m_axi_bvalid) begin
      id = int'(m_axi_bid);
      fly_valid[id] = 1'b0;
      if (fly_tmo[id]) begin
        late_bs++;
        if (m_axi_bresp[1]) late_b_errors++;
      end else begin
        st_wr_inflight[fly_ent[id]]--;
        if (m_axi_bresp == 2'b10 || m_axi_bresp == 2'b11) begin
          werr_exp_q.push_back(m_axi_bresp == 2'b10 ? 1 : 2);
          werr_line_q.push_back(fly_line[id]);
          werr_id_q.push_back(id);
        end
      end
    end
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
    drive();
    @(negedge clk);
    sample ();
  endtask

  function automatic bit all_quiet();
    for (int e = 0; e < NUM_OPS; e++) if (st_state[e] != S_FREE) return 1'b0;
    return (cur_ent < 0) && (perf_q.size() == 0);
  endfunction

  // Run a batch of stores, wait for every one to finish, then 40 quiet cycles.
  // The three stages share one call of step(), because Verilator inlines it at
  // every call.
  task automatic run_batch(input int count, input int limit);
    int t;
    int stage;
    int quiet;
    gen_on = 1'b1;
    gen_count = count;
    t = 0;
    stage = 0;
    quiet = 0;
    while (stage < 3) begin
      if (stage == 0 && !((gen_count > 0 || !all_quiet()) && t < limit)) begin
        gen_on = 1'b0;
        stage  = 1;
      end
      if (stage == 1 && !(any_in_flight() && t < limit)) begin
        check(t < limit, $sformatf("batch finished within %0d cycles", limit));
        kill_pct = 0;
        stage = 2;
      end
      if (stage == 2 && quiet == 40) begin
        stage = 3;
      end else begin
        if (stage == 0 && gen_mode == 1 && $urandom_range(0, 15) == 0)
          overlap_base = $urandom_range(0, 3) * 64;
        step();
        if (stage == 2) quiet++;
        else t++;
      end
    end
    check(ce_sd_got == ce_sd_exp && ce_oi_got == ce_oi_exp, $sformatf(
          "corrected counts slots %0d/%0d images %0d/%0d (got/want)",
          ce_sd_got,
          ce_sd_exp,
          ce_oi_got,
          ce_oi_exp
          ));
    check(asm_exp_line.size() == 0, "every dropped line reported");
    check(st_free_slots == NUM_SLOTS && st_free_imgs == NUM_IMGS, $sformatf(
          "free counts %0d/%0d after batch", st_free_slots, st_free_imgs));
    check(idle, "idle after batch");
    check(exp_line.size() == 0, "all expected writes seen");
  endtask

  initial begin
    int batch_count;
    int batch_limit;

    // Stimulus seed; +tbseed=N picks another
    if (!$value$plusargs("tbseed=%d", tb_seed)) tb_seed = 32'h5eed_0057;
    void'($urandom(tb_seed));
    for (int r = 0; r < 128; r++) vrf[r] = {16{$urandom()}};
    for (int e = 0; e < NUM_OPS; e++) st_state[e] = S_FREE;
    for (int i = 0; i < NUM_WIDS; i++) begin
      fly_valid[i] = 1'b0;
      fly_tmo[i] = 1'b0;
      fly_overdue[i] = 1'b0;
    end
    pb_pipe_valid[0] = 0;
    pb_pipe_valid[1] = 0;
    pa_pipe_valid[0] = 0;
    pa_pipe_valid[1] = 0;
    kill_valid = 0;
    kill_ent = 0;
    st_alloc_valid = 0;
    st_alloc_ent = 0;
    st_alloc_rec = 0;
    st_alloc_split = 0;
    split_due = 0;
    sl_valid = 0;
    img_rd_valid = 0;
    m_axi_bvalid = 0;
    m_axi_awready = 0;
    m_axi_wready = 0;
    pa_st_req_ready = 0;
    pa_st_rsp_valid = 0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    // Every phase runs its batch through the one call below, because Verilator
    // inlines a task at each call site and a batch holds the whole driver and
    // monitor
    for (int phase = 0; phase < 8; phase++) begin
      case (phase)
        // Random stores with kills, backpressure, out-of-order B and errors
        0: begin
          gen_mode = 0;
          kill_pct = 2;
          batch_count = 400;
          batch_limit = 40000;
        end

        // Many stores on a few lines, so strobes overlap
        1: begin
          gen_mode = 1;
          kill_pct = 1;
          batch_count = 200;
          batch_limit = 40000;
        end

        // List stores mixed with contiguous ones, with kills, backpressure and errors
        2: begin
          gen_mode = 3;
          kill_pct = 2;
          list_pct = 60;
          batch_count = 300;
          batch_limit = 80000;
        end

        // Ordered indexed stores with slow B responses
        3: begin
          gen_mode = 4;
          kill_pct = 1;
          list_pct = 100;
          ord_b_max = 60;
          batch_count = 60;
          batch_limit = 80000;
        end

        // Single- and double-bit errors planted in slots and images after capture
        4: begin
          gen_mode = 3;
          kill_pct = 2;
          list_pct = 50;
          inj_pct = 40;
          batch_count = 300;
          batch_limit = 80000;
        end

        // Write watchdog: some B responses held past the limit, on overlapping lines
        5: begin
          gen_mode = 1;
          kill_pct = 1;
          wdog_limit = 16'd40;
          hold_pct = 8;
          batch_count = 200;
          batch_limit = 60000;
        end

        // LMUL-8 vse64 streams, aligned then misaligned, memory without backpressure
        default: begin
          if (phase == 6) begin
            gen_mode = 2;
            ready_pct = 100;
            err_pct = 0;
            b_lat_min = 20;
            b_lat_max = 20;
            commit_pct = 100;
            sl_pct = 100;
          end
          overlap_base = overlap_base_list[phase-6];
          tp_on = 1'b1;
          tp_first = -1;
          tp_lines = 0;
          batch_count = 40;
          batch_limit = 20000;
        end
      endcase

      run_batch(batch_count, batch_limit);

      case (phase)
        0: begin
          $display("random: %0d stores, %0d done, %0d killed (%0d in capture), %0d writes",
                   stores_made, stores_done, stores_killed, capt_kills, writes_seen);
          check(capt_kills > 10, "kills during capture were exercised");
        end

        1: begin
          $display("overlap: %0d writes, %0d same-line meetings, %0d cycles held", writes_seen,
                   holds_seen, held_cycles);
          check(held_cycles > 100, "overlap holds were exercised");
        end

        2: begin
          $display(
              "list: %0d list stores, %0d list lines, %0d from several registers, %0d with bytes written twice, %0d split elements, %0d list stores killed, up to %0d images",
              list_stores, list_lines, multi_slot_lines, dup_byte_lines, split_elems, list_kills,
              max_nimg);
        end

        3: begin
          ord_b_max = 0;
          $display("ordered: %0d ordered writes, %0d cycles an ordered line waited for a B",
                   ord_writes, ord_held_cycles);
          check(list_lines > 500, "list lines were assembled");
          check(multi_slot_lines > 100, "list lines from several registers");
          check(dup_byte_lines > 50, "list lines with bytes written twice");
          check(split_elems > 50, "split elements");
          check(list_kills > 5, "kills of list stores before commit");
          check(max_nimg == MAX_IMG, "a store with nine images");
          check(ord_writes > 100, "ordered writes");
          check(ord_held_cycles > 200, "ordered lines waited for an earlier B");
        end

        4: begin
          inj_pct = 0;
          $display(
              "secded: slots %0d single %0d double, images %0d single %0d double; %0d/%0d slot and %0d/%0d image corrections, %0d lines dropped, %0d image reads with a bad granule",
              slot_sbes, slot_dbes, img_sbes, img_dbes, ce_sd_got, ce_sd_exp, ce_oi_got, ce_oi_exp,
              lines_dropped, bad_img_reads);
          check(slot_sbes > 50 && slot_dbes > 10 && img_sbes > 10 && img_dbes > 3,
                "errors planted in slots and images");
          check(ce_sd_exp > 20 && ce_oi_exp > 10, "corrections counted");
          check(lines_dropped > 5 && bad_img_reads > 3, "dropped lines and bad image granules");
        end

        5: begin
          hold_pct   = 0;
          wdog_limit = 16'h1000;
          $display(
              "watchdog: %0d timeouts, %0d late B (%0d with an error), %0d cycles a line waited for a timed-out write",
              timeouts_seen, late_bs, late_b_errors, tmo_held_cycles);
          check(timeouts_seen > 20 && late_bs == timeouts_seen,
                "timeouts and their late B responses");
          check(late_b_errors > 0, "a late B with an error response reports nothing");
          check(tmo_held_cycles > 20, "lines held by a timed-out write");
        end

        default: begin
          tp_on = 1'b0;
          $display("vse64 LMUL-8 base offset %0d: %0d lines in %0d cycles, %0.3f lines/cycle",
                   overlap_base, tp_lines, tp_last - tp_first + 1,
                   real'(tp_lines) / real'(tp_last - tp_first + 1));
          check(real'(tp_lines) / real'(tp_last - tp_first + 1) >= 0.9,
                "vse64 stream reaches 0.9 lines/cycle");
        end
      endcase
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ojv_st failed");
    $finish;
  end

  // Watchdog
  initial begin
    #10000000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_ojv_st timed out");
  end

endmodule
