// (72,64) SECDED check-bit encoder (Hsiao code, table in ojv_secded_cols.vh)
`include "ojv_defs.vh"

module ojv_secded_enc (
    input  wire [`OJV_GRAN_W-1:0] data,
    output wire [ `OJV_CHK_W-1:0] check
);

  `include "ojv_secded_cols.vh"

  localparam [`OJV_GRAN_W*`OJV_CHK_W-1:0] COLUMNS = secded_columns(1'b0);

  reg     [`OJV_CHK_W-1:0] parity;
  integer                  bit_idx;

  always @* begin
    parity = {`OJV_CHK_W{1'b0}};
    for (bit_idx = 0; bit_idx < `OJV_GRAN_W; bit_idx = bit_idx + 1) begin
      if (data[bit_idx]) begin
        parity = parity ^ COLUMNS[bit_idx*`OJV_CHK_W+:`OJV_CHK_W];
      end
    end
  end

  assign check = parity;

endmodule
