// Line coalescer of the AGU element engine

`include "ojv_defs.vh"
module ojv_agu_coal #(
    parameter VLEN    = 512,
    parameter NUM_OPS = 8
) (
    input wire clk,
    input wire rst_n,

    // Kill
    input wire                     kill_valid,
    input wire [      NUM_OPS-1:0] kill_ent,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    // Piece stream from the element engine
    input  wire                                    ps_valid,
    output wire                                    ps_ready,
    input  wire [             $clog2(NUM_OPS)-1:0] ps_ent,
    input  wire [                  `OJV_TAG_W-1:0] ps_tag,
    input  wire [                             1:0] ps_kind,
    input  wire                                    ps_fof,
    input  wire                                    ps_ord,
    input  wire                                    ps_window,
    input  wire [                 `OJV_PREG_W-1:0] ps_reg,
    input  wire                                    ps_last,
    input  wire [                             3:0] ps_pvalid,
    input  wire [4*(`OJV_VA_W-$clog2(VLEN/8))-1:0] ps_line,
    input  wire [                 4*`OJV_PC_W-1:0] ps_piece,

    // Line stream
    output wire                       lq_valid,
    input  wire                       lq_ready,
    output wire [                1:0] lq_kind,
    output wire                       lq_last,
    output wire [$clog2(NUM_OPS)-1:0] lq_ent,
    output wire [     `OJV_TAG_W-1:0] lq_tag,
    output wire                       lq_fof,
    output wire [      `OJV_VA_W-1:0] lq_va,
    output wire [         VLEN/8-1:0] lq_bmask,
    output wire [    `OJV_ELEM_W-1:0] lq_elem,
    output wire [    `OJV_PREG_W-1:0] lq_reg,
    output wire                       lq_list,
    output wire                       lq_ord,
    output wire [     `OJV_PCS_W-1:0] lq_pieces,

    // Items of a pass are still held
    output wire busy
);

  assign ps_ready  = 1'b0;
  assign lq_valid  = 1'b0;
  assign lq_kind   = 2'd0;
  assign lq_last   = 1'b0;
  assign lq_ent    = {$clog2(NUM_OPS) {1'b0}};
  assign lq_tag    = {`OJV_TAG_W{1'b0}};
  assign lq_fof    = 1'b0;
  assign lq_va     = {`OJV_VA_W{1'b0}};
  assign lq_bmask  = {(VLEN / 8) {1'b0}};
  assign lq_elem   = {`OJV_ELEM_W{1'b0}};
  assign lq_reg    = {`OJV_PREG_W{1'b0}};
  assign lq_list   = 1'b0;
  assign lq_ord    = 1'b0;
  assign lq_pieces = {`OJV_PCS_W{1'b0}};
  assign busy      = 1'b0;

endmodule
