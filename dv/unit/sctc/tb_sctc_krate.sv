// rbx_sctc_krate at words just inside and outside every band edge, and at the rates of the formats
module tb_sctc_krate;

  // band margins on r = 8 Msps / (2^k Rs), Rs = word x 64 MHz / 2^32
  localparam real R_LOW = 4.0016;
  localparam real R_HIGH = 8.0032;
  localparam integer RANDOM_WORDS = 20000;

  reg [31:0] sym_word = '0;
  wire [2:0] sym_k;
  int errors = 0;
  int checked = 0;

  rbx_sctc_krate dut (
      .sym_word(sym_word),
      .sym_k(sym_k)
  );

  function automatic real ratio(longint word, int k);
    return 2.0 ** 29 / (2.0 ** k * real'(word));
  endfunction

  // k from the band rule on r alone; words outside every band clamp to 0 or 6
  function automatic int model_k(longint word);
    for (int k = 0; k <= 6; k++) if (ratio(word, k) > R_LOW && ratio(word, k) <= R_HIGH) return k;
    return ratio(word, 0) <= R_LOW ? 0 : 6;
  endfunction

  task automatic check(input longint word);
    sym_word = 32'(word);
    #1;
    checked++;
    if (sym_k != model_k(word)) begin
      errors++;
      $display("word %0d (r at k 0 %.6f): k %0d, want %0d", word, ratio(word, 0), sym_k, model_k(
               word));
    end
  endtask

  longint edge_word;

  initial begin
    // the word of each edge where r = 8.0032 at k, from the real quotient
    for (int k = 0; k < 6; k++) begin
      edge_word = longint'($ceil(2.0 ** 29 / (R_HIGH * 2.0 ** k)));
      for (longint d = -3; d <= 3; d++) check(edge_word + d);
      if (model_k(edge_word) != k || model_k(edge_word - 1) != k + 1) begin
        $display("TEST FAILED: sctc_krate: model edge %0d at k %0d", edge_word, k);
        $fatal(1, "krate");
      end
    end
    // the outer edges clamp
    edge_word = longint'($ceil(2.0 ** 29 / R_LOW)) - 1;
    for (longint d = -2; d <= 2; d++) check(edge_word + d);
    edge_word = longint'($ceil(2.0 ** 29 / (R_HIGH * 64.0)));
    for (longint d = -2; d <= 2; d++) check(edge_word + d);
    // symbol rates of the formats: 16 k, 20 k, 180 k, 250 k and 1 M
    check(longint'($floor(16000.0 * 2.0 ** 32 / 64.0e6 + 0.5)));
    check(longint'($floor(20000.0 * 2.0 ** 32 / 64.0e6 + 0.5)));
    check(longint'($floor(180000.0 * 2.0 ** 32 / 64.0e6 + 0.5)));
    check(longint'($floor(250000.0 * 2.0 ** 32 / 64.0e6 + 0.5)));
    check(longint'($floor(1.0e6 * 2.0 ** 32 / 64.0e6 + 0.5)));
    check(0);
    check(32'hFFFF_FFFF);
    for (int n = 0; n < RANDOM_WORDS; n++)
    check(longint'($urandom_range(32'h0900_0000, 32'h0001_0000)));
    if (errors != 0) begin
      $display("TEST FAILED: sctc_krate: %0d of %0d words", errors, checked);
      $fatal(1, "krate");
    end
    $display("%0d words checked", checked);
    $display("TEST PASSED: sctc_krate");
    $finish;
  end

endmodule
