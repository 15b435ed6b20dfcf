// Shared primitive tests

module tb_common;
  import ibs_pkg::*;

  localparam int unsigned PAY_CHK = ibs_secded_pkg::chk_bits(128);
  localparam int unsigned KEY_CHK = ibs_secded_pkg::chk_bits(132);

  logic [127:0] pay_data;
  logic [136:0] pay_cw;
  logic [136:0] pay_bad;
  logic [127:0] pay_out;
  logic pay_corr;
  logic pay_uncorr;

  logic [131:0] key_data;
  logic [140:0] key_cw;
  logic [140:0] key_bad;
  logic [131:0] key_out;
  logic key_corr;
  logic key_uncorr;

  logic [71:0] crc_in;
  logic [63:0] crc_out;
  int unsigned errors = 0;

  ibs_secded_enc #(.DATA_W(128)) u_pay_enc (
      .data(pay_data),
      .cw  (pay_cw)
  );

  ibs_secded_dec #(.DATA_W(128)) u_pay_dec (
      .cw           (pay_bad),
      .data         (pay_out),
      .corrected    (pay_corr),
      .uncorrectable(pay_uncorr)
  );

  ibs_secded_enc #(.DATA_W(132)) u_key_enc (
      .data(key_data),
      .cw  (key_cw)
  );

  ibs_secded_dec #(.DATA_W(132)) u_key_dec (
      .cw           (key_bad),
      .data         (key_out),
      .corrected    (key_corr),
      .uncorrectable(key_uncorr)
  );

  ibs_crc64 #(.BYTES(9)) u_crc (
      .data(crc_in),
      .crc (crc_out)
  );

  // Check one decode against its expected class
  task automatic check(input string what, input logic ok);
    if (!ok) begin
      $display("ERROR %s", what);
      errors++;
    end
  endtask

  initial begin
    int unsigned seed = 1;
    $display("checking code sizes");
    check("payload code is 137 bits", PAY_CHK == 9);
    check("key code is 141 bits", KEY_CHK == 9);

    // Check value from the CRC-64/XZ definition
    $display("checking CRC-64/XZ of 123456789");
    crc_in = {"9", "8", "7", "6", "5", "4", "3", "2", "1"};
    #1;
    check($sformatf("crc %h", crc_out), crc_out == 64'h995D_C9BB_DF19_39FA);

    $display("checking SECDED with single and double flips");
    for (int trial = 0; trial < 400; trial++) begin
      int unsigned a;
      int unsigned b;
      pay_data = {$urandom(seed + trial), $urandom, $urandom, $urandom};
      key_data = {$urandom, $urandom, $urandom, $urandom, $urandom};
      #1;
      pay_bad = pay_cw;
      key_bad = key_cw;
      #1;
      check("clean payload", !pay_corr && !pay_uncorr && pay_out == pay_data);
      check("clean key", !key_corr && !key_uncorr && key_out == key_data);
      a = $urandom_range(136);
      pay_bad = pay_cw ^ (137'(1) << a);
      a = $urandom_range(140);
      key_bad = key_cw ^ (141'(1) << a);
      #1;
      check("single payload", pay_corr && !pay_uncorr && pay_out == pay_data);
      check("single key", key_corr && !key_uncorr && key_out == key_data);
      a = $urandom_range(136);
      b = (a + 1 + $urandom_range(135)) % 137;
      pay_bad = pay_cw ^ (137'(1) << a) ^ (137'(1) << b);
      a = $urandom_range(140);
      b = (a + 1 + $urandom_range(139)) % 141;
      key_bad = key_cw ^ (141'(1) << a) ^ (141'(1) << b);
      #1;
      check("double payload", !pay_corr && pay_uncorr);
      check("double key", !key_corr && key_uncorr);
    end

    if (errors == 0) begin
      $display("PASS tb_common");
    end else begin
      $display("FAIL tb_common: %0d errors", errors);
    end
    $finish;
  end

endmodule
