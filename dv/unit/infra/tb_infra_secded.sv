module tb_infra_secded #(
    parameter int unsigned WORDS = 300
) (
    output logic done_o
);

  typedef logic [63:0] word_t;
  typedef logic [7:0] check_t;
  typedef logic [255:0] beat_t;
  typedef logic [31:0] beat_check_t;

  // code definition: weight-3 columns in combination order, then rotations of 8'h1f
  localparam check_t POISON = 8'hfe;

  check_t      column             [72];
  word_t       enc_data;
  logic        enc_poison;
  check_t      enc_check;
  word_t       dec_data;
  check_t      dec_check;
  word_t       dec_out;
  logic        dec_correctable;
  logic        dec_uncorrectable;
  logic        dec_poison;
  beat_t       beat_data;
  logic        beat_poison_in;
  beat_check_t beat_check;
  beat_t       beat_dec_data;
  beat_check_t beat_dec_check;
  beat_t       beat_out;
  logic        beat_correctable;
  logic        beat_uncorrectable;
  logic        beat_poison;

  cm_secded_encode u_encode (
      .data_i  (enc_data),
      .poison_i(enc_poison),
      .check_o (enc_check)
  );

  cm_secded_decode u_decode (
      .data_i         (dec_data),
      .check_i        (dec_check),
      .data_o         (dec_out),
      .correctable_o  (dec_correctable),
      .uncorrectable_o(dec_uncorrectable),
      .poison_o       (dec_poison)
  );

  cm_secded_beat_encode u_beat_encode (
      .data_i  (beat_data),
      .poison_i(beat_poison_in),
      .check_o (beat_check)
  );

  cm_secded_beat_decode u_beat_decode (
      .data_i         (beat_dec_data),
      .check_i        (beat_dec_check),
      .data_o         (beat_out),
      .correctable_o  (beat_correctable),
      .uncorrectable_o(beat_uncorrectable),
      .poison_o       (beat_poison)
  );

  // reference code
  function automatic void build_columns();
    int unsigned next;
    next = 0;
    for (int unsigned first = 0; first < 8; first++) begin
      for (int unsigned second = first + 1; second < 8; second++) begin
        for (int unsigned third = second + 1; third < 8; third++) begin
          column[next] = check_t'((1 << first) | (1 << second) | (1 << third));
          next++;
        end
      end
    end
    for (int unsigned rotation = 0; rotation < 8; rotation++) begin
      column[next] = check_t'((9'h1f << rotation) | (9'h1f >> (8 - rotation)));
      next++;
    end
    for (int unsigned check = 0; check < 8; check++) begin
      column[64+check] = check_t'(1 << check);
    end
  endfunction

  function automatic check_t reference_check(word_t data, logic poison);
    check_t check;
    check = poison ? POISON : '0;
    for (int unsigned bit_index = 0; bit_index < 64; bit_index++) begin
      if (data[bit_index]) check ^= column[bit_index];
    end
    return check;
  endfunction

  function automatic word_t random_word();
    return {$urandom, $urandom};
  endfunction

  // flip one of the 72 code bits
  function automatic void flip(inout word_t data, inout check_t check, input int unsigned position);
    if (position < 64) data[position] = !data[position];
    else check[position-64] = !check[position-64];
  endfunction

  task automatic decode_word(input word_t data, input check_t check);
    dec_data  = data;
    dec_check = check;
    #1;
  endtask

  task automatic expect_word(input string what, input word_t data, input logic correctable,
                             input logic uncorrectable, input logic poison, input logic check_data);
    if (dec_correctable != correctable || dec_uncorrectable != uncorrectable ||
        dec_poison != poison || (check_data && dec_out != data)) begin
      $fatal(1, "secded %s: data %h check %h gave %h c%0b u%0b p%0b, expected %h c%0b u%0b p%0b",
             what, dec_data, dec_check, dec_out, dec_correctable, dec_uncorrectable, dec_poison,
             data, correctable, uncorrectable, poison);
    end
  endtask

  task automatic word_tests(input word_t data, input logic all_pairs);
    word_t  bad_data;
    check_t bad_check;
    check_t clean;
    check_t poisoned;

    enc_data   = data;
    enc_poison = 1'b0;
    #1;
    clean = reference_check(data, 1'b0);
    if (enc_check != clean) $fatal(1, "secded encode %h: %h, expected %h", data, enc_check, clean);
    enc_poison = 1'b1;
    #1;
    poisoned = reference_check(data, 1'b1);
    if (enc_check != poisoned) begin
      $fatal(1, "secded poison encode %h: %h, expected %h", data, enc_check, poisoned);
    end

    decode_word(data, clean);
    expect_word("clean", data, 1'b0, 1'b0, 1'b0, 1'b1);
    decode_word(data, poisoned);
    expect_word("poison", data, 1'b0, 1'b0, 1'b1, 1'b1);

    // every single-bit error is corrected, and poison with one flip never looks correctable
    for (int unsigned position = 0; position < 72; position++) begin
      bad_data  = data;
      bad_check = clean;
      flip(bad_data, bad_check, position);
      decode_word(bad_data, bad_check);
      expect_word("single", data, 1'b1, 1'b0, 1'b0, 1'b1);

      bad_data  = data;
      bad_check = poisoned;
      flip(bad_data, bad_check, position);
      decode_word(bad_data, bad_check);
      if (dec_correctable || !(dec_uncorrectable || dec_poison)) begin
        $fatal(1, "secded poison with bit %0d flipped: c%0b u%0b p%0b", position, dec_correctable,
               dec_uncorrectable, dec_poison);
      end
    end

    // double-bit errors, all pairs or a sample
    for (int unsigned first = 0; first < 72; first++) begin
      for (int unsigned second = first + 1; second < 72; second++) begin
        if (all_pairs || $urandom_range(19) == 0) begin
          bad_data  = data;
          bad_check = clean;
          flip(bad_data, bad_check, first);
          flip(bad_data, bad_check, second);
          decode_word(bad_data, bad_check);
          expect_word("double", data, 1'b0, 1'b1, 1'b0, 1'b0);
        end
      end
    end
  endtask

  // a random code word against the reference decoder
  task automatic random_code_test();
    word_t       data;
    check_t      check;
    check_t      syndrome;
    word_t       corrected;
    logic        correctable;
    int unsigned match;

    data = random_word();
    check = check_t'($urandom);
    syndrome = reference_check(data, 1'b0) ^ check;
    corrected = data;
    correctable = 1'b0;
    match = 72;
    for (int unsigned position = 0; position < 72; position++) begin
      if (column[position] == syndrome) match = position;
    end
    if (match < 64) corrected[match] = !corrected[match];
    correctable = (match < 72);
    decode_word(data, check);
    expect_word("random", corrected, correctable,
                syndrome != '0 && !correctable && syndrome != POISON, syndrome == POISON, 1'b1);
  endtask

  task automatic beat_tests();
    beat_t       data;
    beat_t       bad_data;
    beat_check_t check;
    beat_check_t bad_check;
    beat_check_t expected;
    word_t       word;
    check_t      word_check;
    int unsigned target;

    for (int unsigned part = 0; part < 8; part++) data[part*32+:32] = $urandom;
    target = $urandom_range(3);

    for (int unsigned poison = 0; poison < 2; poison++) begin
      beat_data = data;
      beat_poison_in = poison[0];
      #1;
      for (int unsigned index = 0; index < 4; index++) begin
        expected[index*8+:8] = reference_check(data[index*64+:64], poison[0]);
      end
      if (beat_check != expected) begin
        $fatal(1, "beat encode poison %0d: %h, expected %h", poison, beat_check, expected);
      end
    end
    for (int unsigned index = 0; index < 4; index++) begin
      check[index*8+:8] = reference_check(data[index*64+:64], 1'b0);
    end

    // clean
    beat_dec_data  = data;
    beat_dec_check = check;
    #1;
    if (beat_out != data || beat_correctable || beat_uncorrectable || beat_poison) begin
      $fatal(1, "beat clean decode failed");
    end

    // one error in every word
    bad_data  = data;
    bad_check = check;
    for (int unsigned index = 0; index < 4; index++) begin
      word = bad_data[index*64+:64];
      word_check = bad_check[index*8+:8];
      flip(word, word_check, $urandom_range(71));
      bad_data[index*64+:64] = word;
      bad_check[index*8+:8]  = word_check;
    end
    beat_dec_data  = bad_data;
    beat_dec_check = bad_check;
    #1;
    if (beat_out != data || !beat_correctable || beat_uncorrectable || beat_poison) begin
      $fatal(1, "beat single errors: c%0b u%0b p%0b", beat_correctable, beat_uncorrectable,
             beat_poison);
    end

    // a double error in one word poisons the beat
    bad_data = data;
    bad_check = check;
    word = bad_data[target*64+:64];
    word_check = bad_check[target*8+:8];
    flip(word, word_check, 5);
    flip(word, word_check, 66);
    bad_data[target*64+:64] = word;
    bad_check[target*8+:8] = word_check;
    beat_dec_data = bad_data;
    beat_dec_check = bad_check;
    #1;
    if (beat_correctable || !beat_uncorrectable || !beat_poison) begin
      $fatal(1, "beat double error in word %0d: c%0b u%0b p%0b", target, beat_correctable,
             beat_uncorrectable, beat_poison);
    end

    // one poisoned word
    bad_check = check;
    bad_check[target*8+:8] = reference_check(data[target*64+:64], 1'b1);
    beat_dec_data = data;
    beat_dec_check = bad_check;
    #1;
    if (beat_out != data || beat_correctable || beat_uncorrectable || !beat_poison) begin
      $fatal(1, "beat poisoned word %0d: c%0b u%0b p%0b", target, beat_correctable,
             beat_uncorrectable, beat_poison);
    end

    // poisoned beat with one more flip stays poisoned
    bad_data = data;
    bad_check = beat_check;
    word = bad_data[target*64+:64];
    word_check = bad_check[target*8+:8];
    flip(word, word_check, $urandom_range(71));
    bad_data[target*64+:64] = word;
    bad_check[target*8+:8] = word_check;
    beat_dec_data = bad_data;
    beat_dec_check = bad_check;
    #1;
    if (beat_correctable || !beat_poison) begin
      $fatal(1, "beat poison with a flip in word %0d: c%0b u%0b p%0b", target, beat_correctable,
             beat_uncorrectable, beat_poison);
    end
  endtask

  initial begin
    done_o = 1'b0;
    enc_data = '0;
    enc_poison = 1'b0;
    dec_data = '0;
    dec_check = '0;
    beat_data = '0;
    beat_poison_in = 1'b0;
    beat_dec_data = '0;
    beat_dec_check = '0;
    build_columns();
    #1;

    word_tests('0, 1'b1);
    word_tests('1, 1'b1);
    word_tests(64'h0123_4567_89ab_cdef, 1'b1);
    for (int unsigned index = 0; index < WORDS; index++) begin
      word_tests(random_word(), 1'b0);
    end
    for (int unsigned index = 0; index < 20000; index++) begin
      random_code_test();
    end
    for (int unsigned index = 0; index < 200; index++) begin
      beat_tests();
    end
    done_o = 1'b1;
  end

endmodule
