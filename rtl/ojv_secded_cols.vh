// Hsiao (72,64) column table, included inside the SECDED encoder and decoder
//
// Data bit i gets the i-th odd-weight column: the 56 weight-3 columns in
// ascending order, then the first eight weight-5 columns.
function automatic [64*8-1:0] secded_columns;
  // Verilog-2005 constant functions need an input
  /* verilator lint_off UNUSEDSIGNAL */
  input dummy;
  /* verilator lint_on UNUSEDSIGNAL */
  integer value;
  integer weight;
  integer slot;
  integer bit_idx;
  begin
    secded_columns = {64 * 8{1'b0}};
    slot = 0;
    for (value = 0; value < 256; value = value + 1) begin
      weight = 0;
      for (bit_idx = 0; bit_idx < 8; bit_idx = bit_idx + 1) begin
        weight = weight + ((value >> bit_idx) & 1);
      end
      if (weight == 3) begin
        secded_columns[slot*8+:8] = value[7:0];
        slot = slot + 1;
      end
    end
    for (value = 0; value < 256; value = value + 1) begin
      weight = 0;
      for (bit_idx = 0; bit_idx < 8; bit_idx = bit_idx + 1) begin
        weight = weight + ((value >> bit_idx) & 1);
      end
      if ((weight == 5) && (slot < 64)) begin
        secded_columns[slot*8+:8] = value[7:0];
        slot = slot + 1;
      end
    end
  end
endfunction
