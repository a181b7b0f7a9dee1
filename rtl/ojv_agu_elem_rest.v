// Destination restore of a trapped indexed load
//
// We take one request from wb, read the old destination registers VDOLD + r
// through port A one at a time and send each back as a restore fill with the
// bytes of field elements at and above the trap element. Traps are rare, so
// the next read waits until the previous fill has been taken.

`include "ojv_defs.vh"
module ojv_agu_elem_rest #(
    parameter VLEN = 512
) (
    input wire clk,
    input wire rst_n,

    input wire                     kill_valid,
    input wire [`OJV_NUM_TAGS-1:0] kill_mask,

    // Start permission from the AGU top (no pass in flight)
    input wire start_ok,

    // Request from wb
    input  wire                   rs_req_valid,
    output wire                   rs_req_ready,
    input  wire [ `OJV_TAG_W-1:0] rs_req_tag,
    input  wire [`OJV_ELEM_W-1:0] rs_req_elem,
    input  wire [`OJV_PREG_W-1:0] rs_req_vd,
    input  wire [`OJV_PREG_W-1:0] rs_req_vdold,
    input  wire [            1:0] rs_req_eew,
    input  wire [            1:0] rs_req_demul,
    input  wire [            3:0] rs_req_nregs,

    // Old registers through the port-A arbiter
    output wire                   pa_req_valid,
    output wire [`OJV_PREG_W-1:0] pa_req_reg,
    input  wire                   pa_req_grant,
    input  wire [       VLEN-1:0] pa_rsp_data,

    // Restore fills
    output wire                   fl_valid,
    input  wire                   fl_ready,
    output wire [ `OJV_TAG_W-1:0] fl_tag,
    output wire [`OJV_PREG_W-1:0] fl_reg,
    output wire [     VLEN/8-1:0] fl_bmask,
    output wire [       VLEN-1:0] fl_data,

    output wire busy
);

  localparam VLENB = VLEN / 8;
  localparam LOGB = $clog2(VLENB);
  localparam ELEM_W = `OJV_ELEM_W;
  localparam PREG_W = `OJV_PREG_W;
  localparam TAG_W = `OJV_TAG_W;
  localparam OFF_W = ELEM_W + 5;

  // Request state
  reg               busy_reg;
  reg               busy_next;
  reg               wait_reg;
  reg               wait_next;
  reg  [       1:0] pipe_reg;
  reg  [       1:0] pipe_next;
  reg  [       3:0] sent_reg;
  reg  [       3:0] sent_next;
  reg               fill_valid_reg;
  reg               fill_valid_next;
  reg  [ TAG_W-1:0] tag_reg;
  reg  [ TAG_W-1:0] tag_next;
  reg  [ELEM_W-1:0] elem_reg;
  reg  [ELEM_W-1:0] elem_next;
  reg  [PREG_W-1:0] vd_reg;
  reg  [PREG_W-1:0] vd_next;
  reg  [PREG_W-1:0] vdold_reg;
  reg  [PREG_W-1:0] vdold_next;
  reg  [       1:0] eew_reg;
  reg  [       1:0] eew_next;
  reg  [       1:0] demul_reg;
  reg  [       1:0] demul_next;
  reg  [       3:0] nregs_reg;
  reg  [       3:0] nregs_next;
  reg  [PREG_W-1:0] fill_reg_reg;
  reg  [PREG_W-1:0] fill_reg_next;
  reg  [ VLENB-1:0] fill_bmask_reg;
  reg  [ VLENB-1:0] fill_bmask_next;
  reg  [  VLEN-1:0] fill_data_reg;
  reg  [  VLEN-1:0] fill_data_next;

  wire              killed;
  wire              accept;
  wire              read_fire;
  wire              fill_fire;

  assign killed = busy_reg & kill_valid & kill_mask[tag_reg];
  assign accept = rst_n & start_ok & ~busy_reg & ~(|pipe_reg) & rs_req_valid &
      ~(kill_valid & kill_mask[rs_req_tag]);
  assign rs_req_ready = accept;

  // One read in flight, issued once the previous fill has gone
  assign pa_req_valid = busy_reg & ~killed & ~wait_reg & (sent_reg != nregs_reg);
  assign pa_req_reg = vdold_reg + {3'b000, sent_reg};
  assign read_fire = pa_req_valid & pa_req_grant;
  assign fill_fire = fill_valid_reg & fl_ready;

  // Bytes at and above the trap element in register VD + r of the read
  reg  [OFF_W-1:0] start_byte;
  reg  [VLENB-1:0] bmask;
  wire [      2:0] part;
  wire [      2:0] r_last;

  assign r_last = sent_reg[2:0] - 3'd1;
  assign part   = r_last & ((3'd1 << demul_reg) - 3'd1);

  always @* begin
    start_byte = ({5'b00000, elem_reg} << eew_reg) - ({{(OFF_W - 3) {1'b0}}, part} << LOGB);
    if (start_byte[OFF_W-1]) begin
      bmask = {VLENB{1'b1}};
    end else if (start_byte >= VLENB) begin
      bmask = {VLENB{1'b0}};
    end else begin
      bmask = {VLENB{1'b1}} << start_byte[LOGB-1:0];
    end
  end

  always @* begin
    busy_next = busy_reg & ~killed;
    wait_next = wait_reg;
    pipe_next = {pipe_reg[0], read_fire};
    sent_next = sent_reg;
    fill_valid_next = fill_valid_reg & ~fl_ready & ~killed;
    tag_next = tag_reg;
    elem_next = elem_reg;
    vd_next = vd_reg;
    vdold_next = vdold_reg;
    eew_next = eew_reg;
    demul_next = demul_reg;
    nregs_next = nregs_reg;
    fill_reg_next = fill_reg_reg;
    fill_bmask_next = fill_bmask_reg;
    fill_data_next = fill_data_reg;

    if (read_fire) begin
      wait_next = 1'b1;
      sent_next = sent_reg + 1'b1;
    end
    if (pipe_reg[1] && busy_reg && !killed) begin
      fill_valid_next = 1'b1;
      fill_reg_next   = vd_reg + {4'b0000, r_last};
      fill_bmask_next = bmask;
      fill_data_next  = pa_rsp_data;
    end
    if (fill_fire) begin
      wait_next = 1'b0;
      if (sent_reg == nregs_reg) begin
        busy_next = 1'b0;
      end
    end
    if (killed) begin
      wait_next = 1'b0;
    end
    if (accept) begin
      busy_next  = 1'b1;
      wait_next  = 1'b0;
      sent_next  = 4'd0;
      tag_next   = rs_req_tag;
      elem_next  = rs_req_elem;
      vd_next    = rs_req_vd;
      vdold_next = rs_req_vdold;
      eew_next   = rs_req_eew;
      demul_next = rs_req_demul;
      nregs_next = rs_req_nregs;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= 1'b0;
      wait_reg       <= 1'b0;
      pipe_reg       <= 2'b00;
      sent_reg       <= 4'd0;
      fill_valid_reg <= 1'b0;
    end else begin
      busy_reg       <= busy_next;
      wait_reg       <= wait_next;
      pipe_reg       <= pipe_next;
      sent_reg       <= sent_next;
      fill_valid_reg <= fill_valid_next;
    end
  end

  always @(posedge clk) begin
    tag_reg        <= tag_next;
    elem_reg       <= elem_next;
    vd_reg         <= vd_next;
    vdold_reg      <= vdold_next;
    eew_reg        <= eew_next;
    demul_reg      <= demul_next;
    nregs_reg      <= nregs_next;
    fill_reg_reg   <= fill_reg_next;
    fill_bmask_reg <= fill_bmask_next;
    fill_data_reg  <= fill_data_next;
  end

  assign fl_valid = fill_valid_reg;
  assign fl_tag   = tag_reg;
  assign fl_reg   = fill_reg_reg;
  assign fl_bmask = fill_bmask_reg;
  assign fl_data  = fill_data_reg;
  assign busy     = busy_reg | fill_valid_reg | (|pipe_reg);

endmodule
