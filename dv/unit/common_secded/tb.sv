// Unit bench for the SECDED encoder and decoder.
module tb;

  localparam int unsigned DATA_W = 64;
  localparam int unsigned CODE_W = 72;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  logic              clk;
  logic [DATA_W-1:0] data_a;
  logic [DATA_W-1:0] data_b;
  logic [CODE_W-1:0] code_a;
  logic [CODE_W-1:0] code_b;
  logic [CODE_W-1:0] code_sum;
  logic [CODE_W-1:0] received;
  logic [DATA_W-1:0] decoded;
  logic              corrected;
  logic              uncorrectable;
  int                errors;

  rh_secded_enc u_enc_a (
      .data    (data_a),
      .codeword(code_a)
  );

  rh_secded_enc u_enc_b (
      .data    (data_b),
      .codeword(code_b)
  );

  rh_secded_enc u_enc_sum (
      .data    (data_a ^ data_b),
      .codeword(code_sum)
  );

  rh_secded_dec u_dec (
      .codeword     (received),
      .data         (decoded),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("[%0t] secded: %s", $time, message);
  endtask

  // One word: clean, all 72 single flips, all 2,556 double flips
  task automatic check_word(logic [DATA_W-1:0] word, output int singles, output int doubles);
    logic [CODE_W-1:0] clean;
    singles = 0;
    doubles = 0;
    data_a  = word;
    #1;
    clean = code_a;
    if (clean[DATA_W-1:0] !== word) fail($sformatf("%h: data bits not carried through", word));

    received = clean;
    #1;
    if (decoded !== word || corrected || uncorrectable) begin
      fail($sformatf("%h: clean word decoded %h flags %b%b", word, decoded, corrected, uncorrectable
           ));
    end

    for (int first = 0; first < CODE_W; first++) begin
      received = clean ^ (CODE_W'(1) << first);
      #1;
      singles++;
      if (decoded !== word || !corrected || uncorrectable) begin
        fail($sformatf(
             "%h: bit %0d flipped, decoded %h flags %b%b",
             word,
             first,
             decoded,
             corrected,
             uncorrectable
             ));
      end
    end

    for (int first = 0; first < CODE_W; first++) begin
      for (int second = first + 1; second < CODE_W; second++) begin
        received = clean ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second);
        #1;
        doubles++;
        if (corrected || !uncorrectable) begin
          fail($sformatf(
               "%h: bits %0d and %0d flipped, flags %b%b",
               word,
               first,
               second,
               corrected,
               uncorrectable
               ));
        end
      end
    end
  endtask

  initial begin
    int seed;
    int words;
    int singles;
    int doubles;
    int total_singles;
    int total_doubles;
    logic [DATA_W-1:0] word;
    errors = 0;
    total_singles = 0;
    total_doubles = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", words)) words = 40;
    process::self().srandom(seed);
    $display("common_secded: seed %0d, %0d random words", seed, words);

    // CORNER WORDS
    check_word('0, singles, doubles);
    check_word('1, singles, doubles);
    for (int bit_index = 0; bit_index < DATA_W; bit_index += 9) begin
      check_word(DATA_W'(1) << bit_index, singles, doubles);
    end

    // RANDOM WORDS
    for (int index = 0; index < words; index++) begin
      word = {$urandom, $urandom};
      check_word(word, singles, doubles);
      total_singles += singles;
      total_doubles += doubles;
    end

    // LINEARITY
    // The check bits of a sum must be the sum of the check bits
    for (int index = 0; index < 1000; index++) begin
      data_a = {$urandom, $urandom};
      data_b = {$urandom, $urandom};
      #1;
      if (code_sum !== (code_a ^ code_b))
        fail($sformatf("%h ^ %h: code not linear", data_a, data_b));
    end

    if (total_singles != words * CODE_W) fail("single-bit count wrong");
    if (total_doubles != words * CODE_W * (CODE_W - 1) / 2) fail("double-bit count wrong");
    $display("secded: %0d single-bit and %0d double-bit patterns on random words", total_singles,
             total_doubles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
