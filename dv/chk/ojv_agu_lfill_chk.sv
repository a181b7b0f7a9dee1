// Bound checker of ojv_agu_lfill

`include "ojv_defs.vh"
module ojv_agu_lfill_chk #(
    parameter VLEN = 512
) (
    input wire clk,
    input wire rst_n,

    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    input wire lf_valid,
    input wire lf_ready,

    input wire                   fl_valid,
    input wire                   fl_ready,
    input wire [ `OJV_TAG_W-1:0] fl_tag,
    input wire [`OJV_PREG_W-1:0] fl_reg,
    input wire [     VLEN/8-1:0] fl_bmask,
    input wire                   busy
);

  wire fl_killed = kill_valid && kill_mask[fl_tag];

  a_lf_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !lf_ready);

  a_fl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fl_valid && !fl_ready && !fl_killed |=> fl_valid && $stable(
      {fl_tag, fl_reg, fl_bmask}
  ));

  a_fl_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid |-> fl_bmask != '0);

  a_fl_busy :
  assert property (@(posedge clk) disable iff (!rst_n) fl_valid |-> busy);

  c_fill_wait :
  cover property (@(posedge clk) disable iff (!rst_n) fl_valid && !fl_ready);

  c_take :
  cover property (@(posedge clk) disable iff (!rst_n) lf_valid && lf_ready);

endmodule

bind ojv_agu_lfill ojv_agu_lfill_chk #(
    .VLEN(VLEN)
) u_agu_lfill_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .kill_valid(kill_valid),
    .kill_mask (kill_mask),
    .lf_valid  (lf_valid),
    .lf_ready  (lf_ready),
    .fl_valid  (fl_valid),
    .fl_ready  (fl_ready),
    .fl_tag    (fl_tag),
    .fl_reg    (fl_reg),
    .fl_bmask  (fl_bmask),
    .busy      (busy)
);
