// Page-check port of xlat
//
// A page check from ord waits in the input register until it wins the lookup,
// then in an in-order queue (state in ojv_xlat_pend) until its translation is
// known. Answers leave from the head in request order, and a check of a killed
// entry is dropped without an answer.
`include "ojv_defs.vh"

module ojv_xlat_check #(
    parameter NUM_OPS      = 8,
    parameter CHK_DEPTH    = 4,
    parameter MISS_ENTRIES = 8
) (
    input wire clk,
    input wire rst_n,

    input wire               kill_valid,
    input wire [NUM_OPS-1:0] kill_ent,

    // Page checks from ord
    input  wire                       chk_req_valid,
    output wire                       chk_req_ready,
    input  wire [$clog2(NUM_OPS)-1:0] chk_req_ent,
    input  wire                       chk_req_page,
    input  wire [     `OJV_VPN_W-1:0] chk_req_vpn,
    input  wire                       chk_req_store,

    // Lookup of the input register
    output wire                  look_valid,
    output wire                  look_live,
    output wire [`OJV_VPN_W-1:0] look_vpn,
    output wire                  look_store,
    input  wire                  go,

    // Push of a looked-up check into the queue
    input  wire                            push,
    input  wire                            push_wait,
    input  wire [$clog2(MISS_ENTRIES)-1:0] push_idx,
    input  wire [                     1:0] push_status,
    input  wire [          `OJV_PPN_W-1:0] push_ppn,
    output wire                            full,

    // Resolution broadcast from the miss table
    input  wire                            rsp_valid,
    input  wire [$clog2(MISS_ENTRIES)-1:0] rsp_idx,
    input  wire [                     1:0] rsp_status,
    input  wire [          `OJV_PPN_W-1:0] rsp_ppn,
    output wire [        MISS_ENTRIES-1:0] waiters,

    // Answers to ord
    output wire                       chk_rsp_valid,
    output wire [$clog2(NUM_OPS)-1:0] chk_rsp_ent,
    output wire                       chk_rsp_page,
    output wire [                1:0] chk_rsp_status,
    output wire [     `OJV_PPN_W-1:0] chk_rsp_ppn,

    output wire head_valid
);

  localparam ENT_W = $clog2(NUM_OPS);
  localparam CQ_PTR_W = $clog2(CHK_DEPTH);

  // Check input register
  reg                      in_chk_valid_reg;
  reg                      in_chk_valid_next;
  reg     [     ENT_W-1:0] in_chk_ent_reg;
  reg     [     ENT_W-1:0] in_chk_ent_next;
  reg                      in_chk_page_reg;
  reg                      in_chk_page_next;
  reg     [`OJV_VPN_W-1:0] in_chk_vpn_reg;
  reg     [`OJV_VPN_W-1:0] in_chk_vpn_next;
  reg                      in_chk_store_reg;
  reg                      in_chk_store_next;

  // Check queue
  wire    [  CQ_PTR_W-1:0] chk_head;
  wire    [  CQ_PTR_W-1:0] chk_tail;
  wire                     chk_head_wait;
  wire    [           1:0] chk_head_status;
  wire    [`OJV_PPN_W-1:0] chk_head_ppn;
  wire                     chk_head_held;
  wire                     chk_head_live;
  wire                     chk_pop;
  reg     [ CHK_DEPTH-1:0] chk_kill;
  reg     [     ENT_W-1:0] chk_ent_mem       [0:CHK_DEPTH-1];
  reg                      chk_page_mem      [0:CHK_DEPTH-1];

  wire                     chk_live;
  wire                     accept_chk;

  integer                  i;

  // Input register
  assign chk_live = !(kill_valid && kill_ent[in_chk_ent_reg]);
  assign chk_req_ready = rst_n && (!in_chk_valid_reg || go);
  assign accept_chk = chk_req_valid && chk_req_ready && !(kill_valid && kill_ent[chk_req_ent]);

  always @* begin
    in_chk_valid_next = in_chk_valid_reg && chk_live && !go;
    in_chk_ent_next   = in_chk_ent_reg;
    in_chk_page_next  = in_chk_page_reg;
    in_chk_vpn_next   = in_chk_vpn_reg;
    in_chk_store_next = in_chk_store_reg;
    if (accept_chk) begin
      in_chk_valid_next = 1'b1;
      in_chk_ent_next   = chk_req_ent;
      in_chk_page_next  = chk_req_page;
      in_chk_vpn_next   = chk_req_vpn;
      in_chk_store_next = chk_req_store;
    end
  end

  // Queued checks removed by a kill
  always @* begin
    for (i = 0; i < CHK_DEPTH; i = i + 1) begin
      chk_kill[i] = kill_valid && kill_ent[chk_ent_mem[i]];
    end
  end

  // Check queue
  ojv_xlat_pend #(
      .DEPTH       (CHK_DEPTH),
      .MISS_ENTRIES(MISS_ENTRIES)
  ) u_chk_pend (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (push),
      .push_wait  (push_wait),
      .push_idx   (push_idx),
      .push_status(push_status),
      .push_ppn   (push_ppn),
      .pop        (chk_pop),
      .kill_items (chk_kill),
      .rsp_valid  (rsp_valid),
      .rsp_idx    (rsp_idx),
      .rsp_status (rsp_status),
      .rsp_ppn    (rsp_ppn),
      .head       (chk_head),
      .tail       (chk_tail),
      .full       (full),
      .head_valid (head_valid),
      .head_held  (chk_head_held),
      .head_wait  (chk_head_wait),
      .head_status(chk_head_status),
      .head_ppn   (chk_head_ppn),
      .waiters    (waiters)
  );

  assign chk_head_live = chk_head_held && !chk_kill[chk_head];
  assign chk_rsp_valid = chk_head_live && !chk_head_wait;
  assign chk_pop = (head_valid && !chk_head_live) || chk_rsp_valid;

  // Registers
  always @(posedge clk) begin
    if (!rst_n) begin
      in_chk_valid_reg <= 1'b0;
    end else begin
      in_chk_valid_reg <= in_chk_valid_next;
    end
    in_chk_ent_reg   <= in_chk_ent_next;
    in_chk_page_reg  <= in_chk_page_next;
    in_chk_vpn_reg   <= in_chk_vpn_next;
    in_chk_store_reg <= in_chk_store_next;
  end

  // Queue payload storage, not reset
  always @(posedge clk) begin
    if (push) begin
      chk_ent_mem[chk_tail]  <= in_chk_ent_reg;
      chk_page_mem[chk_tail] <= in_chk_page_reg;
    end
  end

  // Outputs
  assign look_valid = in_chk_valid_reg;
  assign look_live = chk_live;
  assign look_vpn = in_chk_vpn_reg;
  assign look_store = in_chk_store_reg;

  assign chk_rsp_ent = chk_ent_mem[chk_head];
  assign chk_rsp_page = chk_page_mem[chk_head];
  assign chk_rsp_status = chk_head_status;
  assign chk_rsp_ppn = chk_head_ppn;

endmodule
