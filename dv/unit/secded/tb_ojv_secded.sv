// SECDED codec: every single-bit flip of 72 is corrected, double flips are flagged
module tb_ojv_secded;

  logic [63:0] data;
  logic [ 7:0] check;
  logic [63:0] data_bad;
  logic [ 7:0] check_bad;
  logic [63:0] data_out;
  logic        corrected;
  logic        uncorrectable;

  int          passed = 0;
  int          failed = 0;

  ojv_secded_enc u_enc (
      .data (data),
      .check(check)
  );

  ojv_secded_dec u_dec (
      .data         (data_bad),
      .check        (check_bad),
      .data_out     (data_out),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  // Independent parity: every data bit reaches an odd number of check bits
  // (3 or 5), and no two data bits share a check-bit set.
  task automatic columns_ok(output bit ok);
    logic [7:0] seen[$];
    ok = 1;
    for (int i = 0; i < 64; i++) begin
      logic [63:0] one = 64'd1 << i;
      logic [ 7:0] col;
      data = one;
      #1;
      col = check;
      if (!($countones(col) inside {3, 5})) ok = 0;
      foreach (seen[k]) if (seen[k] == col) ok = 0;
      seen.push_back(col);
    end
  endtask

  task automatic expect_result(string what, logic [63:0] want, bit want_ce, bit want_ue);
    #1;
    if ((want_ue || data_out == want) && corrected == want_ce && uncorrectable == want_ue) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10)
        $display("FAIL %s data=%h out=%h ce=%0b ue=%0b", what, want, data_out, corrected,
                 uncorrectable);
    end
  endtask

  initial begin
    bit table_ok;
    columns_ok(table_ok);
    if (table_ok) passed++;
    else begin
      failed++;
      $display("FAIL column table");
    end
    for (int round = 0; round < 400; round++) begin
      data = {$urandom, $urandom};
      if (round == 0) data = '0;
      if (round == 1) data = '1;
      #1;

      // clean word
      data_bad  = data;
      check_bad = check;
      expect_result("clean", data, 0, 0);

      // every single flip
      for (int b = 0; b < 72; b++) begin
        {check_bad, data_bad} = {check, data} ^ (72'd1 << b);
        expect_result($sformatf("single %0d", b), data, 1, 0);
      end

      // random double flips
      for (int k = 0; k < 40; k++) begin
        automatic int b0 = $urandom_range(0, 71);
        automatic int b1 = $urandom_range(0, 70);
        if (b1 >= b0) b1++;
        {check_bad, data_bad} = {check, data} ^ (72'd1 << b0) ^ (72'd1 << b1);
        expect_result($sformatf("double %0d %0d", b0, b1), data, 0, 1);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
