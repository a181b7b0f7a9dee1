// Destination restore of trapping indexed loads
//
// We keep the restore fields that the AGU sends at the start of each indexed
// load pass, per tag. When wb is about to report such a load's trap it hands
// the tag to the one restore slot here, which asks the AGU for the restore
// fills, counts them as they are written and then lets wb send the trap.
`include "ojv_defs.vh"

module ojv_wb_rest (
    input wire clk,
    input wire rst_n,

    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    input wire                   ri_valid,
    input wire [ `OJV_TAG_W-1:0] ri_tag,
    input wire [`OJV_PREG_W-1:0] ri_vd,
    input wire [`OJV_PREG_W-1:0] ri_vdold,
    input wire [            1:0] ri_eew,
    input wire [            1:0] ri_demul,
    input wire [            3:0] ri_nregs,

    // Indexed-load flag of the completion head, cleared when the tag's
    // completion is taken
    input  wire [`OJV_TAG_W-1:0] head_tag,
    output wire                  head_indexed,
    input  wire                  clear_valid,
    input  wire [`OJV_TAG_W-1:0] clear_tag,

    input wire                    start_valid,
    input wire [  `OJV_TAG_W-1:0] start_tag,
    input wire [ `OJV_ELEM_W-1:0] start_elem,
    input wire [`OJV_CAUSE_W-1:0] start_cause,

    output wire                   rs_req_valid,
    input  wire                   rs_req_ready,
    output wire [ `OJV_TAG_W-1:0] rs_req_tag,
    output wire [`OJV_ELEM_W-1:0] rs_req_elem,
    output wire [`OJV_PREG_W-1:0] rs_req_vd,
    output wire [`OJV_PREG_W-1:0] rs_req_vdold,
    output wire [            1:0] rs_req_eew,
    output wire [            1:0] rs_req_demul,
    output wire [            3:0] rs_req_nregs,

    // Restore fills written by wb
    input  wire                  fill_valid,
    input  wire [`OJV_TAG_W-1:0] fill_tag,
    output wire                  fill_match,

    output wire                    busy,
    output wire                    finish,
    input  wire                    finish_take,
    output wire [  `OJV_TAG_W-1:0] finish_tag,
    output wire [ `OJV_ELEM_W-1:0] finish_elem,
    output wire [`OJV_CAUSE_W-1:0] finish_cause,

    output wire idle
);

  localparam NTAGS = `OJV_NUM_TAGS;
  localparam TAG_W = `OJV_TAG_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam ELEM_W = `OJV_ELEM_W;
  localparam CAUSE_W = `OJV_CAUSE_W;
  localparam INFO_W = 2 * PREG_W + 2 + 2 + 4;

  // Per-tag restore fields
  reg     [  NTAGS-1:0] seen_reg;
  reg     [  NTAGS-1:0] seen_next;
  reg     [ INFO_W-1:0] info_reg       [0:NTAGS-1];
  reg     [ INFO_W-1:0] info_next      [0:NTAGS-1];

  // Restore slot
  reg                   busy_reg;
  reg                   busy_next;
  reg                   req_reg;
  reg                   req_next;
  reg     [  TAG_W-1:0] tag_reg;
  reg     [  TAG_W-1:0] tag_next;
  reg     [ ELEM_W-1:0] elem_reg;
  reg     [ ELEM_W-1:0] elem_next;
  reg     [CAUSE_W-1:0] cause_reg;
  reg     [CAUSE_W-1:0] cause_next;
  reg     [ INFO_W-1:0] slot_info_reg;
  reg     [ INFO_W-1:0] slot_info_next;
  reg     [        3:0] left_reg;
  reg     [        3:0] left_next;

  wire                  ri_take;
  wire                  slot_killed;
  wire                  req_fire;

  integer               t;

  assign ri_take = ri_valid && !(kill_valid && kill_mask[ri_tag]);

  always @* begin
    seen_next = seen_reg;
    for (t = 0; t < NTAGS; t = t + 1) begin
      info_next[t] = info_reg[t];
      if (clear_valid && (clear_tag == t[TAG_W-1:0])) begin
        seen_next[t] = 1'b0;
      end
      if (ri_take && (ri_tag == t[TAG_W-1:0])) begin
        seen_next[t] = 1'b1;
        info_next[t] = {ri_vd, ri_vdold, ri_eew, ri_demul, ri_nregs};
      end
      if (kill_valid && kill_mask[t]) begin
        seen_next[t] = 1'b0;
      end
    end
  end

  assign head_indexed = seen_reg[head_tag];

  // Restore slot: request, then NREGS fills, then the trap goes out
  assign slot_killed = kill_valid && kill_mask[tag_reg];
  assign rs_req_valid = rst_n && req_reg && busy_reg && !slot_killed;
  assign req_fire = rs_req_valid && rs_req_ready;
  assign fill_match = busy_reg && !slot_killed && (fill_tag == tag_reg) &&
      (left_reg != 4'd0) && !req_reg;
  assign finish = busy_reg && !req_reg && (left_reg == 4'd0) && !slot_killed;

  always @* begin
    busy_next      = busy_reg;
    req_next       = req_reg && !req_fire;
    tag_next       = tag_reg;
    elem_next      = elem_reg;
    cause_next     = cause_reg;
    slot_info_next = slot_info_reg;
    left_next      = left_reg;
    if (fill_valid && fill_match) begin
      left_next = left_reg - 1'b1;
    end
    if (finish && finish_take) begin
      busy_next = 1'b0;
    end
    if (slot_killed) begin
      busy_next = 1'b0;
      req_next  = 1'b0;
    end
    if (start_valid) begin
      busy_next      = 1'b1;
      req_next       = 1'b1;
      tag_next       = start_tag;
      elem_next      = start_elem;
      cause_next     = start_cause;
      slot_info_next = info_reg[start_tag];
      left_next      = info_reg[start_tag][3:0];
    end
  end

  assign {rs_req_vd, rs_req_vdold, rs_req_eew, rs_req_demul, rs_req_nregs} = slot_info_reg;
  assign rs_req_tag = tag_reg;
  assign rs_req_elem = elem_reg;

  assign busy = busy_reg;
  assign finish_tag = tag_reg;
  assign finish_elem = elem_reg;
  assign finish_cause = cause_reg;

  assign idle = !busy_reg && !(|seen_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= {NTAGS{1'b0}};
      busy_reg <= 1'b0;
      req_reg  <= 1'b0;
      left_reg <= 4'd0;
    end else begin
      seen_reg <= seen_next;
      busy_reg <= busy_next;
      req_reg  <= req_next;
      left_reg <= left_next;
    end

    // Payload, qualified by the seen and busy bits
    tag_reg       <= tag_next;
    elem_reg      <= elem_next;
    cause_reg     <= cause_next;
    slot_info_reg <= slot_info_next;
    for (t = 0; t < NTAGS; t = t + 1) begin
      info_reg[t] <= info_next[t];
    end
  end

endmodule
