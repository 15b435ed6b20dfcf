// Key normalizer and key check testbench

module tb_keynorm;
  import ibs_pkg::*;
  import ibs_keynorm_ref_pkg::*;

  localparam int unsigned WATCHDOG = 200_000;

  typedef struct {
    bit valid;
    logic [1:0] size;
    int unsigned num;
    col_t [MAX_COLS-1:0] cols;
    int unsigned lanes;
    logic [131:0] exp4[4];
    logic [131:0] exp1;
    string name;
  } vec_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  col_t [MAX_COLS-1:0] cols;
  logic [2:0] num_cols;
  logic [1:0] esz;
  logic in_valid;
  logic [AXI_DATA_W-1:0] data4;
  logic [AXI_DATA_W-1:0] data1;
  logic out_valid4;
  logic out_valid1;
  logic [3:0][131:0] key4;
  logic [0:0][131:0] key1;
  logic check_ok;

  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned cycle = 0;
  vec_t pipe[$];

  always #5 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_keynorm: watchdog after %0d cycles", cycle);
      $fatal(1, "tb_keynorm hung");
    end
  end

  ibs_key_norm #(
      .LANES(4),
      .KEY_W(132)
  ) u_norm4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .cols     (cols),
      .num_cols (num_cols),
      .esz      (esz),
      .in_valid (in_valid),
      .in_data  (data4),
      .out_valid(out_valid4),
      .out_key  (key4)
  );

  ibs_key_norm #(
      .LANES(1),
      .KEY_W(132)
  ) u_norm1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .cols     (cols),
      .num_cols (num_cols),
      .esz      (esz),
      .in_valid (in_valid),
      .in_data  (data1),
      .out_valid(out_valid1),
      .out_key  (key1)
  );

  ibs_key_check u_check (
      .cols    (cols),
      .num_cols(num_cols),
      .esz     (esz),
      .ok      (check_ok)
  );

  function automatic int unsigned lane_base(int unsigned lane, logic [1:0] size);
    return size == ESZ_16 ? 16 * lane : size == ESZ_32 ? 32 * lane : 0;
  endfunction

  function automatic entry_t lane_entry(logic [AXI_DATA_W-1:0] word, int unsigned base);
    entry_t entry;
    for (int unsigned i = 0; i < 64; i++) entry[i] = word[8*((base+i)%64)+:8];
    return entry;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_word();
    logic [AXI_DATA_W-1:0] word;
    for (int unsigned i = 0; i < 16; i++) word[32*i+:32] = $urandom;
    return word;
  endfunction

  // Advance one cycle: check the vector from three cycles back, then drive the next
  task automatic step(vec_t v, logic [AXI_DATA_W-1:0] word4, logic [AXI_DATA_W-1:0] word1);
    @(negedge clk);
    if (pipe.size() == KEYNORM_LAT) begin
      vec_t e;
      e = pipe.pop_front();
      if (out_valid4 !== e.valid || out_valid1 !== e.valid) begin
        $display("ERROR %s: out_valid %b/%b, expected %b", e.name, out_valid4, out_valid1, e.valid);
        errors++;
      end
      if (e.valid) begin
        checked++;
        if (key1[0] !== e.exp1) begin
          $display("ERROR %s: one-lane key %h, expected %h", e.name, key1[0], e.exp1);
          errors++;
        end
        for (int unsigned l = 0; l < e.lanes; l++) begin
          if (key4[l] !== e.exp4[l]) begin
            $display("ERROR %s: lane %0d key %h, expected %h", e.name, l, key4[l], e.exp4[l]);
            errors++;
          end
        end
      end
    end
    in_valid = v.valid;
    if (v.valid) begin
      esz = v.size;
      num_cols = 3'(v.num);
      cols = v.cols;
    end
    data4 = word4;
    data1 = word1;
    pipe.push_back(v);
  endtask

  task automatic idle();
    vec_t v;
    v.valid = 0;
    v.name  = "idle";
    step(v, random_word(), random_word());
  endtask

  // Send one entry on the one-lane normalizer and in a random lane of the four-lane one
  task automatic send(string name, logic [1:0] size, col_t c[4], int unsigned n, entry_t entry,
                      logic [131:0] expected, bit use_expected);
    vec_t v;
    logic [AXI_DATA_W-1:0] word1;
    logic [AXI_DATA_W-1:0] word4;
    int unsigned lane;
    int unsigned lanes;

    lanes = size == ESZ_16 ? 4 : size == ESZ_32 ? 2 : 1;
    lane  = $urandom_range(lanes - 1);
    for (int unsigned i = 0; i < 64; i++) word1[8*i+:8] = entry[i];
    word4 = random_word();
    for (int unsigned i = 0; i < 16 << size; i++) word4[8*(lane_base(lane, size)+i)+:8] = entry[i];

    v.valid = 1;
    v.name  = name;
    v.lanes = lanes;
    v.exp1  = use_expected ? expected : normalize(entry, c, n);
    for (int unsigned l = 0; l < lanes; l++) begin
      v.exp4[l] = normalize(lane_entry(word4, lane_base(l, size)), c, n);
    end
    if (use_expected) v.exp4[lane] = expected;

    // The reference model must agree with every given expectation
    if (use_expected && normalize(entry, c, n) !== expected) begin
      $display("ERROR %s: reference model gives %h, expected %h", name, normalize(entry, c, n),
               expected);
      errors++;
    end

    v.size = size;
    v.num  = n;
    for (int unsigned i = 0; i < 4; i++) v.cols[i] = c[i];
    step(v, word4, word1);
  endtask

  // Hand-computed vectors
  task automatic directed();
    col_t   c [4];
    entry_t e;

    $display("checking directed vectors");

    // Load a little-endian value into the entry
    `define PUT(off, nbytes,
                val) for (int unsigned i = 0; i < nbytes; i++) e[(off)+i] = 8'((val) >> (8*i))
    `define CLEAR for (int unsigned i = 0; i < 64; i++) e[i] = 8'h00
    `define ONE(col) begin c[0] = col; c[1] = '0; c[2] = '0; c[3] = '0; end

    `ONE(make_col(0, COL_F64, 8));
    `CLEAR;
    `PUT(0, 8, 64'h4004_0000_0000_0000);
    send("f64 asc 2.5", ESZ_16, c, 1, e, {1'b1, 64'hC004_0000_0000_0000, 67'b0}, 1);
    `PUT(0, 8, 64'h8000_0000_0000_0000);
    send("f64 asc -0.0", ESZ_16, c, 1, e, {1'b1, 64'h8000_0000_0000_0000, 67'b0}, 1);
    `PUT(0, 8, 64'h0000_0000_0000_0000);
    send("f64 asc +0.0", ESZ_16, c, 1, e, {1'b1, 64'h8000_0000_0000_0000, 67'b0}, 1);
    `PUT(0, 8, 64'h7FF0_0000_0000_0001);
    send("f64 asc signaling NaN", ESZ_16, c, 1, e, {1'b1, 64'hFFF8_0000_0000_0000, 67'b0}, 1);
    `PUT(0, 8, 64'hFFFF_FFFF_FFFF_FFFF);
    send("f64 asc negative NaN", ESZ_16, c, 1, e, {1'b1, 64'hFFF8_0000_0000_0000, 67'b0}, 1);
    `PUT(0, 8, 64'h7FF0_0000_0000_0000);
    send("f64 asc +inf", ESZ_16, c, 1, e, {1'b1, 64'hFFF0_0000_0000_0000, 67'b0}, 1);
    `PUT(0, 8, 64'hFFF0_0000_0000_0000);
    send("f64 asc -inf", ESZ_16, c, 1, e, {1'b1, 64'h000F_FFFF_FFFF_FFFF, 67'b0}, 1);
    `PUT(0, 8, 64'h0000_0000_0000_0001);
    send("f64 asc denormal", ESZ_16, c, 1, e, {1'b1, 64'h8000_0000_0000_0001, 67'b0}, 1);

    `ONE(make_col(8, COL_F64, 8, 1));
    `CLEAR;
    `PUT(8, 8, 64'h7FF8_0000_0000_0000);
    send("f64 desc canonical NaN", ESZ_16, c, 1, e, {1'b1, 64'hFFFF_FFFF_FFFF_FFFF, 67'b0}, 1);
    `PUT(8, 8, 64'hFFF0_0000_0000_0010);
    send("f64 desc negative NaN", ESZ_16, c, 1, e, {1'b1, 64'hFFFF_FFFF_FFFF_FFFF, 67'b0}, 1);
    `PUT(8, 8, 64'hBFF0_0000_0000_0000);
    send("f64 desc -1.0", ESZ_16, c, 1, e, {1'b1, 64'hBFF0_0000_0000_0000, 67'b0}, 1);
    `PUT(8, 8, 64'h4004_0000_0000_0000);
    send("f64 desc 2.5", ESZ_16, c, 1, e, {1'b1, 64'h3FFB_FFFF_FFFF_FFFF, 67'b0}, 1);
    `PUT(8, 8, 64'h8000_0000_0000_0000);
    send("f64 desc -0.0", ESZ_16, c, 1, e, {1'b1, 64'h7FFF_FFFF_FFFF_FFFF, 67'b0}, 1);

    `ONE(make_col(4, COL_F32, 4));
    `CLEAR;
    `PUT(4, 4, 32'h3F80_0000);
    send("f32 asc 1.0", ESZ_16, c, 1, e, {1'b1, 32'hBF80_0000, 99'b0}, 1);
    `PUT(4, 4, 32'h0000_0001);
    send("f32 asc denormal", ESZ_16, c, 1, e, {1'b1, 32'h8000_0001, 99'b0}, 1);
    `PUT(4, 4, 32'h8000_0001);
    send("f32 asc negative denormal", ESZ_16, c, 1, e, {1'b1, 32'h7FFF_FFFE, 99'b0}, 1);
    `PUT(4, 4, 32'h7F80_0001);
    send("f32 asc NaN", ESZ_16, c, 1, e, {1'b1, 32'hFFC0_0000, 99'b0}, 1);
    `PUT(4, 4, 32'hFF80_0000);
    send("f32 asc -inf", ESZ_16, c, 1, e, {1'b1, 32'h007F_FFFF, 99'b0}, 1);
    `PUT(4, 4, 32'h8000_0000);
    send("f32 asc -0.0", ESZ_16, c, 1, e, {1'b1, 32'h8000_0000, 99'b0}, 1);

    `ONE(make_col(4, COL_F32, 4, 1));
    `PUT(4, 4, 32'hFFC0_0001);
    send("f32 desc NaN", ESZ_16, c, 1, e, {1'b1, 32'hFFFF_FFFF, 99'b0}, 1);
    `PUT(4, 4, 32'h8000_0000);
    send("f32 desc -0.0", ESZ_16, c, 1, e, {1'b1, 32'h7FFF_FFFF, 99'b0}, 1);
    `PUT(4, 4, 32'h7F80_0000);
    send("f32 desc +inf", ESZ_16, c, 1, e, {1'b1, 32'h007F_FFFF, 99'b0}, 1);

    `ONE(make_col(2, COL_UINT, 2));
    `CLEAR;
    `PUT(2, 2, 16'h1234);
    send("u16 asc", ESZ_16, c, 1, e, {1'b1, 16'h1234, 115'b0}, 1);
    `ONE(make_col(2, COL_UINT, 2, 1));
    send("u16 desc", ESZ_16, c, 1, e, {1'b1, 16'hEDCB, 115'b0}, 1);

    `ONE(make_col(15, COL_SINT, 1));
    `PUT(15, 1, 8'hFF);
    send("s8 asc -1", ESZ_16, c, 1, e, {1'b1, 8'h7F, 123'b0}, 1);
    `ONE(make_col(0, COL_SINT, 8));
    `CLEAR;
    `PUT(0, 8, 64'h8000_0000_0000_0000);
    send("s64 asc min", ESZ_16, c, 1, e, {1'b1, 64'h0, 67'b0}, 1);
    `ONE(make_col(0, COL_SINT, 4, 1));
    `PUT(0, 4, 32'hFFFF_FFFE);
    send("s32 desc -2", ESZ_16, c, 1, e, {1'b1, 32'h8000_0001, 99'b0}, 1);

    `ONE(make_col(5, COL_BYTES, 3));
    `CLEAR;
    e[5] = "A";
    e[6] = "B";
    e[7] = "C";
    send("bytes asc", ESZ_16, c, 1, e, {1'b1, 24'h414243, 107'b0}, 1);
    `ONE(make_col(5, COL_BYTES, 3, 1));
    send("bytes desc", ESZ_16, c, 1, e, {1'b1, 24'hBEBDBC, 107'b0}, 1);

    // Null modes on a u8 column with its null flag in byte 9 bit 3
    `CLEAR;
    `PUT(0, 1, 8'h55);
    e[9] = 8'h08;
    `ONE(make_col(0, COL_UINT, 1, 0, 1, 0, 9, 3));
    send("null first, null", ESZ_16, c, 1, e, 132'b0, 1);
    `ONE(make_col(0, COL_UINT, 1, 1, 1, 0, 9, 3));
    send("null first desc, null", ESZ_16, c, 1, e, 132'b0, 1);
    `ONE(make_col(0, COL_UINT, 1, 0, 1, 1, 9, 3));
    send("null last, null", ESZ_16, c, 1, e, {1'b1, 8'h00, 123'b0}, 1);
    e[9] = 8'hF7;
    send("null last, value", ESZ_16, c, 1, e, {1'b0, 8'h55, 123'b0}, 1);
    `ONE(make_col(0, COL_UINT, 1, 0, 1, 0, 9, 3));
    send("null first, value", ESZ_16, c, 1, e, {1'b1, 8'h55, 123'b0}, 1);

    // Two columns: u8 then s16
    `CLEAR;
    `PUT(0, 1, 8'hAB);
    `PUT(1, 2, 16'h0102);
    c[0] = make_col(0, COL_UINT, 1);
    c[1] = make_col(1, COL_SINT, 2);
    c[2] = '0;
    c[3] = '0;
    send("u8 and s16", ESZ_32, c, 2, e, {1'b1, 8'hAB, 1'b1, 16'h8102, 106'b0}, 1);

    // Four columns filling all 132 bits
    `CLEAR;
    `PUT(0, 8, 64'h0807_0605_0403_0201);
    `PUT(8, 4, 32'hBF80_0000);
    e[12] = 8'h5A;
    e[13] = 8'hA5;
    `PUT(14, 2, 16'h8000);
    c[0] = make_col(0, COL_UINT, 8);
    c[1] = make_col(8, COL_F32, 4);
    c[2] = make_col(12, COL_BYTES, 2, 0, 1, 1, 20, 0);
    c[3] = make_col(14, COL_SINT, 2, 1);
    send("four columns", ESZ_64, c, 4, e, {
         1'b1, 64'h0807_0605_0403_0201, 1'b1, 32'h407F_FFFF, 1'b0, 16'h5AA5, 1'b1, 16'hFFFF}, 1);
    `undef PUT
    `undef CLEAR
    `undef ONE
  endtask

  // Random valid column set for an entry size
  function automatic int unsigned random_cols(logic [1:0] size, output col_t c[4]);
    int unsigned n;
    int unsigned room;
    int unsigned entry;
    entry = 16 << size;
    n = $urandom_range(1, 4);
    room = 16;
    for (int unsigned i = 0; i < 4; i++) c[i] = '0;
    for (int unsigned i = 0; i < n; i++) begin
      col_type_e   t;
      int unsigned w;
      int unsigned left;
      left = room - (n - 1 - i);
      do begin
        t = col_type_e'($urandom_range(4));
        case (t)
          COL_F32:   w = 4;
          COL_F64:   w = 8;
          COL_BYTES: w = $urandom_range(1, 8);
          default:   w = 1 << $urandom_range(3);
        endcase
      end while (w > left);
      room -= w;
      c[i] = make_col(
          $urandom_range(
              entry - w
          ),
          t,
          w,
          1'($urandom),
          1'($urandom),
          1'($urandom),
          $urandom_range(
              entry - 1
          ),
          $urandom_range(
              7)
      );
      if (!c[i].null_en) begin
        c[i].nulls_last = 1'b0;
        c[i].null_offset = '0;
        c[i].null_bit = '0;
      end
    end
    return n;
  endfunction

  // Random entry, with special float patterns placed at the columns
  function automatic entry_t random_entry(col_t c[4], int unsigned n);
    entry_t e;
    logic [63:0] specials[8] = '{
        64'h8000_0000_0000_0000,
        64'h0,
        64'h7FF0_0000_0000_0000,
        64'hFFF0_0000_0000_0001,
        64'h7FF8_0000_0000_0000,
        64'h0000_0000_0000_0003,
        64'hFFF0_0000_0000_0000,
        64'h8000_0000_0000_0001
    };
    logic [31:0] specials32[8] = '{
        32'h8000_0000,
        32'h0,
        32'h7F80_0000,
        32'hFF80_0001,
        32'h7FC0_0000,
        32'h0000_0003,
        32'hFF80_0000,
        32'h8000_0001
    };
    for (int unsigned i = 0; i < 64; i++) e[i] = 8'($urandom);
    for (int unsigned i = 0; i < n; i++) begin
      if ($urandom_range(2) == 0) begin
        if (c[i].ctype == COL_F64) begin
          for (int unsigned b = 0; b < 8; b++)
          e[c[i].offset+b] = specials[$urandom_range(7)][8*b+:8];
        end else if (c[i].ctype == COL_F32) begin
          logic [31:0] s;
          s = specials32[$urandom_range(7)];
          for (int unsigned b = 0; b < 4; b++) e[c[i].offset+b] = s[8*b+:8];
        end
      end
    end
    return e;
  endfunction

  task automatic random_vectors(int unsigned count);
    $display("checking %0d random vectors against the reference model", count);
    for (int unsigned k = 0; k < count; k++) begin
      col_t c[4];
      int unsigned n;
      logic [1:0] size;
      entry_t e;
      size = 2'($urandom_range(2));
      n = random_cols(size, c);
      e = random_entry(c, n);
      send($sformatf("random %0d", k), size, c, n, e, '0, 0);
      #1;
      if (!check_ok) begin
        $display("ERROR random %0d: key check rejects a valid column set", k);
        errors++;
      end
      if ($urandom_range(7) == 0) idle();
    end
  endtask

  // Key order must follow the real-number order of binary64 values
  task automatic float_order(bit desc);
    real values[$];
    logic [63:0] bits[$];
    logic [131:0] keys[$];
    col_t c[4];
    entry_t e;
    int unsigned bad;

    $display("checking binary64 key order against real order, desc=%0d", desc);
    values = '{0.0, -0.0, 1.0, -1.0, 2.5, -2.5, 1.0e300, -1.0e300, 1.0e-310, -1.0e-310, 3.0, 0.5};
    foreach (values[i]) bits.push_back($realtobits(values[i]));
    for (int unsigned i = 0; i < 40; i++) begin
      bits.push_back({$urandom, $urandom});
    end
    bits.push_back(64'h7FF0_0000_0000_0000);
    bits.push_back(64'hFFF0_0000_0000_0000);
    bits.push_back(64'h7FF8_0000_0000_0000);
    bits.push_back(64'hFFF0_0000_0000_0005);

    c[0] = make_col(0, COL_F64, 8, desc);
    c[1] = '0;
    c[2] = '0;
    c[3] = '0;
    for (int unsigned i = 0; i < 64; i++) e[i] = 8'h00;
    foreach (bits[i]) begin
      for (int unsigned b = 0; b < 8; b++) e[b] = bits[i][8*b+:8];
      send("float order", ESZ_64, c, 1, e, '0, 0);
      for (int unsigned w = 0; w < KEYNORM_LAT; w++) idle();
      keys.push_back(key1[0]);
    end

    bad = 0;
    foreach (bits[i]) begin
      foreach (bits[j]) begin
        bit  nan_i;
        bit  nan_j;
        int  expect_cmp;
        int  got_cmp;
        real a;
        real b;
        nan_i = bits[i][62:52] == 11'h7FF && bits[i][51:0] != 0;
        nan_j = bits[j][62:52] == 11'h7FF && bits[j][51:0] != 0;
        a = $bitstoreal(bits[i]);
        b = $bitstoreal(bits[j]);
        if (nan_i || nan_j) expect_cmp = nan_i && nan_j ? 0 : nan_i ? 1 : -1;
        else expect_cmp = a == b ? 0 : ((a < b) ^ desc) ? -1 : 1;
        got_cmp = keys[i] == keys[j] ? 0 : keys[i] < keys[j] ? -1 : 1;
        if (expect_cmp != got_cmp) bad++;
      end
    end
    if (bad != 0) begin
      $display("ERROR float order desc=%0d: %0d pairs out of order", desc, bad);
      errors++;
    end
  endtask

  // Vectors from the Python model
  task automatic model_vectors();
    string path;
    int fd;
    int unsigned count;
    int unsigned rejected;
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/keynorm/vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open model vectors %s", path);
      errors++;
      return;
    end
    $display("checking model vectors from %s", path);
    count = 0;
    rejected = 0;
    while (!$feof(
        fd
    )) begin
      int unsigned size;
      int unsigned n;
      logic [31:0] w[4];
      logic [511:0] word;
      logic [131:0] key;
      col_t c[4];
      entry_t e;
      if ($fscanf(fd, "%d %d %h %h %h %h %h %h\n", size, n, w[0], w[1], w[2], w[3], word, key) != 8)
        break;
      for (int unsigned i = 0; i < 4; i++) c[i] = col_t'(w[i]);
      for (int unsigned i = 0; i < 64; i++) e[i] = word[8*i+:8];
      send($sformatf("model vector %0d", count), 2'(size), c, n, e, key, 1);
      #1;
      if (!check_ok) rejected++;
      count++;
    end
    $fclose(fd);
    $display("read %0d model vectors", count);
    if (count == 0) begin
      $display("ERROR no model vectors in %s", path);
      errors++;
    end
    if (rejected != 0) begin
      $display("ERROR key check rejects %0d model vectors", rejected);
      errors++;
    end
  endtask

  // Descriptor rules for the key columns
  task automatic check_case(string name, logic [1:0] size, int unsigned n, col_t c[4], logic ok);
    esz = size;
    num_cols = 3'(n);
    for (int unsigned i = 0; i < 4; i++) cols[i] = c[i];
    #1;
    if (check_ok !== ok) begin
      $display("ERROR key check %s: ok=%b, expected %b", name, check_ok, ok);
      errors++;
    end
  endtask

  task automatic key_check_cases();
    col_t c[4];
    col_t base[4];
    $display("checking key column validation");
    base[0] = make_col(0, COL_UINT, 8);
    base[1] = make_col(8, COL_F32, 4);
    base[2] = make_col(12, COL_BYTES, 2, 1, 1, 1, 15, 7);
    base[3] = make_col(14, COL_SINT, 2);
    check_case("16 bytes in four columns", ESZ_16, 4, base, 1);
    c = base;
    check_case("no columns", ESZ_16, 0, c, 0);
    c[1] = '0;
    c[2] = '0;
    c[3] = '0;
    check_case("one column", ESZ_16, 1, c, 1);
    c[3] = make_col(1, COL_UINT, 1);
    check_case("unused column not zero", ESZ_16, 1, c, 0);
    check_case("five columns", ESZ_16, 5, base, 0);
    check_case("entry size 3", 2'd3, 4, base, 0);
    c = base;
    c[0].reserved = 8'h01;
    check_case("reserved bits", ESZ_16, 4, c, 0);
    c = base;
    c[0] = make_col(0, COL_UINT, 3);
    check_case("u24", ESZ_16, 4, c, 0);
    c = base;
    c[1] = make_col(8, COL_F32, 8);
    check_case("f32 of 8 bytes", ESZ_32, 4, c, 0);
    c = base;
    c[0] = make_col(0, COL_F64, 4);
    check_case("f64 of 4 bytes", ESZ_16, 4, c, 0);
    c = base;
    c[0] = make_col(0, col_type_e'(3'd5), 8);
    check_case("type 5", ESZ_16, 4, c, 0);
    c = base;
    c[3] = make_col(15, COL_SINT, 2);
    check_case("column past a 16-byte entry", ESZ_16, 4, c, 0);
    check_case("same column in a 32-byte entry", ESZ_32, 4, c, 1);
    c = base;
    c[2].null_offset = 6'd16;
    check_case("null byte past a 16-byte entry", ESZ_16, 4, c, 0);
    c[2].null_en = 1'b0;
    check_case("null offset without null bit", ESZ_16, 4, c, 0);
    c = base;
    c[3] = make_col(14, COL_SINT, 4);
    check_case("17 bytes of key", ESZ_32, 4, c, 0);
    c[0] = make_col(56, COL_BYTES, 8, 0, 1, 0, 63, 7);
    c[1] = '0;
    c[2] = '0;
    c[3] = '0;
    check_case("last bytes of a 64-byte entry", ESZ_64, 1, c, 1);
    c[0] = make_col(57, COL_BYTES, 8);
    check_case("column past a 64-byte entry", ESZ_64, 1, c, 0);
  endtask

  initial begin
    void'($urandom(32'h6b65_7931));
    cols = '0;
    num_cols = 3'd1;
    esz = ESZ_16;
    in_valid = 1'b0;
    data4 = '0;
    data1 = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    key_check_cases();
    directed();
    float_order(0);
    float_order(1);
    random_vectors(3000);
    model_vectors();
    repeat (KEYNORM_LAT + 1) idle();

    $display("checked %0d keys", checked);
    if (errors == 0) begin
      $display("PASS tb_keynorm");
    end else begin
      $display("FAIL tb_keynorm: %0d errors", errors);
      $fatal(1, "tb_keynorm failed");
    end
    $finish;
  end

endmodule
