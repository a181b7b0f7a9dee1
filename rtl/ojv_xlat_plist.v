// Page list of list stores: the check pass's pages, read back by the perform pass
//
// The list is a circular RAM. ord reserves a store's entries when it admits
// the store, in admission order, and we keep one record per reservation with
// the entry and count. Records leave from the head when the store's perform
// pass ends. A kill removes the youngest records, so the tail goes back to the
// base of the oldest killed one.
`include "ojv_defs.vh"

module ojv_xlat_plist #(
    parameter NUM_OPS = 8,
    parameter DEPTH   = 1024
) (
    input wire clk,
    input wire rst_n,

    // Reservations
    input  wire                       alloc_valid,
    input  wire [$clog2(NUM_OPS)-1:0] alloc_ent,
    input  wire [  $clog2(DEPTH)+0:0] alloc_count,
    output wire [  $clog2(DEPTH)+0:0] free_count,
    input  wire                       release_valid,
    input  wire [$clog2(NUM_OPS)-1:0] release_ent,
    input  wire                       kill_valid,
    input  wire [        NUM_OPS-1:0] kill_ent,

    // Base entry of a store, for the writer and the reader
    input  wire [$clog2(NUM_OPS)-1:0] wr_base_ent,
    output wire [  $clog2(DEPTH)-1:0] wr_base,
    input  wire [$clog2(NUM_OPS)-1:0] rd_base_ent,
    output wire [  $clog2(DEPTH)-1:0] rd_base,

    // Page RAM
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [   `OJV_PPN_W-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [   `OJV_PPN_W-1:0] rd_data
);

  localparam ENT_W = $clog2(NUM_OPS);
  localparam ADDR_W = $clog2(DEPTH);
  localparam CNT_W = ADDR_W + 1;
  localparam [CNT_W-1:0] DEPTH_CNT = DEPTH;

  integer k;

  // Pointers and fill level
  reg [ADDR_W-1:0] head_reg;
  reg [ADDR_W-1:0] head_next;
  reg [ADDR_W-1:0] tail_reg;
  reg [ADDR_W-1:0] tail_next;
  reg [CNT_W-1:0] used_reg;
  reg [CNT_W-1:0] used_next;

  // Reservation records in admission order
  reg [NUM_OPS-1:0] rec_valid_reg;
  reg [NUM_OPS-1:0] rec_valid_next;
  reg [ENT_W-1:0] rec_head_reg;
  reg [ENT_W-1:0] rec_head_next;
  reg [ENT_W-1:0] rec_tail_reg;
  reg [ENT_W-1:0] rec_tail_next;
  reg [ENT_W-1:0] rec_ent_mem[0:NUM_OPS-1];
  reg [CNT_W-1:0] rec_count_mem[0:NUM_OPS-1];
  reg [ADDR_W-1:0] base_mem[0:NUM_OPS-1];

  // Oldest killed record
  reg kill_any;
  reg [ENT_W-1:0] kill_slot;
  reg [ENT_W-1:0] slot;
  reg [ADDR_W-1:0] tail_after_kill;
  reg [ENT_W-1:0] alloc_slot;
  reg [ADDR_W-1:0] head_after_release;
  reg [CNT_W-1:0] used_after_release;

  wire release_fire = release_valid && rec_valid_reg[rec_head_reg] &&
      (rec_ent_mem[rec_head_reg] == release_ent);

  assign free_count = DEPTH_CNT - used_reg;
  assign wr_base = base_mem[wr_base_ent];
  assign rd_base = base_mem[rd_base_ent];

  always @* begin
    kill_any  = 1'b0;
    kill_slot = rec_tail_reg;
    for (k = NUM_OPS - 1; k >= 0; k = k - 1) begin
      slot = rec_head_reg + k[ENT_W-1:0];
      if (kill_valid && rec_valid_reg[slot] && kill_ent[rec_ent_mem[slot]]) begin
        kill_any  = 1'b1;
        kill_slot = slot;
      end
    end
  end

  always @* begin
    rec_valid_next = rec_valid_reg;
    rec_head_next = rec_head_reg;
    rec_tail_next = rec_tail_reg;
    head_after_release = head_reg;
    used_after_release = used_reg;

    // Perform pass ended
    if (release_fire) begin
      rec_valid_next[rec_head_reg] = 1'b0;
      rec_head_next = rec_head_reg + 1'b1;
      head_after_release = head_reg + rec_count_mem[rec_head_reg][ADDR_W-1:0];
      used_after_release = used_reg - rec_count_mem[rec_head_reg];
    end

    // Kill: the killed records are the youngest ones, from kill_slot on, and
    // none of them is the one released above because that store is committed
    tail_after_kill = tail_reg;
    used_next = used_after_release;
    if (kill_any) begin
      for (k = 0; k < NUM_OPS; k = k + 1) begin
        if (kill_ent[rec_ent_mem[k]]) begin
          rec_valid_next[k] = 1'b0;
        end
      end
      rec_tail_next = kill_slot;
      tail_after_kill = base_mem[rec_ent_mem[kill_slot]];
      used_next = {1'b0, tail_after_kill - head_after_release};
    end

    // New reservation
    head_next  = head_after_release;
    tail_next  = tail_after_kill;
    alloc_slot = rec_tail_next;
    if (alloc_valid) begin
      rec_valid_next[alloc_slot] = 1'b1;
      rec_tail_next = alloc_slot + 1'b1;
      tail_next = tail_after_kill + alloc_count[ADDR_W-1:0];
      used_next = used_next + alloc_count;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg      <= {ADDR_W{1'b0}};
      tail_reg      <= {ADDR_W{1'b0}};
      used_reg      <= {CNT_W{1'b0}};
      rec_valid_reg <= {NUM_OPS{1'b0}};
      rec_head_reg  <= {ENT_W{1'b0}};
      rec_tail_reg  <= {ENT_W{1'b0}};
    end else begin
      head_reg      <= head_next;
      tail_reg      <= tail_next;
      used_reg      <= used_next;
      rec_valid_reg <= rec_valid_next;
      rec_head_reg  <= rec_head_next;
      rec_tail_reg  <= rec_tail_next;
    end
  end

  // Record payload, not reset
  always @(posedge clk) begin
    if (alloc_valid) begin
      rec_ent_mem[alloc_slot] <= alloc_ent;
      rec_count_mem[alloc_slot] <= alloc_count;
      base_mem[alloc_ent] <= tail_after_kill;
    end
  end

  ojv_ram_1r1w #(
      .WIDTH(`OJV_PPN_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

endmodule
