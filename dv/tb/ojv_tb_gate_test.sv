// Directed top-level test of the RTL or the synthesized netlist, for Icarus
`timescale 1ns / 1ps
`include "ojv_defs.vh"

module ojv_tb_gate_test;

  parameter int RESET_CYCLES = 8;
  parameter int WATCHDOG_CYCLES = 3000;
  parameter int PROGRESS_CYCLES = 100;
  localparam int VLEN = 512;
  localparam int PA_W = 48;
  localparam int AXI_ID_W = 6;
  localparam int NUM_CONTROLS = 16;
  localparam int NUM_PREGS = 128;
  localparam int NUM_RIDS = 64;
  localparam int NUM_WIDS = 32;
  localparam int TLB_CREDITS = 4;
  localparam int MAX_OPS = 32;
  localparam int QUEUE_SLOTS = 64;
  localparam int APB_WAIT = 16;

  // Two mapped pages at a fixed offset; the page above them faults
  localparam logic [63:0] VA_BASE = 64'h0000_0000_4000_0000;
  localparam logic [47:0] PA_BASE = 48'h0000_0123_0000;
  localparam int REGION_BYTES = 8192;
  localparam int REGION_LINES = REGION_BYTES / 64;
  localparam logic [35:0] PPN_BASE = PA_BASE[47:12];
  localparam logic [51:0] VPN_BASE = VA_BASE[63:12];

  localparam int MASK_REG = 2;
  localparam logic [63:0] MASK_PATTERN = 64'hC3A5_96F0_3C5A_69E1;
  localparam logic [31:0] ID_VALUE = 32'h4F4A5610;

  // Byte whose first R beat +corrupt flips
  localparam logic [47:0] CORRUPT_PA = PA_BASE + 48'd5;

  `include "ojv_tb_gate_dut.svh"

  // Program, in dispatch order; the tag of an op is its index
  integer num_ops;
  reg op_store[MAX_OPS];
  reg [1:0] op_mop[MAX_OPS];
  reg [4:0] op_umop[MAX_OPS];
  reg [2:0] op_width[MAX_OPS];
  reg op_vm[MAX_OPS];
  reg [7:0] op_vtype[MAX_OPS];
  integer op_vl[MAX_OPS];
  reg [63:0] op_base[MAX_OPS];
  reg [63:0] op_stride[MAX_OPS];
  integer op_vd[MAX_OPS];
  integer op_regs[MAX_OPS];
  integer op_new_vl[MAX_OPS];

  // Core state per tag
  reg accepted[MAX_OPS];
  reg completed[MAX_OPS];
  integer completed_at[MAX_OPS];
  integer next_dispatch;
  integer next_commit;
  integer completions;

  // VRF, with the image the test expects. A byte with its care bit clear may
  // hold any value, and an active byte must be in place when its load completes.
  reg [VLEN-1:0] vrf[NUM_PREGS];
  reg [VLEN-1:0] expected_vrf[NUM_PREGS];
  reg [VLEN/8-1:0] care[NUM_PREGS];
  reg [VLEN/8-1:0] active[NUM_PREGS];
  integer dest_owner[NUM_PREGS];
  reg [1:0] pipe_a_valid;
  reg [1:0] pipe_b_valid;
  reg [`OJV_PREG_W-1:0] pipe_a_reg[2];
  reg [`OJV_PREG_W-1:0] pipe_b_reg[2];

  // Memory behind AXI, with the image the test expects
  reg [VLEN-1:0] memory[REGION_LINES];
  reg [VLEN-1:0] expected_memory[REGION_LINES];

  // TLB requests in order of arrival
  reg [51:0] tlb_vpn_queue[8];
  integer tlb_due_queue[8];
  integer tlb_head;
  integer tlb_count;
  integer tlb_last_due;

  // Reads by ID
  reg rd_busy[NUM_RIDS];
  reg [VLEN-1:0] rd_data[NUM_RIDS];
  integer rd_due[NUM_RIDS];
  reg r_holding;
  reg ar_waiting;
  reg [AXI_ID_W+PA_W-1:0] ar_held;
  reg corrupt;
  reg corrupt_done;

  // Writes: AW and W queues, then by write-tracker entry until B
  reg [AXI_ID_W-1:0] aw_id_queue[QUEUE_SLOTS];
  reg [PA_W-1:0] aw_addr_queue[QUEUE_SLOTS];
  integer aw_head;
  integer aw_count;
  reg [VLEN-1:0] w_data_queue[QUEUE_SLOTS];
  reg [VLEN/8-1:0] w_strb_queue[QUEUE_SLOTS];
  integer w_head;
  integer w_count;
  reg wr_busy[NUM_WIDS];
  integer wr_line[NUM_WIDS];
  reg [VLEN-1:0] wr_data[NUM_WIDS];
  reg [VLEN/8-1:0] wr_strb[NUM_WIDS];
  integer wr_due[NUM_WIDS];
  reg b_holding;
  reg aw_waiting;
  reg w_waiting;
  reg [AXI_ID_W+PA_W-1:0] aw_held;
  reg [VLEN+VLEN/8-1:0] w_held;

  // APB accesses: the first three right after reset, the last after the fence
  localparam int NUM_APB = 4;
  reg apb_write[NUM_APB];
  reg [11:0] apb_addr[NUM_APB];
  reg [31:0] apb_data[NUM_APB];
  integer apb_index;
  integer apb_phase;
  integer apb_waited;

  integer seed;
  integer cycle;
  integer reset_left;
  integer ar_total;
  integer aw_total;
  integer fence_state;
  integer fence_done_at;
  reg failed;

  function automatic integer elem_bytes(input [2:0] width);
    case (width)
      3'd0: elem_bytes = 1;
      3'd5: elem_bytes = 2;
      3'd6: elem_bytes = 4;
      default: elem_bytes = 8;
    endcase
  endfunction

  function automatic [2:0] width_of(input integer bytes);
    case (bytes)
      1: width_of = 3'd0;
      2: width_of = 3'd5;
      4: width_of = 3'd6;
      default: width_of = 3'd7;
    endcase
  endfunction

  function automatic [2:0] sew_of(input integer bytes);
    case (bytes)
      1: sew_of = 3'd0;
      2: sew_of = 3'd1;
      4: sew_of = 3'd2;
      default: sew_of = 3'd3;
    endcase
  endfunction

  function automatic string op_text(input integer t);
    string name;
    name = op_store[t] ? "vs" : "vl";
    if (op_mop[t] == `OJV_MOP_STRIDE) name = {name, "s"};
    name = {name, $sformatf("e%0d", 8 * elem_bytes(op_width[t]))};
    if (op_umop[t] == `OJV_UMOP_RAW_FOF) name = {name, "ff"};
    op_text = $sformatf("tag %0d %s.v vl %0d base %h", t, name, op_vl[t], op_base[t]);
  endfunction

  task automatic fail(input string message);
    if (!failed) $display("FAIL gate_test: %s", message);
    failed = 1'b1;
    $finish;
  endtask

  function automatic integer random_below(input integer limit);
    random_below = {$random(seed)} % limit;
  endfunction

  function automatic [VLEN-1:0] random_line();
    integer k;
    for (k = 0; k < VLEN / 32; k = k + 1) random_line[k*32+:32] = $random(seed);
  endfunction

  // Program entry: EEW in bytes, LMUL as the vlmul code, SEW = EEW
  task automatic add_op(input store, input [1:0] mop, input [4:0] umop, input integer eew,
                        input integer vlmul, input vm, input integer vl, input integer offset,
                        input integer stride, input integer vd);
    integer t;
    t = num_ops;
    op_store[t] = store;
    op_mop[t] = mop;
    op_umop[t] = umop;
    op_width[t] = width_of(eew);
    op_vm[t] = vm;
    op_vtype[t] = {1'b0, 1'b0, sew_of(eew), 3'(vlmul)};
    op_vl[t] = vl;
    op_base[t] = VA_BASE + 64'(offset);
    op_stride[t] = stride;
    op_vd[t] = vd;
    op_regs[t] = 1 << vlmul;
    num_ops = num_ops + 1;
  endtask

  // Expected memory and registers, op by op in program order. A younger
  // store never affects an older load, and a load sees every older store.
  task automatic model_op(input integer t);
    integer eew;
    integer i;
    integer b;
    integer fault;
    integer dest;
    integer at;
    integer offset;
    integer line;
    reg is_active;
    reg [63:0] va;
    eew   = elem_bytes(op_width[t]);
    fault = op_vl[t];
    for (i = 0; i < op_vl[t]; i = i + 1) begin
      is_active = op_vm[t] || vrf[MASK_REG][i];
      va = op_base[t] + (op_mop[t] == `OJV_MOP_STRIDE ? op_stride[t] * i : 64'(eew * i));
      dest = op_vd[t] + (i * eew) / 64;
      for (b = 0; b < eew; b = b + 1) begin
        offset = va + b - VA_BASE;
        if (is_active && (offset < 0 || offset >= REGION_BYTES) && fault == op_vl[t]) fault = i;
      end
      for (b = 0; b < eew; b = b + 1) begin
        offset = va + b - VA_BASE;
        line = offset / 64;
        at = (i * eew) % 64 + b;
        if (op_store[t] && is_active) expected_memory[line][(offset%64)*8+:8] = vrf[dest][at*8+:8];
        else if (!op_store[t] && i >= fault) care[dest][at] = 1'b0;
        else if (!op_store[t] && is_active) begin
          expected_vrf[dest][at*8+:8] = expected_memory[line][(offset%64)*8+:8];
          active[dest][at] = 1'b1;
        end
      end
    end

    // Only a fault-only-first load may meet a fault, and only past element 0
    op_new_vl[t] = -1;
    if (fault != op_vl[t]) begin
      if (op_umop[t] != `OJV_UMOP_RAW_FOF || fault == 0 || op_store[t]) begin
        $display("FAIL gate_test: program error, %s faults at element %0d", op_text(t), fault);
        $finish;
      end
      op_new_vl[t] = fault;
    end
    if (!op_store[t]) for (i = 0; i < op_regs[t]; i = i + 1) dest_owner[op_vd[t]+i] = t;
  endtask

  task automatic build_program();
    num_ops = 0;

    // An older load of line 0, then a store over it and a load of the same bytes
    add_op(0, `OJV_MOP_UNIT, 0, 8, 0, 1, 8, 'h000, 0, 17);
    add_op(1, `OJV_MOP_UNIT, 0, 1, 0, 1, 64, 'h000, 0, 8);
    add_op(0, `OJV_MOP_UNIT, 0, 1, 0, 1, 64, 'h000, 0, 16);

    // Misaligned stores and loads of overlapping bytes, one store masked
    add_op(1, `OJV_MOP_UNIT, 0, 4, 1, 1, 25, 'h0A4, 0, 10);
    add_op(0, `OJV_MOP_UNIT, 0, 2, 1, 1, 60, 'h090, 0, 18);
    add_op(1, `OJV_MOP_UNIT, 0, 2, 0, 0, 32, 'h0B0, 0, 12);
    add_op(0, `OJV_MOP_UNIT, 0, 8, 0, 1, 7, 'h0A8, 0, 20);

    // Across the page boundary, the load masked
    add_op(1, `OJV_MOP_UNIT, 0, 8, 1, 1, 11, 'hFD8, 0, 14);
    add_op(0, `OJV_MOP_UNIT, 0, 4, 1, 0, 30, 'hFC0, 0, 22);

    // Strided load over the bytes of the stores above
    add_op(0, `OJV_MOP_STRIDE, 0, 4, 0, 1, 12, 'h0A0, 20, 24);

    // Store over line 0 again, and a load across lines 0 and 1
    add_op(1, `OJV_MOP_UNIT, 0, 1, 0, 1, 40, 'h013, 0, 9);
    add_op(0, `OJV_MOP_UNIT, 0, 8, 0, 1, 8, 'h008, 0, 25);

    // Masked strided store, then a long load over it with a partial last line
    add_op(1, `OJV_MOP_STRIDE, 0, 8, 0, 0, 6, 'h300, 72, 13);
    add_op(0, `OJV_MOP_UNIT, 0, 1, 2, 1, 200, 'h2F0, 0, 28);

    // A load away from every store
    add_op(0, `OJV_MOP_UNIT, 0, 4, 0, 1, 16, 'h1800, 0, 27);

    // Fault-only-first load that runs into the unmapped page at element 10
    add_op(0, `OJV_MOP_UNIT, `OJV_UMOP_RAW_FOF, 4, 0, 1, 16, REGION_BYTES - 40, 0, 26);
  endtask

  task automatic init_state();
    integer r;
    integer t;
    for (r = 0; r < NUM_PREGS; r = r + 1) begin
      vrf[r] = random_line();
      dest_owner[r] = -1;
      care[r] = '1;
      active[r] = '0;
    end
    vrf[MASK_REG] = {8{MASK_PATTERN}};
    for (r = 0; r < NUM_PREGS; r = r + 1) expected_vrf[r] = vrf[r];
    for (r = 0; r < REGION_LINES; r = r + 1) begin
      memory[r] = random_line();
      expected_memory[r] = memory[r];
    end
    build_program();
    for (t = 0; t < num_ops; t = t + 1) begin
      model_op(t);
      accepted[t]  = 1'b0;
      completed[t] = 1'b0;
    end

    apb_write[0] = 1'b1;
    apb_addr[0]  = 12'h014;
    apb_data[0]  = 32'h7;
    apb_write[1] = 1'b0;
    apb_addr[1]  = 12'h000;
    apb_data[1]  = ID_VALUE;
    apb_write[2] = 1'b0;
    apb_addr[2]  = 12'h014;
    apb_data[2]  = 32'h7;
    apb_write[3] = 1'b0;
    apb_addr[3]  = 12'h010;
    apb_data[3]  = 32'h0;

    for (r = 0; r < NUM_RIDS; r = r + 1) rd_busy[r] = 1'b0;
    for (r = 0; r < NUM_WIDS; r = r + 1) wr_busy[r] = 1'b0;
    pipe_a_valid = '0;
    pipe_b_valid = '0;
    tlb_head = 0;
    tlb_count = 0;
    tlb_last_due = 0;
    aw_head = 0;
    aw_count = 0;
    w_head = 0;
    w_count = 0;
    r_holding = 1'b0;
    b_holding = 1'b0;
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
    w_waiting = 1'b0;
    corrupt_done = 1'b0;
    next_dispatch = 0;
    next_commit = 0;
    completions = 0;
    apb_index = 0;
    apb_phase = 0;
    ar_total = 0;
    aw_total = 0;
    fence_state = 0;
    cycle = 0;
  endtask

  function automatic string control_name(input integer index);
    case (index)
      15: control_name = "s_disp_ready";
      14: control_name = "s_fence_ready";
      13: control_name = "m_cpl_valid";
      12: control_name = "m_cpl_vl_valid";
      11: control_name = "m_vrfa_valid";
      10: control_name = "m_vrfb_valid";
      9: control_name = "m_vrfw_valid";
      8: control_name = "m_tlb_valid";
      7: control_name = "m_axi_arvalid";
      6: control_name = "m_axi_rready";
      5: control_name = "m_axi_awvalid";
      4: control_name = "m_axi_wvalid";
      3: control_name = "m_axi_bready";
      2: control_name = "s_apb_pready";
      1: control_name = "s_apb_pslverr";
      default: control_name = "irq";
    endcase
  endfunction

  // Unknown control outputs, and unknown fields of valid outputs
  task automatic check_outputs();
    integer index;
    for (index = 0; index < NUM_CONTROLS; index = index + 1)
      if (controls[index] !== 1'b0 && controls[index] !== 1'b1)
        fail($sformatf("cycle %0d: %s is %b", cycle, control_name(index), controls[index]));
    if (irq !== 1'b0) fail($sformatf("cycle %0d: irq is %b, expected 0", cycle, irq));
    if (m_cpl_valid && ^{m_cpl_tag, m_cpl_trap, m_cpl_vstart} === 1'bx)
      fail($sformatf(
           "cycle %0d: completion tag %h trap %b vstart %h",
           cycle,
           m_cpl_tag,
           m_cpl_trap,
           m_cpl_vstart
           ));
    if (m_vrfa_valid && ^m_vrfa_reg === 1'bx)
      fail($sformatf("cycle %0d: m_vrfa_reg is %b", cycle, m_vrfa_reg));
    if (m_vrfb_valid && ^m_vrfb_reg === 1'bx)
      fail($sformatf("cycle %0d: m_vrfb_reg is %b", cycle, m_vrfb_reg));
    if (m_vrfw_valid && ^{m_vrfw_reg, m_vrfw_be} === 1'bx)
      fail($sformatf("cycle %0d: VRF write of %b with byte enables %h", cycle, m_vrfw_reg, m_vrfw_be
           ));
    if (m_tlb_valid && ^{m_tlb_vpn, m_tlb_store} === 1'bx)
      fail($sformatf("cycle %0d: TLB request vpn %h store %b", cycle, m_tlb_vpn, m_tlb_store));
    if (m_axi_arvalid && ^{m_axi_arid, m_axi_araddr} === 1'bx)
      fail($sformatf("cycle %0d: AR id %h address %h", cycle, m_axi_arid, m_axi_araddr));
    if (m_axi_awvalid && ^{m_axi_awid, m_axi_awaddr} === 1'bx)
      fail($sformatf("cycle %0d: AW id %h address %h", cycle, m_axi_awid, m_axi_awaddr));
    if (m_axi_wvalid && ^m_axi_wstrb === 1'bx)
      fail($sformatf("cycle %0d: W strobes %h", cycle, m_axi_wstrb));
  endtask

  // VRF write port
  task automatic vrf_write();
    integer k;
    integer t;
    if (m_vrfw_valid) begin
      t = dest_owner[m_vrfw_reg];
      if (t < 0 || !accepted[t])
        fail($sformatf(
             "cycle %0d: VRF write of p%0d, which no accepted load owns", cycle, m_vrfw_reg));
      for (k = 0; k < VLEN / 8; k = k + 1) begin
        if (m_vrfw_be[k]) vrf[m_vrfw_reg][k*8+:8] = m_vrfw_data[k*8+:8];
      end
    end
  endtask

  // Read data two cycles after the request
  task automatic vrf_read();
    s_vrfa_data = pipe_a_valid[1] ? vrf[pipe_a_reg[1]] : random_line();
    s_vrfb_data = pipe_b_valid[1] ? vrf[pipe_b_reg[1]] : random_line();
    pipe_a_valid[1] = pipe_a_valid[0];
    pipe_a_reg[1] = pipe_a_reg[0];
    pipe_b_valid[1] = pipe_b_valid[0];
    pipe_b_reg[1] = pipe_b_reg[0];
    pipe_a_valid[0] = m_vrfa_valid;
    pipe_a_reg[0] = m_vrfa_reg;
    pipe_b_valid[0] = m_vrfb_valid;
    pipe_b_reg[0] = m_vrfb_reg;
  endtask

  // TLB: in order, 2 to 4 cycles, fixed page offset
  task automatic tlb_step();
    integer slot;
    reg [51:0] vpn;
    integer outstanding;
    s_tlb_valid = 1'b0;
    s_tlb_status = 2'($random(seed));
    s_tlb_ppn = 36'($random(seed));
    outstanding = tlb_count;
    if (tlb_count != 0 && tlb_due_queue[tlb_head] <= cycle) begin
      vpn = tlb_vpn_queue[tlb_head];
      s_tlb_valid = 1'b1;
      if (vpn >= VPN_BASE && vpn < VPN_BASE + REGION_BYTES / 4096) begin
        s_tlb_status = `OJV_TLB_OK;
        s_tlb_ppn = PPN_BASE + 36'(vpn - VPN_BASE);
      end else s_tlb_status = `OJV_TLB_PAGE_FAULT;
      tlb_head  = (tlb_head + 1) % 8;
      tlb_count = tlb_count - 1;
    end

    // A reply frees its credit for the next cycle only
    if (m_tlb_valid) begin
      if (outstanding >= TLB_CREDITS)
        fail($sformatf("cycle %0d: TLB request with %0d outstanding", cycle, outstanding));
      slot = (tlb_head + tlb_count) % 8;
      tlb_vpn_queue[slot] = m_tlb_vpn;
      tlb_due_queue[slot] = cycle + 2 + random_below(3);
      if (tlb_due_queue[slot] <= tlb_last_due) tlb_due_queue[slot] = tlb_last_due + 1;
      tlb_last_due = tlb_due_queue[slot];
      tlb_count = tlb_count + 1;
    end
  endtask

  // AXI reads: AR with random ready, one R beat per AR after 1 to 8 cycles,
  // in any order across IDs
  task automatic axi_read_step();
    integer id;
    integer start;
    integer k;
    integer line;
    if (ar_waiting && !(m_axi_arvalid && {m_axi_arid, m_axi_araddr} === ar_held))
      fail($sformatf("cycle %0d: AR changed or dropped before arready", cycle));
    m_axi_arready = random_below(4) != 0;
    ar_waiting = m_axi_arvalid && !m_axi_arready;
    ar_held = {m_axi_arid, m_axi_araddr};
    if (m_axi_arvalid && m_axi_arready) begin
      line = (m_axi_araddr - PA_BASE) >> 6;
      if (rd_busy[m_axi_arid] !== 1'b0)
        fail($sformatf("cycle %0d: read ID %0d reused before its beat", cycle, m_axi_arid));
      if (m_axi_arlen !== 8'd0 || m_axi_arsize !== 3'd6 || m_axi_arburst !== 2'd1 ||
          m_axi_araddr[5:0] !== 6'd0 || m_axi_araddr < PA_BASE ||
          m_axi_araddr - PA_BASE >= REGION_BYTES)
        fail($sformatf(
             "cycle %0d: AR address %h len %0d size %0d burst %0d",
             cycle,
             m_axi_araddr,
             m_axi_arlen,
             m_axi_arsize,
             m_axi_arburst
             ));
      rd_busy[m_axi_arid] = 1'b1;
      rd_data[m_axi_arid] = memory[line];
      rd_due[m_axi_arid]  = cycle + 1 + random_below(8);
      if (corrupt && !corrupt_done && m_axi_araddr == {CORRUPT_PA[47:6], 6'd0}) begin
        rd_data[m_axi_arid][CORRUPT_PA[5:0]*8+:8] = ~rd_data[m_axi_arid][CORRUPT_PA[5:0]*8+:8];
        corrupt_done = 1'b1;
      end
      ar_total = ar_total + 1;
    end

    if (!r_holding) begin
      m_axi_rvalid = 1'b0;
      m_axi_rid = 6'($random(seed));
      m_axi_rdata = random_line();
      m_axi_rresp = `OJV_AXI_OKAY;
      m_axi_rlast = 1'b1;
      start = random_below(NUM_RIDS);
      for (k = 0; k < NUM_RIDS && !m_axi_rvalid; k = k + 1) begin
        id = (start + k) % NUM_RIDS;
        if (rd_busy[id] && rd_due[id] <= cycle) begin
          m_axi_rvalid = 1'b1;
          m_axi_rid = id;
          m_axi_rdata = rd_data[id];
        end
      end
    end
    r_holding = m_axi_rvalid && !m_axi_rready;
    if (m_axi_rvalid && m_axi_rready) rd_busy[m_axi_rid] = 1'b0;
  endtask

  // AXI writes: AW and W with random ready, paired in order, one B per AW
  // after 1 to 8 cycles. Memory takes the line with its B.
  task automatic axi_write_step();
    integer id;
    integer start;
    integer k;
    integer line;
    integer slot;
    if (aw_waiting && !(m_axi_awvalid && {m_axi_awid, m_axi_awaddr} === aw_held))
      fail($sformatf("cycle %0d: AW changed or dropped before awready", cycle));
    if (w_waiting && !(m_axi_wvalid && {m_axi_wdata, m_axi_wstrb} === w_held))
      fail($sformatf("cycle %0d: W changed or dropped before wready", cycle));
    m_axi_awready = random_below(4) != 0;
    m_axi_wready = random_below(4) != 0;
    aw_waiting = m_axi_awvalid && !m_axi_awready;
    w_waiting = m_axi_wvalid && !m_axi_wready;
    aw_held = {m_axi_awid, m_axi_awaddr};
    w_held = {m_axi_wdata, m_axi_wstrb};
    if (m_axi_awvalid && m_axi_awready) begin
      if (m_axi_awlen !== 8'd0 || m_axi_awsize !== 3'd6 || m_axi_awburst !== 2'd1 ||
          m_axi_awaddr[5:0] !== 6'd0 || m_axi_awaddr < PA_BASE ||
          m_axi_awaddr - PA_BASE >= REGION_BYTES)
        fail($sformatf(
             "cycle %0d: AW address %h len %0d size %0d burst %0d",
             cycle,
             m_axi_awaddr,
             m_axi_awlen,
             m_axi_awsize,
             m_axi_awburst
             ));
      slot = (aw_head + aw_count) % QUEUE_SLOTS;
      aw_id_queue[slot] = m_axi_awid;
      aw_addr_queue[slot] = m_axi_awaddr;
      aw_count = aw_count + 1;
      aw_total = aw_total + 1;
    end
    if (m_axi_wvalid && m_axi_wready) begin
      if (m_axi_wlast !== 1'b1) fail($sformatf("cycle %0d: W beat without wlast", cycle));
      slot = (w_head + w_count) % QUEUE_SLOTS;
      w_data_queue[slot] = m_axi_wdata;
      w_strb_queue[slot] = m_axi_wstrb;
      w_count = w_count + 1;
    end
    if (aw_count > QUEUE_SLOTS / 2 || w_count > QUEUE_SLOTS / 2)
      fail($sformatf("cycle %0d: %0d AW and %0d W without a partner", cycle, aw_count, w_count));

    // Pair the oldest AW with the oldest W
    while (aw_count != 0 && w_count != 0) begin
      id   = aw_id_queue[aw_head];
      line = (aw_addr_queue[aw_head] - PA_BASE) >> 6;
      if (id >= NUM_WIDS || wr_busy[id])
        fail($sformatf("cycle %0d: write ID %0d reused before its B", cycle, id));
      if (w_strb_queue[w_head] == '0)
        fail($sformatf("cycle %0d: write to line %0d with no strobe", cycle, line));
      for (k = 0; k < NUM_WIDS; k = k + 1) begin
        if (wr_busy[k] && wr_line[k] == line && (wr_strb[k] & w_strb_queue[w_head]) != '0)
          fail($sformatf(
               "cycle %0d: writes %0d and %0d in flight share bytes of line %0d", cycle, k, id, line
               ));
      end
      wr_busy[id] = 1'b1;
      wr_line[id] = line;
      wr_data[id] = w_data_queue[w_head];
      wr_strb[id] = w_strb_queue[w_head];
      wr_due[id] = cycle + 1 + random_below(8);
      aw_head = (aw_head + 1) % QUEUE_SLOTS;
      aw_count = aw_count - 1;
      w_head = (w_head + 1) % QUEUE_SLOTS;
      w_count = w_count - 1;
    end

    if (!b_holding) begin
      m_axi_bvalid = 1'b0;
      m_axi_bid = 6'($random(seed));
      m_axi_bresp = `OJV_AXI_OKAY;
      start = random_below(NUM_WIDS);
      for (k = 0; k < NUM_WIDS && !m_axi_bvalid; k = k + 1) begin
        id = (start + k) % NUM_WIDS;
        if (wr_busy[id] && wr_due[id] <= cycle) begin
          m_axi_bvalid = 1'b1;
          m_axi_bid = id;
        end
      end
    end
    b_holding = m_axi_bvalid && !m_axi_bready;
    if (m_axi_bvalid && m_axi_bready) begin
      id = m_axi_bid;
      for (k = 0; k < VLEN / 8; k = k + 1) begin
        if (wr_strb[id][k]) memory[wr_line[id]][k*8+:8] = wr_data[id][k*8+:8];
      end
      wr_busy[id] = 1'b0;
    end
  endtask

  // Bytes of a load that must be in place at its completion
  task automatic check_load(input integer t);
    integer r;
    integer k;
    integer p;
    string  what;
    what = op_text(t);
    for (r = 0; r < op_regs[t]; r = r + 1) begin
      p = op_vd[t] + r;
      for (k = 0; k < VLEN / 8; k = k + 1) begin
        if (active[p][k] && vrf[p][k*8+:8] !== expected_vrf[p][k*8+:8])
          fail($sformatf(
               "cycle %0d: %s completed with p%0d byte %0d = %h, expected %h",
               cycle,
               what,
               p,
               k,
               vrf[p][k*8+:8],
               expected_vrf[p][k*8+:8]
               ));
      end
    end
  endtask

  // Core: completion, commit in order, dispatch in order, fence at the end
  task automatic core_step();
    integer t;
    string  what;
    if (m_cpl_valid) begin
      t = m_cpl_tag;
      what = op_text(t);
      if (t >= num_ops || !accepted[t] || completed[t])
        fail($sformatf("cycle %0d: completion for tag %0d, which has none due", cycle, t));
      if (m_cpl_trap !== 1'b0 || m_cpl_vstart !== '0)
        fail($sformatf(
             "cycle %0d: %s trapped with cause %0d vstart %0d",
             cycle,
             what,
             m_cpl_cause,
             m_cpl_vstart
             ));
      if (op_new_vl[t] < 0 && m_cpl_vl_valid !== 1'b0)
        fail($sformatf("cycle %0d: %s completed with vl %0d, expected none", cycle, what, m_cpl_vl
             ));
      if (op_new_vl[t] >= 0 && (m_cpl_vl_valid !== 1'b1 || m_cpl_vl !== op_new_vl[t]))
        fail($sformatf(
             "cycle %0d: %s completed with vl_valid %b vl %0d, expected vl %0d",
             cycle,
             what,
             m_cpl_vl_valid,
             m_cpl_vl,
             op_new_vl[t]
             ));
      if (!op_store[t]) check_load(t);
      completed[t] = 1'b1;
      completed_at[t] = cycle;
      completions = completions + 1;
    end

    s_commit_valid = 1'b0;
    if (next_commit < next_dispatch && completed[next_commit] &&
        completed_at[next_commit] < cycle) begin
      s_commit_valid = 1'b1;
      s_commit_tag = next_commit;
      next_commit = next_commit + 1;
    end

    s_disp_valid = 1'b0;
    if (next_dispatch < num_ops) begin
      t = next_dispatch;
      s_disp_valid = 1'b1;
      s_disp_tag = t;
      s_disp_store = op_store[t];
      s_disp_mop = op_mop[t];
      s_disp_umop = op_umop[t];
      s_disp_nf = 3'd0;
      s_disp_width = op_width[t];
      s_disp_vm = op_vm[t];
      s_disp_vtype = op_vtype[t];
      s_disp_vill = 1'b0;
      s_disp_vl = op_vl[t];
      s_disp_vstart = '0;
      s_disp_base = op_base[t];
      s_disp_stride = op_stride[t];
      s_disp_vd = op_vd[t];
      s_disp_vs2 = '0;
      s_disp_vmask = MASK_REG;
      s_disp_vdold = op_vd[t];
      if (s_disp_ready) begin
        accepted[t]   = 1'b1;
        next_dispatch = next_dispatch + 1;
      end
    end

    // Fence once every op has committed
    case (fence_state)
      0: if (next_commit == num_ops && !s_commit_valid) fence_state = 1;
      1: begin
        s_fence_valid = 1'b1;
        if (s_fence_ready) begin
          fence_state   = 2;
          fence_done_at = cycle;
        end
      end
      default: s_fence_valid = 1'b0;
    endcase
  endtask

  // APB: setup, then access until pready
  task automatic apb_step();
    case (apb_phase)
      0:
      if (apb_index < NUM_APB - 1 || (apb_index == NUM_APB - 1 && fence_state == 2)) begin
        s_apb_psel = 1'b1;
        s_apb_penable = 1'b0;
        s_apb_pwrite = apb_write[apb_index];
        s_apb_paddr = apb_addr[apb_index];
        s_apb_pwdata = apb_write[apb_index] ? apb_data[apb_index] : 32'($random(seed));
        apb_waited = 0;
        apb_phase = 1;
      end
      1: begin
        s_apb_penable = 1'b1;
        if (s_apb_pready === 1'b1) begin
          if (s_apb_pslverr !== 1'b0)
            fail($sformatf("cycle %0d: APB access to %h got pslverr", cycle, s_apb_paddr));
          if (!s_apb_pwrite && s_apb_prdata !== apb_data[apb_index])
            fail($sformatf(
                 "cycle %0d: APB read of %h = %h, expected %h",
                 cycle,
                 s_apb_paddr,
                 s_apb_prdata,
                 apb_data[apb_index]
                 ));
          apb_phase = 2;
        end else if (apb_waited == APB_WAIT)
          fail($sformatf("cycle %0d: no pready for APB address %h", cycle, s_apb_paddr));
        apb_waited = apb_waited + 1;
      end
      default: begin
        s_apb_psel = 1'b0;
        s_apb_penable = 1'b0;
        apb_index = apb_index + 1;
        apb_phase = 0;
      end
    endcase
  endtask

  // Memory and every register against the expected images
  task automatic final_checks();
    integer r;
    integer k;
    integer t;
    for (t = 0; t < num_ops; t = t + 1)
      if (!completed[t]) fail($sformatf("end: %s never completed", op_text(t)));
    for (r = 0; r < NUM_RIDS; r = r + 1)
      if (rd_busy[r]) fail($sformatf("end: read ID %0d still waits for its beat", r));
    for (r = 0; r < NUM_WIDS; r = r + 1)
      if (wr_busy[r]) fail($sformatf("end: write ID %0d still waits for its B", r));
    if (aw_count != 0 || w_count != 0 || tlb_count != 0)
      fail($sformatf(
           "end: %0d AW, %0d W and %0d TLB requests left over", aw_count, w_count, tlb_count));
    for (r = 0; r < REGION_LINES; r = r + 1)
      for (k = 0; k < VLEN / 8; k = k + 1)
        if (memory[r][k*8+:8] !== expected_memory[r][k*8+:8])
          fail($sformatf(
               "end: memory byte at PA %h = %h, expected %h",
               PA_BASE + 48'(r * 64 + k),
               memory[r][k*8+:8],
               expected_memory[r][k*8+:8]
               ));
    for (r = 0; r < NUM_PREGS; r = r + 1)
      for (k = 0; k < VLEN / 8; k = k + 1)
        if (care[r][k] && vrf[r][k*8+:8] !== expected_vrf[r][k*8+:8])
          fail($sformatf(
               "end: p%0d byte %0d = %h, expected %h", r, k, vrf[r][k*8+:8], expected_vrf[r][k*8+:8]
               ));
  endtask

  // Every input is known from time 0. Inputs change at the falling edge,
  // where the outputs of the cycle are sampled, so the models answer in the
  // cycle they see a request and the design takes it at the next rising edge.
  initial begin
    seed = 1;
    failed = 1'b0;
    corrupt = $test$plusargs("corrupt");
    idle_inputs();
    init_state();
    reset_left = RESET_CYCLES;
  end

  always @(negedge clk) begin
    if (reset_left != 0) begin
      reset_left = reset_left - 1;
      if (reset_left == 0) rst_n = 1'b1;
    end else begin
      cycle = cycle + 1;
      check_outputs();
      vrf_write();
      vrf_read();
      tlb_step();
      axi_read_step();
      axi_write_step();
      core_step();
      apb_step();

      // Flushed, so a slow netlist run shows its rate while it runs
      if (cycle % PROGRESS_CYCLES == 0) begin
        $display(
            "cycle %0d: %0d of %0d ops dispatched, %0d completed, %0d committed, %0d AR, %0d AW",
            cycle, next_dispatch, num_ops, completions, next_commit, ar_total, aw_total);
        $fflush();
      end
      if (cycle >= WATCHDOG_CYCLES)
        fail($sformatf(
             "watchdog at cycle %0d: %0d of %0d ops completed, %0d committed",
             cycle,
             completions,
             num_ops,
             next_commit
             ));

      // A few idle cycles after the fence and the last APB read
      if (fence_state == 2 && apb_index == NUM_APB && cycle >= fence_done_at + 4) begin
        final_checks();
        if (!failed) begin
          $display("PASS gate_test: %0d ops in %0d cycles, %0d AR, %0d AW", num_ops, cycle,
                   ar_total, aw_total);
          $finish;
        end
      end
    end
  end

endmodule
