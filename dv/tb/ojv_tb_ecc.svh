// SECDED error injection into the RAM models, and register and log helpers

// Arrays we inject into: the reassembly buffer (address = read ID), the store
// data slots and the operand images
localparam int ECC_RB = 0;
localparam int ECC_SD = 1;
localparam int ECC_OI = 2;
localparam int ECC_WORD_W = 576;

// APB register offsets
localparam logic [11:0] REG_RD_WDOG = 12'h008;
localparam logic [11:0] REG_WR_WDOG = 12'h00C;
localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
localparam logic [11:0] REG_CE_RB = 12'h020;
localparam logic [11:0] REG_CE_SD = 12'h024;
localparam logic [11:0] REG_CE_OI = 12'h028;
localparam logic [11:0] REG_ELOG_STATUS = 12'h030;
localparam logic [11:0] REG_ELOG_CAUSE = 12'h034;
localparam logic [11:0] REG_ELOG_ADDR_LO = 12'h038;
localparam logic [11:0] REG_ELOG_ADDR_HI = 12'h03C;
localparam logic [11:0] REG_ELOG_POP = 12'h040;

// Plans, one set per array. Every plan flips bits of the word just written,
// at the next falling edge. A k-th plan hits write number inj_kth (counted
// from inj_clear); a match plan hits the writes whose data equals
// inj_match_data; a rate plan hits any write with a single-bit error at
// inj_rate_per_mille. Reassembly writes of a line in rb_dbe always get a
// double error in the granules the model names.
int inj_kth[3] = '{-1, -1, -1};
bit inj_match_on[3];
vreg_t inj_match_data[3];
bit [7:0] inj_granules[3];
int inj_bits[3] = '{1, 1, 1};
int inj_rate_per_mille[3];
bit inj_every[3];
bit inj_check_bits = 0;

// What was done, for the expected counts
int inj_writes[3];
int inj_sbe_granules[3];
int inj_dbe_granules[3];

typedef struct {
  int array;
  int addr;
  longint unsigned line;
  bit [7:0] sbe;
  bit [7:0] dbe;
  longint unsigned at;
} inj_event_t;

inj_event_t inj_log[$];
inj_event_t inj_due[$];

function automatic void inj_clear();
  for (int a = 0; a < 3; a++) begin
    inj_kth[a] = -1;
    inj_match_on[a] = 0;
    inj_granules[a] = 0;
    inj_bits[a] = 1;
    inj_rate_per_mille[a] = 0;
    inj_every[a] = 0;
    inj_writes[a] = 0;
    inj_sbe_granules[a] = 0;
    inj_dbe_granules[a] = 0;
  end
  inj_log.delete();
endfunction

function automatic int count_bits8(bit [7:0] v);
  int n = 0;
  for (int k = 0; k < 8; k++) n += v[k];
  return n;
endfunction

`ifndef OJV_SYNTH_MACROS

function automatic bit [ECC_WORD_W-1:0] ram_word(int array, int addr);
  bit [ECC_WORD_W-1:0] word = '0;
  case (array)
    ECC_RB: word = dut.u_rtrk.u_data.mem_reg[addr];
    ECC_SD: word = dut.u_st.u_slot_ram.mem_reg[addr];
    default: word = dut.u_st.u_img_ram.mem_reg[addr];
  endcase
  return word;
endfunction

function automatic void ram_store(int array, int addr, bit [ECC_WORD_W-1:0] word);
  case (array)
    ECC_RB: dut.u_rtrk.u_data.mem_reg[addr] = word;
    ECC_SD: dut.u_st.u_slot_ram.mem_reg[addr] = word;
    default: dut.u_st.u_img_ram.mem_reg[addr] = word;
  endcase
endfunction

function automatic int ram_depth(int array);
  case (array)
    ECC_RB: return 64;
    ECC_SD: return 32;
    default: return 16;
  endcase
endfunction

function automatic int ram_word_bits(int array);
  case (array)
    ECC_RB: return $bits(dut.u_rtrk.u_data.mem_reg[0]);
    ECC_SD: return $bits(dut.u_st.u_slot_ram.mem_reg[0]);
    default: return $bits(dut.u_st.u_img_ram.mem_reg[0]);
  endcase
endfunction

`else

// The macro build has no behavioural RAM to reach, so an injection test fails there
function automatic bit [ECC_WORD_W-1:0] ram_word(int array, int addr);
  fail("error injection needs the behavioural RAM models, not the macro build");
  return '0;
endfunction

function automatic void ram_store(int array, int addr, bit [ECC_WORD_W-1:0] word);
  fail("error injection needs the behavioural RAM models, not the macro build");
endfunction

function automatic int ram_depth(int array);
  return 0;
endfunction

function automatic int ram_word_bits(int array);
  return 0;
endfunction

`endif

// Flip bits in the granules of one word: one per granule in sbe, two in dbe.
// Check bits are flipped only where the word has them.
function automatic void flip_word(int array, int addr, bit [7:0] sbe, bit [7:0] dbe);
  bit [ECC_WORD_W-1:0] word = ram_word(array, addr);
  bit checks = ram_word_bits(array) >= ECC_WORD_W;
  for (int g = 0; g < 8; g++) begin
    int first = $urandom_range(63);
    int second = (first + 1 + $urandom_range(62)) % 64;
    if (sbe[g]) begin
      if (checks && inj_check_bits && $urandom_range(3) == 0)
        word[VLENB*8+8*g+$urandom_range(7)] ^= 1'b1;
      else word[64*g+first] ^= 1'b1;
    end
    if (dbe[g]) begin
      word[64*g+first] ^= 1'b1;
      if (checks && inj_check_bits && $urandom_range(3) == 0)
        word[VLENB*8+8*g+$urandom_range(7)] ^= 1'b1;
      else word[64*g+second] ^= 1'b1;
    end
  end
  ram_store(array, addr, word);
endfunction

function automatic bit [7:0] pick_granules(bit [7:0] chosen);
  return (chosen != 0) ? chosen : 8'(1 << $urandom_range(7));
endfunction

// Decide the flips of one write, seen at the rising edge that performs it
function automatic void inj_plan_write(int array, int addr);
  inj_event_t ev = '{array: array, addr: addr, line: 0, sbe: 0, dbe: 0, at: now};
  int number = inj_writes[array]++;
  bit hit = 0;
  bit okay = 1;
  if (array == ECC_RB) begin
    ev.line = u_axi.reads[addr].line;
    okay = u_axi.reads[addr].resp == 0;
    if (rb_dbe.exists(ev.line)) ev.dbe = rb_dbe[ev.line];
  end
  if (inj_kth[array] == number || inj_every[array]) hit = 1;
  if (inj_match_on[array] && array != ECC_RB) begin
    vreg_t data = ram_word(array, addr);
    hit = hit || data == inj_match_data[array];
  end
  if (hit) begin
    if (inj_bits[array] == 2) ev.dbe |= pick_granules(inj_granules[array]);
    else ev.sbe |= pick_granules(inj_granules[array]);
  end
  if (inj_rate_per_mille[array] != 0 && $urandom_range(999) < inj_rate_per_mille[array])
    ev.sbe |= pick_granules(0);
  ev.sbe &= ~ev.dbe;
  if (ev.sbe == 0 && ev.dbe == 0) return;
  if (okay) begin
    inj_sbe_granules[array] += count_bits8(ev.sbe);
    inj_dbe_granules[array] += count_bits8(ev.dbe);
  end
  inj_due.push_back(ev);
  inj_log.push_back(ev);
endfunction

`ifndef OJV_SYNTH_MACROS
// The data of a slot or image write is compared after the write, so the
// match plans look at the word at the falling edge
always @(posedge clk) begin
  if (rst_n) begin
    if (dut.u_rtrk.u_data.wr_en) inj_due.push_back('{ECC_RB, int'(dut.u_rtrk.u_data.wr_addr), 0,
                                                    0, 0, 0});
    if (dut.u_st.u_slot_ram.wr_en)
      inj_due.push_back('{ECC_SD, int'(dut.u_st.u_slot_ram.wr_addr), 0, 0, 0, 0});
    if (dut.u_st.u_img_ram.wr_en)
      inj_due.push_back('{ECC_OI, int'(dut.u_st.u_img_ram.wr_addr), 0, 0, 0, 0});
  end
end

inj_event_t inj_seen[$];

always @(negedge clk) begin
  inj_seen = inj_due;
  inj_due.delete();
  foreach (inj_seen[i]) inj_plan_write(inj_seen[i].array, inj_seen[i].addr);
  while (inj_due.size() != 0) begin
    automatic inj_event_t ev = inj_due.pop_front();
    flip_word(ev.array, ev.addr, ev.sbe, ev.dbe);
  end
end
`endif

// Flip a word found by its data, for errors that arrive after the write.
// Returns the address, or -1 when no word holds the data.
function automatic int inj_find_and_flip(int array, vreg_t data, bit [7:0] sbe, bit [7:0] dbe);
  for (int a = 0; a < ram_depth(array); a++) begin
    vreg_t word = ram_word(array, a);
    if (word == data) begin
      flip_word(array, a, sbe, dbe);
      inj_sbe_granules[array] += count_bits8(sbe);
      inj_dbe_granules[array] += count_bits8(dbe);
      inj_log.push_back('{array, a, 0, sbe, dbe, now});
      return a;
    end
  end
  return -1;
endfunction

// AW and B handshakes, for the IDs and order that the log must show
typedef struct {
  int id;
  longint unsigned line;
  int resp;
  longint unsigned at;
} wr_event_t;

wr_event_t aw_events[$];
wr_event_t b_events[$];

always @(posedge clk) begin
  if (rst_n && m_axi_awvalid && m_axi_awready)
    aw_events.push_back('{id: m_axi_awid, line: m_axi_awaddr >> 6, resp: 0, at: now});
  if (rst_n && m_axi_bvalid && m_axi_bready)
    b_events.push_back('{id: m_axi_bid, line: u_axi.writes[m_axi_bid].line, resp: m_axi_bresp,
                         at: now});
end

// ---------------------------------------------------------------------------
// Registers and the error log
// ---------------------------------------------------------------------------
typedef struct {
  int cause;
  int id;
  bit id_valid;
  longint unsigned addr;
} elog_t;

task automatic reg_rd(input logic [11:0] addr, output logic [31:0] data);
  bit slverr;
  u_apb.read(addr, data, slverr);
  if (slverr) fail($sformatf("APB: pslverr on a read of %h", addr));
endtask

task automatic reg_wr(input logic [11:0] addr, input logic [31:0] data);
  bit slverr;
  u_apb.write(addr, data, slverr);
  if (slverr) fail($sformatf("APB: pslverr on a write of %h", addr));
endtask

// Read and pop every log entry; also returns the dropped count
task automatic elog_drain(output elog_t entries[$], output int dropped);
  logic [31:0] status, cause, lo, hi;
  entries.delete();
  reg_rd(REG_ELOG_STATUS, status);
  dropped = status[23:16];
  if (status[2:0] > 4) fail($sformatf("ELOG_STATUS = %h: more than four entries", status));
  for (int k = status[2:0]; k > 0; k--) begin
    elog_t e;
    reg_rd(REG_ELOG_CAUSE, cause);
    reg_rd(REG_ELOG_ADDR_LO, lo);
    reg_rd(REG_ELOG_ADDR_HI, hi);
    e.cause = cause[3:0];
    e.id = cause[13:8];
    e.id_valid = cause[16];
    e.addr = {16'h0, hi[15:0], lo};
    entries.push_back(e);
    reg_wr(REG_ELOG_POP, 0);
    reg_rd(REG_ELOG_STATUS, status);
    if (status[2:0] != k - 1)
      fail($sformatf("ELOG_STATUS = %h after a pop, expected %0d entries", status, k - 1));
  end
endtask

function automatic string elog_str(elog_t entries[$]);
  string s = "";
  foreach (entries[i])
    s = {s, $sformatf(" {cause %0d addr %h id %0d%s}", entries[i].cause, entries[i].addr,
                      entries[i].id, entries[i].id_valid ? "" : " (no id)")};
  return (s == "") ? " none" : s;
endfunction

// Counters are cleared by a write and must then read zero
task automatic ce_clear();
  logic [31:0] data;
  reg_wr(REG_CE_RB, 0);
  reg_wr(REG_CE_SD, 0);
  reg_wr(REG_CE_OI, 0);
  reg_rd(REG_CE_RB, data);
  if (data != 0) fail($sformatf("CE_RB = %h after a write", data));
endtask

task automatic ce_read(output int rb, output int sd, output int oi);
  logic [31:0] data;
  reg_rd(REG_CE_RB, data);
  rb = data[15:0];
  reg_rd(REG_CE_SD, data);
  sd = data[15:0];
  reg_rd(REG_CE_OI, data);
  oi = data[15:0];
endtask

// Log, status and interrupt back to their reset state
task automatic errors_clear();
  elog_t entries[$];
  int dropped;
  elog_drain(entries, dropped);
  reg_wr(REG_IRQ_STATUS, 32'h7);
  ce_clear();
endtask
