// Uncorrectable granules of a load line: trap element and bytes to keep
//
// A bad granule makes its bytes bad. We bind the trap to the lowest active
// element that has a bad byte and keep only the bytes of lower elements, so
// nothing at or above the trap element is written from this line. On a
// contiguous line the element of line byte k is found from its op byte
// offset (64 + k - rot) shifted right by EEW, relative to the line's first
// active byte, whose element the descriptor gives. On a list line the pieces
// carry their elements, in ascending order.
`include "ojv_defs.vh"

module ojv_wb_dbe #(
    parameter VLEN = 512
) (
    input wire [VLEN/`OJV_GRAN_W-1:0] bad,
    input wire [          VLEN/8-1:0] bmask,
    input wire [  $clog2(VLEN/8)-1:0] rot,
    input wire [                 1:0] eew,
    input wire [     `OJV_ELEM_W-1:0] elem,
    input wire                        list,
    input wire [      `OJV_PCS_W-1:0] pieces,

    output wire                   dbe,
    output wire [`OJV_ELEM_W-1:0] dbe_elem,
    output wire [     VLEN/8-1:0] keep_bmask,
    output wire [ `OJV_PCS_W-1:0] keep_pieces
);

  localparam VLENB = VLEN / 8;
  localparam ROT_W = $clog2(VLENB);
  localparam GRANB = `OJV_GRAN_W / 8;
  localparam ELEM_W = `OJV_ELEM_W;
  localparam PC_W = `OJV_PC_W;
  localparam NPC = `OJV_PIECES;

  wire    [     VLENB-1:0] bad_bytes;
  wire    [     VLENB-1:0] bad_active;

  reg     [     ROT_W-1:0] first_bad;
  reg     [     ROT_W-1:0] first_active;
  wire    [       ROT_W:0] offset_bad;
  wire    [       ROT_W:0] offset_first;
  wire    [       ROT_W:0] elem_bad_rel;
  wire    [       ROT_W:0] elem_first_rel;
  wire    [       ROT_W:0] start_bad;
  wire    [       ROT_W:0] start_sum;
  wire    [     ROT_W-1:0] keep_below;
  wire                     contig_dbe;
  wire    [    ELEM_W-1:0] contig_elem;

  reg     [      PC_W-1:0] piece          [0:NPC-1];
  reg     [       NPC-1:0] piece_hit;
  reg     [    ELEM_W-1:0] list_elem;
  reg     [`OJV_PCS_W-1:0] list_keep;
  wire                     list_dbe;

  integer                  k;

  genvar b;
  generate
    for (b = 0; b < VLENB; b = b + 1) begin : g_byte
      assign bad_bytes[b] = bad[b/GRANB];
    end
  endgenerate

  // Contiguous line
  assign bad_active = bmask & bad_bytes;
  assign contig_dbe = |bad_active;

  always @* begin
    first_bad    = {ROT_W{1'b0}};
    first_active = {ROT_W{1'b0}};
    for (k = VLENB - 1; k >= 0; k = k - 1) begin
      if (bad_active[k]) first_bad = k[ROT_W-1:0];
      if (bmask[k]) first_active = k[ROT_W-1:0];
    end
  end

  assign offset_bad = {1'b1, first_bad} - {1'b0, rot};
  assign offset_first = {1'b1, first_active} - {1'b0, rot};
  assign elem_bad_rel = offset_bad >> eew;
  assign elem_first_rel = offset_first >> eew;
  assign contig_elem = elem + {{(ELEM_W - ROT_W - 1) {1'b0}}, elem_bad_rel} -
      {{(ELEM_W - ROT_W - 1) {1'b0}}, elem_first_rel};

  // First line byte of the trapping element, or 0 when it starts in an
  // earlier line
  assign start_bad = elem_bad_rel << eew;
  assign start_sum = start_bad + {1'b0, rot};
  assign keep_below = start_sum[ROT_W] ? start_sum[ROT_W-1:0] : {ROT_W{1'b0}};

  // List line
  always @* begin
    for (k = 0; k < NPC; k = k + 1) begin
      piece[k] = pieces[k*PC_W+:PC_W];
    end
  end

  wire [VLENB+7:0] span_wide[0:NPC-1];
  wire [      7:0] len_mask [0:NPC-1];

  genvar p;
  generate
    for (p = 0; p < NPC; p = p + 1) begin : g_piece
      assign len_mask[p]  = 8'hFF >> (3'd7 - piece[p][`OJV_PC_LEN]);
      assign span_wide[p] = {{VLENB{1'b0}}, len_mask[p]} << piece[p][`OJV_PC_OFF];
    end
  endgenerate

  always @* begin
    for (k = 0; k < NPC; k = k + 1) begin
      piece_hit[k] = piece[k][`OJV_PC_VALID] && |(span_wide[k][VLENB-1:0] & bad_bytes);
    end
    list_elem = {ELEM_W{1'b0}};
    for (k = NPC - 1; k >= 0; k = k - 1) begin
      if (piece_hit[k]) list_elem = piece[k][`OJV_PC_ELEM];
    end
    for (k = 0; k < NPC; k = k + 1) begin
      list_keep[k*PC_W+:PC_W] = (list_dbe && (piece[k][`OJV_PC_ELEM] >= list_elem)) ?
          {PC_W{1'b0}} : piece[k];
    end
  end

  assign list_dbe = |piece_hit;

  assign dbe = list ? list_dbe : contig_dbe;
  assign dbe_elem = list ? list_elem : contig_elem;
  assign keep_bmask = (!list && contig_dbe) ? (bmask & ~({VLENB{1'b1}} << keep_below)) : bmask;
  assign keep_pieces = list ? list_keep : pieces;

  // The span tops past the line end are never set by a legal piece
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok;
  assign unused_ok = (|span_wide[0][VLENB+7:VLENB]) ^ (|span_wide[1][VLENB+7:VLENB]) ^
      (|span_wide[2][VLENB+7:VLENB]) ^ (|span_wide[3][VLENB+7:VLENB]) ^
      (|span_wide[4][VLENB+7:VLENB]) ^ (|span_wide[5][VLENB+7:VLENB]) ^
      (|span_wide[6][VLENB+7:VLENB]) ^ (|span_wide[7][VLENB+7:VLENB]);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
