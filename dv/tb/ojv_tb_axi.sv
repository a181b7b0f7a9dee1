// AXI4 memory: single-beat 512-bit reads and writes over the model memory
// Model arithmetic mixes int with narrow port fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module ojv_tb_axi (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         arvalid,
    output logic         arready,
    input  logic [  5:0] arid,
    input  logic [ 47:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    output logic         rvalid,
    input  logic         rready,
    output logic [  5:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    input  logic         awvalid,
    output logic         awready,
    input  logic [  5:0] awid,
    input  logic [ 47:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         wvalid,
    output logic         wready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  5:0] bid,
    output logic [  1:0] bresp
);
  import ojv_ref_pkg::*;

  localparam int NUM_IDS = 64;

  // Settings
  int ar_ready_percent = 100;
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  bit ar_hold_low = 0;
  int rd_min_latency = 60;
  int rd_max_latency = 60;
  int wr_min_latency = 20;
  int wr_max_latency = 20;
  int hold_percent = 0;
  // An error B may still leave its data in memory
  bit err_writes_land = 0;
  int hold_min = 200;
  int hold_max = 600;
  bit trace = 0;

  initial trace = $test$plusargs("trace_axi");

  typedef struct {
    bit busy;
    longint unsigned line;
    bit [511:0] data;
    bit [1:0] resp;
    longint unsigned due;
  } rd_t;

  typedef struct {
    bit busy;
    longint unsigned line;
    bit [511:0] data;
    bit [63:0] strb;
    bit [1:0] resp;
    longint unsigned due;
  } wr_t;

  typedef struct {
    int id;
    longint unsigned addr;
  } aw_t;

  typedef struct {
    longint unsigned line;
    longint unsigned at;
  } event_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0] strb;
    longint unsigned at;
  } w_t;

  rd_t reads[NUM_IDS];
  wr_t writes[NUM_IDS];
  aw_t aw_queue[$];
  w_t w_queue[$];
  longint unsigned cycle = 0;

  // Counters (perf and progress)
  longint unsigned first_ar = 0, last_r = 0, first_aw = 0, last_b = 0;
  int ar_count = 0, r_count = 0, aw_count = 0, w_count = 0, b_count = 0;
  int reads_outstanding = 0, writes_outstanding = 0;

  // AR and B handshakes by line, kept only while log_events is set
  bit log_events = 0;
  event_t ar_log[$];
  event_t b_log[$];
  event_t r_log[$];
  event_t aw_log[$];

  // AW ID of the latest write to each line
  bit [5:0] aw_id_of_line[longint unsigned];

  // Held request values while waiting for ready
  bit ar_waiting = 0, aw_waiting = 0, w_waiting = 0;
  logic [ 66:0] ar_held;
  logic [ 53:0] aw_held;
  logic [575:0] w_held;

  function automatic void perf_clear();
    first_ar = 0;
    last_r   = 0;
    first_aw = 0;
    last_b   = 0;
    ar_count = 0;
    r_count  = 0;
    aw_count = 0;
    w_count  = 0;
    b_count  = 0;
  endfunction

  function automatic bit idle();
    return reads_outstanding == 0 && writes_outstanding == 0 && aw_queue.size() == 0 &&
        w_queue.size() == 0;
  endfunction

  function automatic longint unsigned latency(int lo, int hi);
    longint unsigned l = longint'(lo);
    if (hi > lo) l += longint'($urandom_range(hi - lo));
    if (hold_percent != 0 && $urandom_range(99) < hold_percent)
      l += longint'(hold_min + int'($urandom_range(hold_max - hold_min)));
    return l;
  endfunction

  function automatic bit chance(int percent);
    if (percent >= 100) return 1;
    return $urandom_range(99) < percent;
  endfunction

  // Writes the memory has taken are completed, so a reset loses only what was never sent
  function automatic void reset_state();
    foreach (writes[i]) begin
      if (writes[i].busy && (writes[i].resp == 0 || err_writes_land)) begin
        bit [511:0] data = axi_rd_line(writes[i].line);
        for (int k = 0; k < 64; k++) if (writes[i].strb[k]) data[k*8+:8] = writes[i].data[k*8+:8];
        axi_mem[writes[i].line] = data;
      end
    end
    foreach (reads[i]) reads[i].busy = 0;
    foreach (writes[i]) writes[i].busy = 0;
    aw_queue.delete();
    w_queue.delete();
    reads_outstanding = 0;
    writes_outstanding = 0;
    ar_waiting = 0;
    aw_waiting = 0;
    w_waiting = 0;
  endfunction

  // Write checks against the bytes committed stores still owe
  function automatic void check_write(aw_t aw, w_t w);
    longint unsigned line = aw.addr >> 6;
    if (w.strb == 0) fail($sformatf("AXI: write to line %h with no strobe", aw.addr));
    for (int i = 0; i < NUM_IDS; i++) begin
      if (writes[i].busy && writes[i].line == line && (writes[i].strb & w.strb) != 0)
        fail($sformatf(
             "AXI: write id %0d to %h shares strobes %h with write id %0d still in flight",
             aw.id,
             aw.addr,
             writes[i].strb & w.strb,
             i
             ));
    end
    for (int k = 0; k < 64; k++) begin
      string err;
      if (!w.strb[k]) continue;
      err = take_write((line << 6) + longint'(k), w.data[k*8+:8], w.at);
      if (err != "") fail({"AXI: ", err});
    end
  endfunction

  always @(posedge clk) begin : step
    cycle++;
    if (!rst_n) begin
      // Ready lines may be high in reset, so the first cycle after it can transfer
      reset_state();
      arready <= !ar_hold_low && chance(ar_ready_percent);
      awready <= chance(aw_ready_percent);
      wready <= chance(w_ready_percent);
      rvalid <= 0;
      bvalid <= 0;
      rid <= 0;
      rdata <= 0;
      rresp <= 0;
      rlast <= 0;
      bid <= 0;
      bresp <= 0;
    end else begin
      automatic int ready_ids[$];
      automatic int pick;

      // Handshakes of this cycle
      if (!rready) fail("AXI: rready low outside reset");
      if (rvalid && rready) begin
        if (log_events) r_log.push_back('{line: reads[rid].line, at: cycle});
        reads[rid].busy = 0;
        reads_outstanding--;
        r_count++;
        last_r = cycle;
      end
      if (bvalid && bready) begin
        automatic wr_t w = writes[bid];
        if (w.resp == 0 || err_writes_land) begin
          automatic bit [511:0] data = axi_rd_line(w.line);
          for (int k = 0; k < 64; k++) if (w.strb[k]) data[k*8+:8] = w.data[k*8+:8];
          axi_mem[w.line] = data;
        end
        if (log_events) b_log.push_back('{line: w.line, at: cycle});
        writes[bid].busy = 0;
        writes_outstanding--;
        b_count++;
        last_b = cycle;
      end

      // AR
      if (ar_waiting && !(arvalid && {arid, araddr, arlen, arsize, arburst} == ar_held))
        fail("AXI: AR request changed or dropped before arready");
      ar_waiting = arvalid && !arready;
      ar_held = {arid, araddr, arlen, arsize, arburst};
      if (arvalid && arready) begin
        automatic longint unsigned line = araddr >> 6;
        if (reads[arid].busy) fail($sformatf("AXI: read id %0d reused before its beat", arid));
        if (arlen != 0 || arsize != 6 || arburst != 1 || araddr[5:0] != 0)
          fail($sformatf(
               "AXI: bad AR len %0d size %0d burst %0d addr %h", arlen, arsize, arburst, araddr));
        reads[arid].busy = 1;
        reads[arid].line = line;
        reads[arid].resp = rd_err.exists(line) ? rd_err[line] : 2'd0;
        reads[arid].data = (reads[arid].resp == 0) ? axi_rd_line(line) : {16{$urandom()}};
        reads[arid].due  = cycle + latency(rd_min_latency, rd_max_latency) - 1;
        if (rd_timeout.exists(line)) reads[arid].due = cycle + longint'(rd_timeout[line]);
        if (rd_hold.exists(line)) reads[arid].due = cycle + longint'(rd_hold[line]);
        if (trace) info($sformatf("AR id %0d addr %h due %0d", arid, araddr, reads[arid].due));
        if (log_events) ar_log.push_back('{line: line, at: cycle});
        reads_outstanding++;
        if (ar_count == 0) first_ar = cycle;
        ar_count++;
      end

      // AW and W
      if (aw_waiting && !(awvalid && {awid, awaddr} == aw_held))
        fail("AXI: AW request changed or dropped before awready");
      if (w_waiting && !(wvalid && {wdata, wstrb} == w_held))
        fail("AXI: W beat changed or dropped before wready");
      aw_waiting = awvalid && !awready;
      w_waiting = wvalid && !wready;
      aw_held = {awid, awaddr};
      w_held = {wdata, wstrb};
      if (awvalid && awready) begin
        automatic aw_t aw;
        if (awlen != 0 || awsize != 6 || awburst != 1 || awaddr[5:0] != 0)
          fail($sformatf(
               "AXI: bad AW len %0d size %0d burst %0d addr %h", awlen, awsize, awburst, awaddr));
        aw.id   = awid;
        aw.addr = awaddr;
        aw_queue.push_back(aw);
        if (log_events) aw_log.push_back('{line: awaddr >> 6, at: cycle});
        aw_id_of_line[awaddr>>6] = awid;
        if (trace) info($sformatf("AW id %0d addr %h", awid, awaddr));
        if (aw_count == 0) first_aw = cycle;
        aw_count++;
      end
      if (wvalid && wready) begin
        automatic w_t w;
        if (!wlast) fail("AXI: W beat without wlast");
        w.data = wdata;
        w.strb = wstrb;
        w.at   = $time;
        w_queue.push_back(w);
        w_count++;
      end
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        automatic aw_t aw = aw_queue.pop_front();
        automatic w_t w = w_queue.pop_front();
        automatic longint unsigned line = aw.addr >> 6;
        if (writes[aw.id].busy) fail($sformatf("AXI: write id %0d reused before its B", aw.id));
        check_write(aw, w);
        writes[aw.id].busy = 1;
        writes[aw.id].line = line;
        writes[aw.id].data = w.data;
        writes[aw.id].strb = w.strb;
        writes[aw.id].resp = wr_err.exists(line) ? wr_err[line] : 2'd0;
        writes[aw.id].due  = cycle + latency(wr_min_latency, wr_max_latency) - 1;
        if (wr_hold.exists(line)) writes[aw.id].due = cycle + longint'(wr_hold[line]);
        writes_outstanding++;
      end

      // R: any due read, in random order across IDs
      if (!(rvalid && !rready)) begin
        for (int i = 0; i < NUM_IDS; i++)
        if (reads[i].busy && reads[i].due <= cycle) ready_ids.push_back(i);
        if (ready_ids.size() != 0) begin
          pick = ready_ids[$urandom_range(ready_ids.size()-1)];
          rvalid <= 1;
          rid <= 6'(pick);
          rdata <= reads[pick].data;
          rresp <= reads[pick].resp;
          rlast <= 1;
          reads[pick].due = 64'hFFFF_FFFF_FFFF_FFFF;
        end else begin
          rvalid <= 0;
          rid <= 6'($urandom());
          rdata <= {16{$urandom()}};
          rresp <= 2'($urandom());
          rlast <= 1'($urandom());
        end
      end

      // B: any due write
      ready_ids.delete();
      if (!(bvalid && !bready)) begin
        for (int i = 0; i < NUM_IDS; i++)
        if (writes[i].busy && writes[i].due <= cycle) ready_ids.push_back(i);
        if (ready_ids.size() != 0) begin
          pick = ready_ids[$urandom_range(ready_ids.size()-1)];
          bvalid <= 1;
          bid <= 6'(pick);
          bresp <= writes[pick].resp;
          writes[pick].due = 64'hFFFF_FFFF_FFFF_FFFF;
        end else begin
          bvalid <= 0;
          bid <= 6'($urandom());
          bresp <= 2'($urandom());
        end
      end

      // Ready lines for the next cycle
      arready <= !ar_hold_low && chance(ar_ready_percent);
      awready <= chance(aw_ready_percent);
      wready  <= chance(w_ready_percent);
    end
  end

endmodule
