// Unit testbench for ojv_rtrk: read-ID lifecycle under random traffic and kills
// Run: verilator --binary --timing --assert -j 0 +incdir+rtl --top-module tb_ojv_rtrk -Mdir build/rtrk/tb dv/unit/rtrk/tb_ojv_rtrk.sv dv/chk/ojv_rtrk_chk.sv rtl/ojv_rtrk.v rtl/ojv_fifo.v rtl/ojv_ram_1r1w.v && build/rtrk/tb/Vtb_ojv_rtrk
`include "ojv_defs.vh"

module tb_ojv_rtrk;

  parameter VLEN = 512;
  parameter NUM_RIDS = 64;
  parameter PA_W = 48;
  parameter AXI_ID_W = 6;
  parameter SEED = 1;

  localparam VLENB = VLEN / 8;
  localparam OFF_W = $clog2(VLENB);
  localparam LINE_W = PA_W - OFF_W;
  localparam RID_W = $clog2(NUM_RIDS);
  localparam TAG_W = `OJV_TAG_W;
  localparam NTAGS = `OJV_NUM_TAGS;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;

  logic                   kill_valid;
  logic [      NTAGS-1:0] kill_mask;
  logic                   ld_valid;
  wire                    ld_ready;
  logic [      TAG_W-1:0] ld_tag;
  logic [     LINE_W-1:0] ld_line;
  logic [      VLENB-1:0] ld_bmask;
  logic [`OJV_ELEM_W-1:0] ld_elem;
  logic [`OJV_PREG_W-1:0] ld_reg;
  logic [      OFF_W-1:0] ld_rot;

  wire                    m_axi_arvalid;
  logic                   m_axi_arready;
  wire  [   AXI_ID_W-1:0] m_axi_arid;
  wire  [       PA_W-1:0] m_axi_araddr;
  wire  [            7:0] m_axi_arlen;
  wire  [            2:0] m_axi_arsize;
  wire  [            1:0] m_axi_arburst;
  logic                   m_axi_rvalid;
  wire                    m_axi_rready;
  logic [   AXI_ID_W-1:0] m_axi_rid;
  logic [       VLEN-1:0] m_axi_rdata;
  logic [            1:0] m_axi_rresp;
  logic                   m_axi_rlast;

  wire                    rb_valid;
  logic                   rb_ready;
  wire  [      RID_W-1:0] rb_id;
  wire  [            1:0] rb_resp;
  wire                    rb_rd_en;
  wire  [      RID_W-1:0] rb_rd_id;
  wire  [       VLEN-1:0] rb_rd_data;
  wire  [      TAG_W-1:0] rb_rd_tag;
  wire  [      VLENB-1:0] rb_rd_bmask;
  wire  [`OJV_ELEM_W-1:0] rb_rd_elem;
  wire  [`OJV_PREG_W-1:0] rb_rd_reg;
  wire  [      OFF_W-1:0] rb_rd_rot;
  wire  [   NUM_RIDS-1:0] rid_discard;
  logic                   rid_free_valid;
  logic [      RID_W-1:0] rid_free_id;
  wire                    idle;

  always #1 clk = ~clk;

  ojv_rtrk #(
      .VLEN    (VLEN),
      .NUM_RIDS(NUM_RIDS),
      .PA_W    (PA_W),
      .AXI_ID_W(AXI_ID_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .kill_valid    (kill_valid),
      .kill_mask     (kill_mask),
      .ld_valid      (ld_valid),
      .ld_ready      (ld_ready),
      .ld_tag        (ld_tag),
      .ld_line       (ld_line),
      .ld_bmask      (ld_bmask),
      .ld_elem       (ld_elem),
      .ld_reg        (ld_reg),
      .ld_rot        (ld_rot),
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
      .rb_valid      (rb_valid),
      .rb_ready      (rb_ready),
      .rb_id         (rb_id),
      .rb_resp       (rb_resp),
      .rb_rd_en      (rb_rd_en),
      .rb_rd_id      (rb_rd_id),
      .rb_rd_data    (rb_rd_data),
      .rb_rd_tag     (rb_rd_tag),
      .rb_rd_bmask   (rb_rd_bmask),
      .rb_rd_elem    (rb_rd_elem),
      .rb_rd_reg     (rb_rd_reg),
      .rb_rd_rot     (rb_rd_rot),
      .rid_discard   (rid_discard),
      .rid_free_valid(rid_free_valid),
      .rid_free_id   (rid_free_id),
      .rd_wdog_limit (16'h1000),
      .idle          (idle)
  );

  // Score
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 20) $display("FAIL @%0t: %s", $time, what);
    end
  endtask

  // Knobs
  int                 p_ld = 90;
  int                 p_arready = 70;
  int                 p_rbready = 80;
  int                 p_kill = 2;
  int                 lat_min = 1;
  int                 lat_max = 40;
  int                 free_max = 6;
  int                 items_left = 0;
  bit                 hold_ar = 0;
  bit                 hold_r = 0;
  bit                 release_one = 0;
  bit                 kill_req = 0;
  logic   [NTAGS-1:0] kill_req_mask = '0;
  logic   [TAG_W-1:0] tag_base = 0;
  int                 tag_span = 8;
  longint             cycle = 0;

  // Model
  typedef struct {
    logic [TAG_W-1:0]       tag;
    logic [LINE_W-1:0]      line;
    logic [VLENB-1:0]       bmask;
    logic [`OJV_ELEM_W-1:0] elem;
    logic [`OJV_PREG_W-1:0] rg;
    logic [OFF_W-1:0]       rot;
    bit                     killed;
  } item_t;

  item_t              sent_q             [       $];
  item_t              dir_q              [       $];
  item_t              m_item             [NUM_RIDS];
  bit                 m_alloc            [NUM_RIDS];
  bit                 m_disc             [NUM_RIDS];
  bit                 m_beat             [NUM_RIDS];
  bit                 m_popped           [NUM_RIDS];
  logic  [  VLEN-1:0] m_data             [NUM_RIDS];
  logic  [LINE_W-1:0] next_line = 1;
  int                 ar_count = 0;
  int                 beat_count = 0;
  int                 free_count_tb = 0;
  int                 discard_seen = 0;
  int                 dir_count = 0;
  int                 kill_beat_hits = 0;

  // Slave
  typedef struct {
    int     id;
    longint due;
  } pend_t;
  pend_t             ar_pend        [$];

  // Consumer
  bit                rd_pending = 0;
  logic  [RID_W-1:0] rd_id_q;
  typedef struct {
    int     id;
    longint due;
  } free_t;
  free_t              free_q          [$];

  // Watched IDs for the directed cases
  logic  [LINE_W-1:0] watch_line = '0;
  int                 watch_id = -1;
  int                 watch_disc = -1;

  function automatic logic [VLEN-1:0] rand_data();
    logic [VLEN-1:0] d;
    for (int k = 0; k < VLEN / 32; k++) d[32*k+:32] = $urandom;
    return d;
  endfunction

  function automatic item_t new_item();
    item_t it;
    it.tag   = tag_base + TAG_W'($urandom_range(0, tag_span - 1));
    it.line  = next_line;
    it.bmask = {$urandom, $urandom};
    if (it.bmask == '0) it.bmask = 1;
    it.elem   = `OJV_ELEM_W'($urandom);
    it.rg     = `OJV_PREG_W'($urandom);
    it.rot    = OFF_W'($urandom);
    it.killed = 0;
    return it;
  endfunction

  task automatic drive_item(input item_t it);
    ld_valid <= 1'b1;
    ld_tag   <= it.tag;
    ld_line  <= it.line;
    ld_bmask <= it.bmask;
    ld_elem  <= it.elem;
    ld_reg   <= it.rg;
    ld_rot   <= it.rot;
  endtask

  assign rb_rd_en = rb_valid && rb_ready;
  assign rb_rd_id = rb_id;

  // Stimulus and model, all on the rising edge from pre-edge values
  always @(posedge clk) begin
    item_t it;
    int    idx;
    cycle <= cycle + 1;
    if (rst_n) begin
      // Frees: compare the discard bit with the model before this cycle's kill
      if (rid_free_valid) begin
        check(m_alloc[rid_free_id] && m_beat[rid_free_id] && m_popped[rid_free_id], $sformatf(
              "free of ID %0d that was not read", rid_free_id));
        check(rid_discard[rid_free_id] == m_disc[rid_free_id], $sformatf(
              "discard of ID %0d is %0b, model %0b",
              rid_free_id,
              rid_discard[rid_free_id],
              m_disc[rid_free_id]
              ));
        if (rid_discard[rid_free_id]) discard_seen++;
        if (int'(rid_free_id) == watch_id) watch_disc = int'(rid_discard[rid_free_id]);
        m_alloc[rid_free_id] = 0;
        free_count_tb++;
      end

      // Consumer read data
      if (rd_pending) begin
        check(rb_rd_data == m_data[rd_id_q], $sformatf("slot data of ID %0d", rd_id_q));
        check(
            {rb_rd_tag, rb_rd_bmask, rb_rd_elem, rb_rd_reg, rb_rd_rot} ==
              {m_item[rd_id_q].tag, m_item[rd_id_q].bmask, m_item[rd_id_q].elem,
               m_item[rd_id_q].rg, m_item[rd_id_q].rot},
            $sformatf("descriptor of ID %0d", rd_id_q));
      end

      // Accepted load line
      if (ld_valid && ld_ready) begin
        it = '{
            tag: ld_tag,
            line: ld_line,
            bmask: ld_bmask,
            elem: ld_elem,
            rg: ld_reg,
            rot: ld_rot,
            killed: 0
        };
        sent_q.push_back(it);
      end

      // Kill marks queued items and allocated IDs
      if (kill_valid) begin
        foreach (sent_q[k]) if (kill_mask[sent_q[k].tag]) sent_q[k].killed = 1;
        for (int k = 0; k < NUM_RIDS; k++)
        if (m_alloc[k] && kill_mask[m_item[k].tag]) m_disc[k] = 1;
      end

      // AR: the item is found by its line; skipped items must be killed ones
      if (m_axi_arvalid && m_axi_arready) begin
        ar_count++;
        idx = -1;
        foreach (sent_q[k]) if (idx < 0 && sent_q[k].line == m_axi_araddr[PA_W-1:OFF_W]) idx = k;
        check(idx >= 0, $sformatf("AR for unknown line %0h", m_axi_araddr));
        if (idx >= 0) begin
          for (int k = 0; k < idx; k++)
          check(sent_q[k].killed, $sformatf("live line %0h skipped", sent_q[k].line));
          it = sent_q[idx];
          for (int k = 0; k <= idx; k++) void'(sent_q.pop_front());
          check(!m_alloc[m_axi_arid], $sformatf("ID %0d allocated twice", m_axi_arid));
          m_alloc[m_axi_arid]  = 1;
          m_disc[m_axi_arid]   = it.killed;
          m_beat[m_axi_arid]   = 0;
          m_popped[m_axi_arid] = 0;
          m_item[m_axi_arid]   = it;
          if (it.line == watch_line) watch_id = int'(m_axi_arid);
        end
      end

      if (kill_valid && m_axi_rvalid && watch_id >= 0 && int'(m_axi_rid) == watch_id &&
          kill_mask[m_item[watch_id].tag])
        kill_beat_hits++;

      // R beat
      if (m_axi_rvalid && m_axi_rready) begin
        beat_count++;
        check(m_alloc[m_axi_rid] && !m_beat[m_axi_rid], $sformatf("beat for ID %0d", m_axi_rid));
        m_beat[m_axi_rid] = 1;
        m_data[m_axi_rid] = m_axi_rdata;
      end

      // Queue pop
      if (rb_valid && rb_ready) begin
        check(m_beat[rb_id] && !m_popped[rb_id], $sformatf("queue gave ID %0d", rb_id));
        m_popped[rb_id] = 1;
      end
    end

    // Consumer: pop, read next cycle, free after a random delay
    rd_pending <= rst_n && rb_valid && rb_ready;
    rd_id_q    <= rb_id;
    if (rst_n && rb_valid && rb_ready)
      free_q.push_back('{id: int'(rb_id), due: cycle + longint'($urandom_range(1, free_max))});
    rid_free_valid <= 1'b0;
    if (free_q.size() != 0 && free_q[0].due <= cycle) begin
      rid_free_valid <= 1'b1;
      rid_free_id    <= free_q[0].id[RID_W-1:0];
      void'(free_q.pop_front());
    end
    rb_ready <= ($urandom_range(0, 99) < p_rbready);

    // Load line driver
    if (ld_valid && ld_ready) begin
      ld_valid <= 1'b0;
    end else if (ld_valid && kill_valid && kill_mask[ld_tag] && $urandom_range(0, 1) == 0) begin
      ld_valid <= 1'b0;
    end
    if ((!ld_valid || ld_ready) && rst_n) begin
      if (dir_q.size() != 0) begin
        drive_item(dir_q.pop_front());
      end else if (items_left > 0 && $urandom_range(0, 99) < p_ld) begin
        drive_item(new_item());
        next_line  <= next_line + 1'b1;
        items_left <= items_left - 1;
      end
    end

    // Kill source
    kill_valid <= 1'b0;
    kill_mask  <= '0;
    if (kill_req) begin
      kill_valid <= 1'b1;
      kill_mask  <= kill_req_mask;
      kill_req   <= 0;
    end else if (rst_n && $urandom_range(0, 999) < p_kill * 10) begin
      kill_valid <= 1'b1;
      kill_mask  <= NTAGS'(1) << (tag_base + TAG_W'($urandom_range(0, tag_span - 1)));
    end

    // AXI slave: AR acceptance
    m_axi_arready <= !hold_ar && ($urandom_range(0, 99) < p_arready);
    if (m_axi_arvalid && m_axi_arready) begin
      ar_pend.push_back('{id: int'(m_axi_arid),
                        due: cycle + longint'($urandom_range(lat_min, lat_max))});
    end

    // AXI slave: one beat per cycle, any ready entry, out of order
    m_axi_rvalid <= 1'b0;
    if (ar_pend.size() != 0 && (!hold_r || release_one)) begin
      idx = -1;
      if (release_one) begin
        idx = 0;
        release_one <= 0;
      end else begin
        int start;
        start = $urandom_range(0, ar_pend.size() - 1);
        for (int k = 0; k < ar_pend.size(); k++) begin
          int j;
          j = (start + k) % ar_pend.size();
          if (idx < 0 && ar_pend[j].due <= cycle) idx = j;
        end
      end
      if (idx >= 0) begin
        m_axi_rvalid <= 1'b1;
        m_axi_rid    <= ar_pend[idx].id[AXI_ID_W-1:0];
        m_axi_rdata  <= rand_data();
        m_axi_rresp  <= ($urandom_range(0, 9) == 0) ? 2'b10 : 2'b00;
        m_axi_rlast  <= 1'b1;
        ar_pend.delete(idx);
      end
    end
  end

  // Cycle watchdog
  localparam int STALL_LIMIT = 5000;
  longint last_move = 0;

  always @(posedge clk) begin
    if (!rst_n || (ld_valid && ld_ready) || (m_axi_arvalid && m_axi_arready) || m_axi_rvalid ||
        (rb_valid && rb_ready) || rid_free_valid) begin
      last_move <= cycle;
    end else if (cycle - last_move > STALL_LIMIT) begin
      $display("FAIL @%0t: no load line, AR, beat or free for %0d cycles", $time, STALL_LIMIT);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_ojv_rtrk stalled");
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    int guard;
    items_left = 0;
    guard = 0;
    while ((!idle || ar_pend.size() != 0 || free_q.size() != 0 || ld_valid || dir_q.size() != 0) &&
           guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 20000, "drain timed out");
  endtask

  task automatic final_checks(input string name);
    int live;
    int allocated;
    live = 0;
    foreach (sent_q[k]) if (!sent_q[k].killed) live++;
    check(live == 0, $sformatf("%s: %0d live lines never sent on AR", name, live));
    allocated = 0;
    for (int k = 0; k < NUM_RIDS; k++) allocated += m_alloc[k];
    check(allocated == 0, $sformatf("%s: %0d IDs leaked in the model", name, allocated));
    check(idle, $sformatf("%s: not idle after drain", name));
    check(ar_count == beat_count, $sformatf("%s: %0d ARs, %0d beats", name, ar_count, beat_count));
    sent_q.delete();
  endtask

  function automatic item_t directed_item(input logic [TAG_W-1:0] tag, input int n);
    item_t it;
    it.tag    = tag;
    it.line   = LINE_W'(32'h00F0_0000 + dir_count);
    it.bmask  = '1;
    it.elem   = 10'(n);
    it.rg     = 7'(8 + n);
    it.rot    = OFF_W'(n);
    it.killed = 0;
    dir_count++;
    return it;
  endfunction

  // Directed: kill in the cycle of the killed op's last beat
  task automatic kill_with_last_beat();
    item_t it;
    logic [TAG_W-1:0] tag;
    tag        = 6'd40;
    hold_r     = 1;
    p_kill     = 0;
    p_rbready  = 100;
    watch_id   = -1;
    watch_disc = -1;
    for (int n = 0; n < 3; n++) begin
      it = directed_item(tag, n);
      if (n == 2) watch_line = it.line;
      dir_q.push_back(it);
    end
    while (ar_pend.size() != 3) @(posedge clk);
    // Two beats out, then the last one together with the kill
    @(negedge clk);
    release_one = 1;
    wait_cycles(4);
    @(negedge clk);
    release_one = 1;
    wait_cycles(4);
    @(negedge clk);
    release_one   = 1;
    kill_req      = 1;
    kill_req_mask = NTAGS'(1) << tag;
    wait_cycles(3);
    hold_r = 0;
    drain();
    check(kill_beat_hits == 1, "kill and last beat met in one cycle");
    check(watch_id >= 0 && watch_disc == 1, "last beat in the kill cycle is discarded");
  endtask

  // Directed: kill while the AR waits for ARREADY
  task automatic kill_waiting_ar();
    item_t it;
    logic [TAG_W-1:0] tag;
    tag        = 6'd50;
    watch_id   = -1;
    watch_disc = -1;
    hold_ar    = 1;
    it         = directed_item(tag, 3);
    watch_line = it.line;
    dir_q.push_back(it);
    while (!m_axi_arvalid) @(posedge clk);
    wait_cycles(2);
    @(negedge clk);
    kill_req      = 1;
    kill_req_mask = NTAGS'(1) << tag;
    wait_cycles(5);
    check(m_axi_arvalid, "AR of a killed tag still offered");
    hold_ar = 0;
    drain();
    check(watch_id >= 0 && watch_disc == 1, "AR killed while waiting reads back discarded");
  endtask

  // Back-to-back lines with a 60-cycle memory and no backpressure
  task automatic throughput();
    longint start;
    int     ars;
    p_ld       = 100;
    p_arready  = 100;
    p_rbready  = 100;
    p_kill     = 0;
    lat_min    = 60;
    lat_max    = 60;
    free_max   = 1;
    items_left = 3000;
    wait_cycles(200);
    start = cycle;
    ars   = ar_count;
    wait_cycles(2000);
    $display("throughput: %0.3f AR per cycle", real'(ar_count - ars) / real'(cycle - start));
    // Only the full ID count covers the latency
    if (NUM_RIDS >= 64)
      check(real'(ar_count - ars) / real'(cycle - start) >= 0.9, "AR rate at 60-cycle latency");
    drain();
  endtask

  initial begin
    void'($urandom(SEED));
    kill_valid     = 0;
    kill_mask      = '0;
    ld_valid       = 0;
    m_axi_arready  = 0;
    m_axi_rvalid   = 0;
    m_axi_rlast    = 0;
    rb_ready       = 0;
    rid_free_valid = 0;
    for (int k = 0; k < NUM_RIDS; k++) m_alloc[k] = 0;
    wait_cycles(4);
    @(posedge clk);
    rst_n <= 1'b1;

    // Random traffic with kills over a small tag pool
    items_left = 4000;
    while (items_left > 0) @(posedge clk);
    drain();
    final_checks("random");

    // Heavy kills, short latencies, slow consumer
    p_kill     = 10;
    lat_max    = 8;
    p_rbready  = 40;
    free_max   = 20;
    tag_span   = 3;
    items_left = 3000;
    while (items_left > 0) @(posedge clk);
    drain();
    final_checks("kill storm");

    kill_with_last_beat();
    final_checks("kill with last beat");
    kill_waiting_ar();
    final_checks("kill waiting AR");

    throughput();
    final_checks("throughput");

    $display("discarded IDs seen: %0d", discard_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ojv_rtrk failed");
    $finish;
  end

endmodule
