// (72,64) SECDED decoder
//
// We recompute the check bits, and the syndrome (stored XOR recomputed)
// either is zero, names one flipped data or check bit by its column, or is
// uncorrectable. With Hsiao columns every double-bit error gives a non-zero
// syndrome of even weight, so it never matches a column and is never
// miscorrected. The decoder is purely combinational; callers register its
// outputs in their own decode stage.
`include "ojv_defs.vh"

module ojv_secded_dec (
    input  wire [`OJV_GRAN_W-1:0] data,
    input  wire [ `OJV_CHK_W-1:0] check,
    output wire [`OJV_GRAN_W-1:0] data_out,
    output wire                   corrected,
    output wire                   uncorrectable
);

  `include "ojv_secded_cols.vh"

  localparam [`OJV_GRAN_W*`OJV_CHK_W-1:0] COLUMNS = secded_columns(1'b0);

  wire    [ `OJV_CHK_W-1:0] recomputed;
  wire    [ `OJV_CHK_W-1:0] syndrome;
  reg     [`OJV_GRAN_W-1:0] flip;
  reg                       check_bit_hit;
  integer                   bit_idx;

  ojv_secded_enc u_enc (
      .data (data),
      .check(recomputed)
  );

  assign syndrome = recomputed ^ check;

  // Column match
  always @* begin
    flip = {`OJV_GRAN_W{1'b0}};
    for (bit_idx = 0; bit_idx < `OJV_GRAN_W; bit_idx = bit_idx + 1) begin
      flip[bit_idx] = (syndrome == COLUMNS[bit_idx*`OJV_CHK_W+:`OJV_CHK_W]);
    end
  end

  always @* begin
    check_bit_hit = 1'b0;
    for (bit_idx = 0; bit_idx < `OJV_CHK_W; bit_idx = bit_idx + 1) begin
      check_bit_hit = check_bit_hit | (syndrome == (8'd1 << bit_idx));
    end
  end

  assign data_out = data ^ flip;
  assign corrected = (|flip) || check_bit_hit;
  assign uncorrectable = (|syndrome) && !corrected;

endmodule
