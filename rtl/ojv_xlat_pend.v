// Pending translations of one in-order queue of xlat
//
// We keep the translation state of every queued item: whether it still waits,
// the miss-table entry it waits on, and its status and physical page once
// known. A resolution fills in every item waiting on its entry, a kill clears
// the items it names, and items leave from the head in order. The owner keeps
// the payload, written at our tail pointer and read at our head pointer.
`include "ojv_defs.vh"

module ojv_xlat_pend #(
    parameter DEPTH        = 8,
    parameter MISS_ENTRIES = 8
) (
    input wire clk,
    input wire rst_n,

    // Push at the tail, pop at the head
    input wire                            push,
    input wire                            push_wait,
    input wire [$clog2(MISS_ENTRIES)-1:0] push_idx,
    input wire [                     1:0] push_status,
    input wire [          `OJV_PPN_W-1:0] push_ppn,
    input wire                            pop,

    // Items removed by a kill this cycle
    input wire [DEPTH-1:0] kill_items,

    // Resolution broadcast from the miss table
    input wire                            rsp_valid,
    input wire [$clog2(MISS_ENTRIES)-1:0] rsp_idx,
    input wire [                     1:0] rsp_status,
    input wire [          `OJV_PPN_W-1:0] rsp_ppn,

    // Queue state
    output wire [$clog2(DEPTH)-1:0] head,
    output wire [$clog2(DEPTH)-1:0] tail,
    output wire                     full,
    output wire                     head_valid,
    output wire                     head_held,
    output wire                     head_wait,
    output wire [              1:0] head_status,
    output wire [   `OJV_PPN_W-1:0] head_ppn,
    output reg  [ MISS_ENTRIES-1:0] waiters
);

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam MISS_W = $clog2(MISS_ENTRIES);

  reg     [     PTR_W-1:0] head_reg;
  reg     [     PTR_W-1:0] head_next;
  reg     [     PTR_W-1:0] tail_reg;
  reg     [     PTR_W-1:0] tail_next;
  reg     [     CNT_W-1:0] count_reg;
  reg     [     CNT_W-1:0] count_next;
  reg     [     DEPTH-1:0] live_reg;
  reg     [     DEPTH-1:0] live_next;
  reg     [     DEPTH-1:0] wait_reg;
  reg     [     DEPTH-1:0] wait_next;
  reg     [    MISS_W-1:0] idx_reg    [0:DEPTH-1];
  reg     [    MISS_W-1:0] idx_next   [0:DEPTH-1];
  reg     [           1:0] status_reg [0:DEPTH-1];
  reg     [           1:0] status_next[0:DEPTH-1];
  reg     [`OJV_PPN_W-1:0] ppn_reg    [0:DEPTH-1];
  reg     [`OJV_PPN_W-1:0] ppn_next   [0:DEPTH-1];

  integer                  i;

  // Miss-table entries with a live waiter
  always @* begin
    waiters = {MISS_ENTRIES{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (live_reg[i] && wait_reg[i]) begin
        waiters[idx_reg[i]] = 1'b1;
      end
    end
  end

  // Queue state
  always @* begin
    head_next  = head_reg;
    tail_next  = tail_reg;
    count_next = count_reg;
    live_next  = live_reg;
    wait_next  = wait_reg;
    for (i = 0; i < DEPTH; i = i + 1) begin
      idx_next[i]    = idx_reg[i];
      status_next[i] = status_reg[i];
      ppn_next[i]    = ppn_reg[i];

      if (kill_items[i]) begin
        live_next[i] = 1'b0;
      end

      // Translation arrives for waiting items
      if (rsp_valid && wait_reg[i] && (idx_reg[i] == rsp_idx)) begin
        wait_next[i]   = 1'b0;
        status_next[i] = rsp_status;
        ppn_next[i]    = rsp_ppn;
      end
    end

    if (pop) begin
      live_next[head_reg] = 1'b0;
      head_next = head_reg + 1'b1;
    end

    if (push) begin
      live_next[tail_reg]   = 1'b1;
      wait_next[tail_reg]   = push_wait;
      idx_next[tail_reg]    = push_idx;
      status_next[tail_reg] = push_status;
      ppn_next[tail_reg]    = push_ppn;
      tail_next             = tail_reg + 1'b1;
    end

    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
      live_reg  <= {DEPTH{1'b0}};
      wait_reg  <= {DEPTH{1'b0}};
    end else begin
      head_reg  <= head_next;
      tail_reg  <= tail_next;
      count_reg <= count_next;
      live_reg  <= live_next;
      wait_reg  <= wait_next;
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      idx_reg[i]    <= idx_next[i];
      status_reg[i] <= status_next[i];
      ppn_reg[i]    <= ppn_next[i];
    end
  end

  // Outputs
  assign head        = head_reg;
  assign tail        = tail_reg;
  assign full        = (count_reg == DEPTH[CNT_W-1:0]);
  assign head_valid  = (count_reg != {CNT_W{1'b0}});
  // The head before this cycle's kill, which the owner applies to it
  assign head_held   = head_valid && live_reg[head_reg];
  assign head_wait   = wait_reg[head_reg];
  assign head_status = status_reg[head_reg];
  assign head_ppn    = ppn_reg[head_reg];

endmodule
