module svl2_tb_secded;

  `include "svl2_tb_secded_model.svh"

  logic [63:0] enc_data;
  logic        enc_poison;
  logic [ 7:0] enc_check;
  logic [63:0] dec_data_in;
  logic [ 7:0] dec_check_in;
  logic [63:0] dec_data_out;
  logic        dec_corrected;
  logic        dec_uncorrectable;
  logic        dec_poisoned;
  int          errors = 0;

  svl2_secded_enc u_enc (
      .data_i  (enc_data),
      .poison_i(enc_poison),
      .check_o (enc_check)
  );

  svl2_secded_dec u_dec (
      .data_i         (dec_data_in),
      .check_i        (dec_check_in),
      .data_o         (dec_data_out),
      .corrected_o    (dec_corrected),
      .uncorrectable_o(dec_uncorrectable),
      .poisoned_o     (dec_poisoned)
  );

  function automatic code_status_e dut_status();
    case ({
      dec_corrected, dec_uncorrectable, dec_poisoned
    })
      3'b000:  return CODE_CLEAN;
      3'b100:  return CODE_CORRECTED;
      3'b010:  return CODE_UNCORRECTABLE;
      3'b001:  return CODE_POISONED;
      default: return code_status_e'(-1);
    endcase
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endtask

  task automatic check_encode(logic [63:0] data, logic poison);
    enc_data   = data;
    enc_poison = poison;
    #1;
    if (enc_check !== model_encode(data, poison)) begin
      fail($sformatf(
           "encode %h poison %0d: check %h, expected %h",
           data,
           poison,
           enc_check,
           model_encode(
               data, poison
           )
           ));
    end
  endtask

  // decode one codeword and compare status and data with the reference
  task automatic check_decode(logic [71:0] codeword, output code_status_e status);
    code_result_t expected;
    expected = model_decode(codeword);
    {dec_check_in, dec_data_in} = codeword;
    #1;
    status = dut_status();
    if (status != expected.status || dec_data_out !== expected.data) begin
      fail($sformatf(
           "decode %h: status %0d data %h, expected %0d %h",
           codeword,
           status,
           dec_data_out,
           expected.status,
           expected.data
           ));
    end
  endtask

  logic [63:0] words[$];
  int unsigned seed = 1;

  initial begin
    code_status_e status;
    int dbe_poison_alias;
    int dbe_detected;
    int poisoned_single_uncorrectable;
    int poisoned_single_miscorrected;

    // code properties: distinct odd-weight columns, rows of 26 data bits
    for (int i = 0; i < CodeBitsPerWord; i++) begin
      if ($countones(model_column(i)) % 2 != 1) fail($sformatf("column %0d has even weight", i));
      for (int j = 0; j < i; j++) begin
        if (model_column(i) == model_column(j)) fail($sformatf("columns %0d and %0d equal", i, j));
      end
    end
    for (int row = 0; row < 8; row++) begin
      automatic int ones = 0;
      for (int i = 0; i < 64; i++) ones += int'(model_column(i) [row]);
      if (ones != 26) fail($sformatf("row %0d covers %0d data bits", row, ones));
    end

    words.push_back(64'h0);
    words.push_back('1);
    words.push_back(64'haaaa_aaaa_aaaa_aaaa);
    words.push_back(64'h0123_4567_89ab_cdef);
    for (int i = 0; i < 64; i++) words.push_back(64'h1 << i);
    for (int i = 0; i < 200; i++) words.push_back({$urandom(seed + i), $urandom()});

    // encode, clean and poisoned round trip
    foreach (words[w]) begin
      for (int poison = 0; poison < 2; poison++) begin
        check_encode(words[w], poison[0]);
        check_decode(model_codeword(words[w], poison[0]), status);
        if (status != (poison[0] ? CODE_POISONED : CODE_CLEAN)) begin
          fail($sformatf("round trip %h poison %0d gave status %0d", words[w], poison, status));
        end
      end
    end

    // every single-bit error is corrected
    foreach (words[w]) begin
      for (int position = 0; position < CodeBitsPerWord; position++) begin
        logic [71:0] codeword;
        codeword = model_codeword(words[w], 1'b0);
        codeword[position] = ~codeword[position];
        check_decode(codeword, status);
        if (status != CODE_CORRECTED || dec_data_out !== words[w]) begin
          fail($sformatf("single error at %0d in %h not corrected", position, words[w]));
        end
      end
    end

    // every double-bit error is detected, never corrected
    dbe_poison_alias = 0;
    dbe_detected = 0;
    for (int w = 0; w < 8; w++) begin
      for (int first = 0; first < CodeBitsPerWord; first++) begin
        for (int second = first + 1; second < CodeBitsPerWord; second++) begin
          logic [71:0] codeword;
          codeword = model_codeword(words[w], 1'b0);
          codeword[first] = ~codeword[first];
          codeword[second] = ~codeword[second];
          check_decode(codeword, status);
          if (status == CODE_POISONED) begin
            dbe_poison_alias++;
          end else if (status == CODE_UNCORRECTABLE) begin
            dbe_detected++;
          end else begin
            fail($sformatf(
                 "double error at %0d,%0d in %h gave status %0d", first, second, words[w], status));
          end
        end
      end
    end
    $display("double-bit errors per word: %0d uncorrectable, %0d read as poisoned",
             dbe_detected / 8, dbe_poison_alias / 8);
    if (dbe_detected / 8 != 2556 || dbe_poison_alias != 0) begin
      fail("a double-bit error was not reported as uncorrectable");
    end

    // a single-bit error on a poisoned word, every position: never clean, corrected or poison
    poisoned_single_uncorrectable = 0;
    poisoned_single_miscorrected  = 0;
    for (int w = 0; w < words.size(); w++) begin
      for (int position = 0; position < CodeBitsPerWord; position++) begin
        logic [71:0] codeword;
        codeword = model_codeword(words[w], 1'b1);
        codeword[position] = ~codeword[position];
        check_decode(codeword, status);
        if (status == CODE_UNCORRECTABLE) begin
          poisoned_single_uncorrectable++;
        end else begin
          poisoned_single_miscorrected++;
          fail($sformatf("poisoned word %h with error at %0d gave status %0d", words[w], position,
                         status));
        end
      end
    end
    $display("single-bit error on a poisoned word: %0d of %0d cases uncorrectable",
             poisoned_single_uncorrectable, poisoned_single_uncorrectable +
             poisoned_single_miscorrected);
    if (poisoned_single_uncorrectable != words.size() * CodeBitsPerWord) begin
      fail("a single-bit error on a poisoned word was not reported as uncorrectable");
    end

    // random multi-bit patterns, outcome as the reference predicts
    for (int i = 0; i < 20000; i++) begin
      logic [71:0] codeword;
      codeword = model_codeword({$urandom(), $urandom()}, 1'($urandom_range(1)));
      for (int flip = $urandom_range(4); flip > 0; flip--) begin
        automatic int position = int'($urandom_range(CodeBitsPerWord - 1));
        codeword[position] = ~codeword[position];
      end
      check_decode(codeword, status);
    end

    if (errors == 0) begin
      $display("PASS svl2_tb_secded");
    end else begin
      $fatal(1, "FAIL svl2_tb_secded: %0d errors", errors);
    end
    $finish;
  end

endmodule
