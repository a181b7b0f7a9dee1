// Agnostic fills of list loads

`include "ojv_defs.vh"
module ojv_agu_lfill #(
    parameter VLEN = 512
) (
    input wire clk,
    input wire rst_n,

    // Kill
    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    // Op of a load pass and its mask register
    input  wire                 lf_valid,
    output wire                 lf_ready,
    input  wire [`OJV_OP_W-1:0] lf_rec,
    input  wire [     VLEN-1:0] lf_mask,

    // Fills to wb
    output wire                   fl_valid,
    input  wire                   fl_ready,
    output wire [ `OJV_TAG_W-1:0] fl_tag,
    output wire [`OJV_PREG_W-1:0] fl_reg,
    output wire [     VLEN/8-1:0] fl_bmask,

    // Fills of the op are still to be taken
    output wire busy
);

  assign lf_ready = 1'b0;
  assign fl_valid = 1'b0;
  assign fl_tag   = {`OJV_TAG_W{1'b0}};
  assign fl_reg   = {`OJV_PREG_W{1'b0}};
  assign fl_bmask = {(VLEN / 8) {1'b0}};
  assign busy     = 1'b0;

endmodule
