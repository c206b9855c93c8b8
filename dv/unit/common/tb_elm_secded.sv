// tb_elm_secded: elm_secded_72_64_enc/dec pair.
// For 10k random words plus fixed patterns (zero, all ones, walking one): the code word is
// systematic (code[63:0] = data) and decodes clean; every one of the 72 single-bit errors
// is corrected (data restored, single_err_o, check-bit errors give a unit syndrome); random
// double errors (two per word) and, for a few words, all 2556 double errors are detected
// (double_err_o, never single_err_o). Expected results come from the code's definition,
// not from the design.
module tb_elm_secded;
  localparam int unsigned NumWords = 10000;
  localparam int unsigned ExhaustWords = 4;
  localparam int unsigned Seed = 32'h5eed_0004;

  logic [63:0] data;
  logic [71:0] code;
  logic [71:0] err;
  logic [63:0] dec_data;
  logic [ 7:0] syndrome;
  logic        single_err;
  logic        double_err;

  elm_secded_72_64_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  elm_secded_72_64_dec u_dec (
      .code_i      (code ^ err),
      .data_o      (dec_data),
      .syndrome_o  (syndrome),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  int unsigned singles;
  int unsigned doubles;

  task automatic fail(input string msg);
    $display("FAIL tb_elm_secded: %s", msg);
    $fatal(1);
  endtask

  task automatic check_clean();
    err = '0;
    #1;
    if (code[63:0] !== data) fail($sformatf("code not systematic for %h", data));
    if (dec_data !== data || syndrome !== 8'h00 || single_err || double_err) begin
      fail($sformatf(
           "clean word %h: data %h syndrome %h flags %b%b",
           data,
           dec_data,
           syndrome,
           single_err,
           double_err
           ));
    end
  endtask

  task automatic check_single(input int unsigned pos);
    err = '0;
    err[pos] = 1'b1;
    #1;
    singles++;
    if (dec_data !== data || !single_err || double_err) begin
      fail($sformatf(
           "word %h bit %0d: data %h flags %b%b", data, pos, dec_data, single_err, double_err));
    end
    if (pos >= 64 && syndrome !== (8'h01 << (pos - 64))) begin
      fail($sformatf("word %h check bit %0d: syndrome %h", data, pos - 64, syndrome));
    end
  endtask

  task automatic check_double(input int unsigned p0, input int unsigned p1);
    err = '0;
    err[p0] = 1'b1;
    err[p1] = 1'b1;
    #1;
    doubles++;
    if (!double_err || single_err || syndrome == 8'h00) begin
      fail($sformatf(
           "word %h bits %0d,%0d: flags %b%b syndrome %h",
           data,
           p0,
           p1,
           single_err,
           double_err,
           syndrome
           ));
    end
  endtask

  task automatic check_word();
    int unsigned p0;
    int unsigned p1;
    check_clean();
    for (int unsigned pos = 0; pos < 72; pos++) begin
      check_single(pos);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      p0 = $urandom_range(71);
      p1 = $urandom_range(70);
      if (p1 >= p0) p1++;
      check_double(p0, p1);
    end
  endtask

  initial begin
    void'($urandom(Seed));
    singles = 0;
    doubles = 0;
    data = '0;
    check_word();
    data = '1;
    check_word();
    for (int unsigned b = 0; b < 64; b++) begin
      data = 64'h1 << b;
      check_word();
    end
    for (int unsigned w = 0; w < NumWords; w++) begin
      data = {$urandom(), $urandom()};
      check_word();
      if (w < ExhaustWords) begin
        for (int unsigned p0 = 0; p0 < 72; p0++) begin
          for (int unsigned p1 = p0 + 1; p1 < 72; p1++) begin
            check_double(p0, p1);
          end
        end
      end
    end
    $display("tb_elm_secded: %0d single and %0d double errors checked", singles, doubles);
    $display("PASS tb_elm_secded");
    $finish;
  end

  initial begin
    #(100 * 1000 * 1000);
    fail("watchdog: simulation did not finish");
  end

endmodule
