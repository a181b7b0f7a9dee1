// Piece placement of element-list lines
//
// We place a list line's pieces four at a time. In each cycle we take the
// register of the first unwritten piece of the current group and write every
// piece of the group that goes to the same register, so a group costs one
// cycle per register it touches. The line is done when its last group is.
`include "ojv_defs.vh"

module ojv_wb_list #(
    parameter VLEN = 512
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire step,

    input wire [      VLEN-1:0] line_data,
    input wire [`OJV_PCS_W-1:0] pieces,

    output wire              w_any,
    output wire [       2:0] w_rel,
    output wire [  VLEN-1:0] w_data,
    output wire [VLEN/8-1:0] w_be,
    output wire              last
);

  localparam VLENB = VLEN / 8;
  localparam OFF_W = $clog2(VLENB);
  localparam PC_W = `OJV_PC_W;
  localparam GROUP = 4;
  localparam GROUPS = `OJV_PIECES / GROUP;
  localparam GRP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam REL_W = 3;

  reg     [GRP_W-1:0] grp_reg;
  reg     [GRP_W-1:0] grp_next;
  reg     [GROUP-1:0] written_reg;
  reg     [GROUP-1:0] written_next;

  reg     [ PC_W-1:0] piece        [0:GROUP-1];
  reg     [GROUP-1:0] open;
  reg     [GROUP-1:0] sel;
  reg     [REL_W-1:0] target;
  reg                 found;
  reg                 more;
  wire                group_done;

  integer             k;
  integer             j;

  // Pieces of the current group, and whether the next group has any
  always @* begin
    more = 1'b0;
    for (k = 0; k < GROUP; k = k + 1) begin
      piece[k] = {PC_W{1'b0}};
    end
    for (j = 0; j < GROUPS; j = j + 1) begin
      if (grp_reg == j[GRP_W-1:0]) begin
        for (k = 0; k < GROUP; k = k + 1) begin
          piece[k] = pieces[(j*GROUP+k)*PC_W+:PC_W];
        end
        if (j < GROUPS - 1) begin
          more = pieces[(j+1)*GROUP*PC_W+`OJV_PC_VALID];
        end
      end
    end
  end

  // Target register and the pieces that go with it
  always @* begin
    found  = 1'b0;
    target = {REL_W{1'b0}};
    for (k = 0; k < GROUP; k = k + 1) begin
      open[k] = piece[k][`OJV_PC_VALID] && !written_reg[k];
    end
    for (k = GROUP - 1; k >= 0; k = k - 1) begin
      if (open[k]) begin
        found  = 1'b1;
        target = piece[k][`OJV_PC_REL];
      end
    end
    for (k = 0; k < GROUP; k = k + 1) begin
      sel[k] = open[k] && (piece[k][`OJV_PC_REL] == target);
    end
  end

  assign group_done = ((open & ~sel) == {GROUP{1'b0}});
  assign last = group_done && !more;
  assign w_any = found;
  assign w_rel = target;

  // Line bytes OFF onward go to register bytes RBY onward. We rotate all four
  // pieces whether they are selected or not, which keeps the rotators off
  // the selection path.
  wire [VLEN-1:0] rot_data[0:GROUP-1];
  wire [VLENB-1:0] span[0:GROUP-1];
  wire [2*VLEN-1:0] rot_wide[0:GROUP-1];
  wire [VLENB+7:0] span_wide[0:GROUP-1];

  genvar g;
  genvar b;
  generate
    for (g = 0; g < GROUP; g = g + 1) begin : g_piece
      wire [OFF_W-1:0] shift;
      wire [      7:0] len_mask;
      assign shift = piece[g][`OJV_PC_OFF] - piece[g][`OJV_PC_RBY];
      assign rot_wide[g] = {line_data, line_data} >> {shift, 3'b000};
      assign rot_data[g] = rot_wide[g][VLEN-1:0];
      assign len_mask = 8'hFF >> (3'd7 - piece[g][`OJV_PC_LEN]);
      assign span_wide[g] = {{VLENB{1'b0}}, len_mask} << piece[g][`OJV_PC_RBY];
      assign span[g] = sel[g] ? span_wide[g][VLENB-1:0] : {VLENB{1'b0}};
    end

    for (b = 0; b < VLENB; b = b + 1) begin : g_byte
      assign w_be[b] = span[0][b] | span[1][b] | span[2][b] | span[3][b];
      assign w_data[8*b+:8] = ({8{span[0][b]}} & rot_data[0][8*b+:8]) |
          ({8{span[1][b]}} & rot_data[1][8*b+:8]) | ({8{span[2][b]}} & rot_data[2][8*b+:8]) |
          ({8{span[3][b]}} & rot_data[3][8*b+:8]);
    end
  endgenerate

  // Group walk
  always @* begin
    grp_next     = grp_reg;
    written_next = written_reg;
    if (step) begin
      if (group_done) begin
        grp_next     = grp_reg + 1'b1;
        written_next = {GROUP{1'b0}};
      end else begin
        written_next = written_reg | sel;
      end
    end
    if (start) begin
      grp_next     = {GRP_W{1'b0}};
      written_next = {GROUP{1'b0}};
    end
  end

  // The upper halves of the rotators and spans only feed the lower ones
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok;
  assign unused_ok = (|rot_wide[0][2*VLEN-1:VLEN]) ^ (|rot_wide[1][2*VLEN-1:VLEN]) ^
      (|rot_wide[2][2*VLEN-1:VLEN]) ^ (|rot_wide[3][2*VLEN-1:VLEN]) ^
      (|span_wide[0][VLENB+7:VLENB]) ^ (|span_wide[1][VLENB+7:VLENB]) ^
      (|span_wide[2][VLENB+7:VLENB]) ^ (|span_wide[3][VLENB+7:VLENB]);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      grp_reg     <= {GRP_W{1'b0}};
      written_reg <= {GROUP{1'b0}};
    end else begin
      grp_reg     <= grp_next;
      written_reg <= written_next;
    end
  end

endmodule
