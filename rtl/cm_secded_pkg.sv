package cm_secded_pkg;

  localparam int unsigned SECDED_DATA_W = 64;
  localparam int unsigned SECDED_CHECK_W = 8;
  localparam int unsigned SECDED_WORDS = 4;
  localparam int unsigned SECDED_BEAT_W = SECDED_DATA_W * SECDED_WORDS;
  localparam int unsigned SECDED_BEAT_CHECK_W = SECDED_CHECK_W * SECDED_WORDS;

  typedef logic [SECDED_CHECK_W-1:0] cm_syndrome_t;

  // hsiao columns of data bits 63..0: the 56 weight-3 patterns, then rotations of 8'h1f
  // verilog_format: off
  localparam cm_syndrome_t [SECDED_DATA_W-1:0] SECDED_COLUMNS = {
    8'h8f, 8'hc7, 8'he3, 8'hf1, 8'hf8, 8'h7c, 8'h3e, 8'h1f,
    8'he0, 8'hd0, 8'hb0, 8'h70, 8'hc8, 8'ha8, 8'h68, 8'h98,
    8'h58, 8'h38, 8'hc4, 8'ha4, 8'h64, 8'h94, 8'h54, 8'h34,
    8'h8c, 8'h4c, 8'h2c, 8'h1c, 8'hc2, 8'ha2, 8'h62, 8'h92,
    8'h52, 8'h32, 8'h8a, 8'h4a, 8'h2a, 8'h1a, 8'h86, 8'h46,
    8'h26, 8'h16, 8'h0e, 8'hc1, 8'ha1, 8'h61, 8'h91, 8'h51,
    8'h31, 8'h89, 8'h49, 8'h29, 8'h19, 8'h85, 8'h45, 8'h25,
    8'h15, 8'h0d, 8'h83, 8'h43, 8'h23, 8'h13, 8'h0b, 8'h07
  };
  // verilog_format: on

  // poisoned words store the check bits XOR this weight-7 pattern. No column has weight 7, and one
  // more flipped bit leaves an even nonzero syndrome, so poison never decodes as clean or correctable.
  localparam cm_syndrome_t SECDED_POISON = 8'hfe;

  // data bits covered by each check bit, the rows of the column table
  function automatic logic [SECDED_CHECK_W-1:0][SECDED_DATA_W-1:0] secded_rows();
    logic [SECDED_CHECK_W-1:0][SECDED_DATA_W-1:0] rows;
    rows = '0;
    for (int unsigned column = 0; column < SECDED_DATA_W; column++) begin
      for (int unsigned row = 0; row < SECDED_CHECK_W; row++) begin
        rows[row][column] = SECDED_COLUMNS[column][row];
      end
    end
    return rows;
  endfunction

  localparam logic [SECDED_CHECK_W-1:0][SECDED_DATA_W-1:0] SECDED_ROWS = secded_rows();

  // table sanity, checked at elaboration
  function automatic logic secded_table_ok();
    logic ok;
    ok = ($countones(SECDED_POISON) % 2 == 1) && ($countones(SECDED_POISON) > 1);
    for (int unsigned column = 0; column < SECDED_DATA_W; column++) begin
      ok = ok && ($countones(SECDED_COLUMNS[column]) % 2 == 1);
      ok = ok && ($countones(SECDED_COLUMNS[column]) > 1);
      ok = ok && (SECDED_COLUMNS[column] != SECDED_POISON);
      for (int unsigned other = column + 1; other < SECDED_DATA_W; other++) begin
        ok = ok && (SECDED_COLUMNS[column] != SECDED_COLUMNS[other]);
      end
    end
    return ok;
  endfunction

endpackage
