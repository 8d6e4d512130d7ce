`include "pg_defs.vh"

module secded_unit_tb;

  localparam int DataWidth = 32;
  localparam int CheckWidth = `PG_ECC_W;
  localparam int WordWidth = `PG_DTCM_WORD_W;
  localparam int RandomWords = 48;

  logic [DataWidth-1:0] enc_data;
  logic [CheckWidth-1:0] enc_check;
  logic [WordWidth-1:0] dec_codeword;
  logic [DataWidth-1:0] dec_data;
  logic dec_corrected;
  logic dec_uncorrectable;

  pg_secded_enc u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  pg_secded_dec u_dec (
      .codeword     (dec_codeword),
      .data         (dec_data),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable)
  );

  // reference columns: row triples in lexicographic order, less three that balance the rows
  logic [CheckWidth-1:0] column[WordWidth];
  int checks;
  int failures;

  function automatic bit excluded(int a, int b, int c);
    return (a == 0 && b == 1 && c == 2) || (a == 3 && b == 4 && c == 5) ||
        (a == 0 && b == 5 && c == 6);
  endfunction

  task automatic build_columns();
    int next;
    next = 0;
    for (int a = 0; a < CheckWidth; a++) begin
      for (int b = a + 1; b < CheckWidth; b++) begin
        for (int c = b + 1; c < CheckWidth; c++) begin
          if (!excluded(a, b, c)) begin
            if (next < DataWidth)
              column[next] = (CheckWidth'(1) << a) | (CheckWidth'(1) << b) | (CheckWidth'(1) << c);
            next++;
          end
        end
      end
    end
    if (next != DataWidth) $fatal(1, "reference matrix has %0d data columns", next);
    for (int r = 0; r < CheckWidth; r++) column[DataWidth+r] = CheckWidth'(1) << r;
  endtask

  function automatic logic [CheckWidth-1:0] reference_check(logic [DataWidth-1:0] data);
    logic [CheckWidth-1:0] check;
    check = '0;
    for (int i = 0; i < DataWidth; i++) if (data[i]) check ^= column[i];
    return check;
  endfunction

  function automatic logic [WordWidth-1:0] reference_codeword(logic [DataWidth-1:0] data);
    return {reference_check(data), data};
  endfunction

  task automatic expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      if (failures <= 20) $error("%s", what);
    end
  endtask

  task automatic check_matrix();
    int row_weight;
    for (int i = 0; i < WordWidth; i++) begin
      expect_true($countones(column[i]) % 2 == 1, $sformatf("column %0d has even weight", i));
      for (int j = 0; j < i; j++)
      expect_true(column[i] != column[j], $sformatf("columns %0d and %0d are equal", i, j));
    end
    for (int r = 0; r < CheckWidth; r++) begin
      row_weight = 0;
      for (int i = 0; i < DataWidth; i++) row_weight += column[i][r];
      expect_true(row_weight == 13 || row_weight == 14, $sformatf(
                  "row %0d has weight %0d", r, row_weight));
    end
  endtask

  task automatic check_word(logic [DataWidth-1:0] data);
    logic [WordWidth-1:0] clean;
    logic [WordWidth-1:0] flipped;

    // encoder
    enc_data = data;
    #1;
    expect_true(enc_check === reference_check(data), $sformatf(
                "encode %08h: check %02h, expected %02h", data, enc_check, reference_check(data)));
    clean = reference_codeword(data);

    // no error
    dec_codeword = clean;
    #1;
    expect_true(dec_data === data && !dec_corrected && !dec_uncorrectable, $sformatf(
                "clean %010h: data %08h corrected %b uncorrectable %b",
                clean,
                dec_data,
                dec_corrected,
                dec_uncorrectable
                ));

    // every single-bit error
    for (int i = 0; i < WordWidth; i++) begin
      flipped = clean ^ (WordWidth'(1) << i);
      dec_codeword = flipped;
      #1;
      expect_true(dec_data === data && dec_corrected && !dec_uncorrectable, $sformatf(
                  "single bit %0d on %08h: data %08h corrected %b uncorrectable %b",
                  i,
                  data,
                  dec_data,
                  dec_corrected,
                  dec_uncorrectable
                  ));
    end

    // every double-bit error returns the raw data
    for (int i = 0; i < WordWidth; i++) begin
      for (int j = 0; j < i; j++) begin
        flipped = clean ^ (WordWidth'(1) << i) ^ (WordWidth'(1) << j);
        dec_codeword = flipped;
        #1;
        expect_true(dec_data === flipped[DataWidth-1:0] && !dec_corrected && dec_uncorrectable,
                    $sformatf(
                    "double bits %0d,%0d on %08h: data %08h corrected %b uncorrectable %b",
                    i,
                    j,
                    data,
                    dec_data,
                    dec_corrected,
                    dec_uncorrectable
                    ));
      end
    end
  endtask

  initial begin
    logic [DataWidth-1:0] data;
    checks   = 0;
    failures = 0;
    build_columns();
    check_matrix();

    check_word('0);
    check_word('1);
    check_word(32'hAAAA_AAAA);
    check_word(32'h5555_5555);
    for (int i = 0; i < DataWidth; i++) check_word(DataWidth'(1) << i);
    for (int i = 0; i < RandomWords; i++) begin
      data = $urandom;
      check_word(data);
    end

    $display("secded: %0d checks, %0d failures", checks, failures);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) $error("secded unit test failed");
    $finish;
  end

endmodule
