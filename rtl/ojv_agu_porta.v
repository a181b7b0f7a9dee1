// VRF port A arbiter
//
// We share port A between the AGU's own reads (the contiguous engine's mask,
// the element engine's mask and index registers, the restore reads) and st's
// image capture. The port answers exactly two cycles after a request and
// cannot stall, so a two-stage owner pipe says whose data is on s_vrfa_data.
// When the AGU and st ask in one cycle the winner alternates, so neither side
// can be held off for long; inside the AGU the contiguous engine goes first.

`include "ojv_defs.vh"
module ojv_agu_porta (
    input wire clk,
    input wire rst_n,

    // AGU mask prefetch
    input  wire                   agu_req_valid,
    input  wire [`OJV_PREG_W-1:0] agu_req_reg,
    output wire                   agu_req_grant,
    output wire                   agu_rsp_valid,

    // AGU element engine or restore
    input  wire                   list_req_valid,
    input  wire [`OJV_PREG_W-1:0] list_req_reg,
    output wire                   list_req_grant,
    output wire                   list_rsp_valid,

    // st image capture
    input  wire                   pa_st_req_valid,
    output wire                   pa_st_req_ready,
    input  wire [`OJV_PREG_W-1:0] pa_st_req_reg,
    output wire                   pa_st_rsp_valid,

    // VRF port A
    output wire                   m_vrfa_valid,
    output wire [`OJV_PREG_W-1:0] m_vrfa_reg,

    output wire contend
);

  reg        prefer_st_reg;
  reg        prefer_st_next;
  reg  [1:0] st_owner_reg;
  reg  [1:0] st_owner_next;
  reg  [1:0] agu_owner_reg;
  reg  [1:0] agu_owner_next;
  reg  [1:0] list_owner_reg;
  reg  [1:0] list_owner_next;

  wire       agu_any;
  wire       st_grant;

  // Grant
  assign agu_any         = agu_req_valid | list_req_valid;
  assign contend         = agu_any & pa_st_req_valid;
  assign pa_st_req_ready = rst_n & ~(agu_any & ~prefer_st_reg);
  assign st_grant        = pa_st_req_valid & pa_st_req_ready;
  assign agu_req_grant   = agu_req_valid & ~st_grant;
  assign list_req_grant  = list_req_valid & ~agu_req_valid & ~st_grant;

  assign m_vrfa_valid    = rst_n & (st_grant | agu_req_grant | list_req_grant);
  assign m_vrfa_reg      = st_grant ? pa_st_req_reg : agu_req_valid ? agu_req_reg : list_req_reg;

  // Owner pipe
  assign pa_st_rsp_valid = st_owner_reg[1];
  assign agu_rsp_valid   = agu_owner_reg[1];
  assign list_rsp_valid  = list_owner_reg[1];

  always @* begin
    prefer_st_next = prefer_st_reg;
    if (contend) begin
      prefer_st_next = ~prefer_st_reg;
    end
    st_owner_next   = {st_owner_reg[0], st_grant};
    agu_owner_next  = {agu_owner_reg[0], agu_req_grant};
    list_owner_next = {list_owner_reg[0], list_req_grant};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prefer_st_reg  <= 1'b0;
      st_owner_reg   <= 2'b00;
      agu_owner_reg  <= 2'b00;
      list_owner_reg <= 2'b00;
    end else begin
      prefer_st_reg  <= prefer_st_next;
      st_owner_reg   <= st_owner_next;
      agu_owner_reg  <= agu_owner_next;
      list_owner_reg <= list_owner_next;
    end
  end

endmodule
