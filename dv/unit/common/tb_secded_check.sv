// =============================================================================
// tb_secded_check.sv : SECDED checker against a reference Hsiao code
// =============================================================================

module tb_secded_check #(
    parameter int unsigned DATA_W = 64,
    // 0 generic, 1 tag entry, 2 snoop-filter entry, 3 granule with poison
    parameter int unsigned KIND   = 0,
    parameter int unsigned WORDS  = 4,
    parameter int unsigned STREAM = 1
) (
    output logic done_o
);

  localparam int unsigned KindGeneric = 0;
  localparam int unsigned KindTag = 1;
  localparam int unsigned KindSf = 2;
  localparam int unsigned KindGranule = 3;

  // Reference check width: smallest r with 2^r >= DATA_W + r + 1, plus one
  function automatic int unsigned reference_check_w();
    int unsigned r;
    r = 1;
    while ((1 << r) < DATA_W + r + 1) r++;
    return r + 1;
  endfunction

  localparam int unsigned CheckW = reference_check_w();
  localparam int unsigned CodeW = DATA_W + CheckW;
  localparam logic [CheckW-1:0] PoisonSyndrome = CheckW'(8'h7f);

  // ===========================================================================
  // Devices under test
  // ===========================================================================
  logic [DATA_W-1:0] data;
  logic              poison;
  logic [ CodeW-1:0] codeword;
  logic [ CodeW-1:0] received;
  logic [DATA_W-1:0] decoded;
  logic              single_err;
  logic              double_err;
  logic              poison_seen;
  logic [CheckW-1:0] syndrome;

  if (KIND == KindTag) begin : g_tag
    blr_tag_ecc_enc u_enc (
        .entry_i   (data),
        .codeword_o(codeword)
    );
    blr_tag_ecc_dec u_dec (
        .codeword_i  (received),
        .entry_o     (decoded),
        .single_err_o(single_err),
        .double_err_o(double_err),
        .syndrome_o  (syndrome)
    );
    assign poison_seen = 1'b0;
  end else if (KIND == KindSf) begin : g_sf
    blr_sf_ecc_enc u_enc (
        .entry_i   (data),
        .codeword_o(codeword)
    );
    blr_sf_ecc_dec u_dec (
        .codeword_i  (received),
        .entry_o     (decoded),
        .single_err_o(single_err),
        .double_err_o(double_err),
        .syndrome_o  (syndrome)
    );
    assign poison_seen = 1'b0;
  end else if (KIND == KindGranule) begin : g_granule
    blr_secded72_enc u_enc (
        .data_i    (data),
        .poison_i  (poison),
        .codeword_o(codeword)
    );
    blr_secded72_dec u_dec (
        .codeword_i     (received),
        .data_o         (decoded),
        .corrected_o    (single_err),
        .uncorrectable_o(double_err),
        .poison_o       (poison_seen),
        .syndrome_o     (syndrome)
    );
  end else begin : g_generic
    blr_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i    (data),
        .codeword_o(codeword)
    );
    blr_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .codeword_i  (received),
        .data_o      (decoded),
        .single_err_o(single_err),
        .double_err_o(double_err),
        .syndrome_o  (syndrome)
    );
    assign poison_seen = 1'b0;
  end

  // ===========================================================================
  // Reference code
  // ===========================================================================
  // Column of every codeword bit: data bits take the odd weights from 3 up,
  // each weight in increasing value; check bit k is the unit vector k.
  logic [CheckW-1:0] column[CodeW];

  function automatic int unsigned ones(input logic [CheckW-1:0] value);
    int unsigned count;
    count = 0;
    for (int unsigned position = 0; position < CheckW; position++) count += value[position];
    return count;
  endfunction

  function automatic void build_columns();
    int unsigned next;
    next = 0;
    for (int unsigned weight = 3; weight <= CheckW; weight += 2) begin
      for (int unsigned value = 0; value < (1 << CheckW); value++) begin
        if (ones(CheckW'(value)) == weight && next < DATA_W) begin
          column[next] = CheckW'(value);
          next++;
        end
      end
    end
    if (next != DATA_W) $fatal(1, "%m: reference code has %0d of %0d columns", next, DATA_W);
    for (int unsigned k = 0; k < CheckW; k++) column[DATA_W+k] = CheckW'(1) << k;
  endfunction

  function automatic logic [CodeW-1:0] reference_encode(input logic [DATA_W-1:0] value,
                                                        input bit poisoned);
    logic [CheckW-1:0] check;
    check = '0;
    for (int unsigned position = 0; position < DATA_W; position++) begin
      if (value[position]) check ^= column[position];
    end
    if (poisoned) check ^= PoisonSyndrome;
    return {check, value};
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] value;
    for (int unsigned position = 0; position < DATA_W; position++) value[position] = 1'($urandom());
    return value;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  int unsigned checks;
  int unsigned poison_double_miscorrected;
  int unsigned poison_double_uncorrectable;

  task automatic expect_outcome(input string what, input logic [DATA_W-1:0] expected_data,
                                input bit expected_single, input bit expected_double,
                                input bit expected_poison,
                                input logic [CheckW-1:0] expected_syndrome);
    #1;
    if (single_err !== expected_single || double_err !== expected_double ||
        poison_seen !== expected_poison || syndrome !== expected_syndrome ||
        (!expected_double && decoded !== expected_data))
      $fatal(
          1,
          "%m: %s: data %h single %b double %b poison %b syndrome %h, expected %h %b %b %b %h",
          what,
          decoded,
          single_err,
          double_err,
          poison_seen,
          syndrome,
          expected_data,
          expected_single,
          expected_double,
          expected_poison,
          expected_syndrome
      );
    checks++;
  endtask

  // One data word, clean or poisoned, with no, every single and every double flip
  task automatic check_word(input logic [DATA_W-1:0] value, input bit poisoned);
    logic [ CodeW-1:0] expected;
    logic [CheckW-1:0] base;
    data     = value;
    poison   = poisoned;
    expected = reference_encode(value, poisoned);
    base     = poisoned ? PoisonSyndrome : '0;
    #1;
    if (codeword !== expected) $fatal(1, "%m: encoded %h, expected %h", codeword, expected);

    received = codeword;
    expect_outcome("clean", value, 1'b0, 1'b0, poisoned, base);

    for (int unsigned first = 0; first < CodeW; first++) begin
      received = codeword ^ (CodeW'(1) << first);
      if (!poisoned) begin
        expect_outcome($sformatf("flip %0d", first), value, 1'b1, 1'b0, 1'b0, column[first]);
      end else begin
        // Poison plus one flip reads as uncorrectable, never as poison
        expect_outcome($sformatf("poison, flip %0d", first), value, 1'b0, 1'b1, 1'b0,
                       base ^ column[first]);
      end
    end

    for (int unsigned first = 0; first < CodeW; first++) begin
      for (int unsigned second = first + 1; second < CodeW; second++) begin
        received = codeword ^ (CodeW'(1) << first) ^ (CodeW'(1) << second);
        if (!poisoned) begin
          expect_outcome($sformatf("flips %0d %0d", first, second), value, 1'b0, 1'b1, 1'b0,
                         column[first] ^ column[second]);
        end else begin
          // Outside the code's guarantee: only require that the granule is
          // never passed as clean, and count the outcomes
          #1;
          if (syndrome !== (base ^ column[first] ^ column[second]))
            $fatal(1, "%m: poison, flips %0d %0d: syndrome %h", first, second, syndrome);
          if (!single_err && !double_err && !poison_seen)
            $fatal(1, "%m: poison, flips %0d %0d: reported clean", first, second);
          if (single_err) poison_double_miscorrected++;
          else poison_double_uncorrectable++;
          checks++;
        end
      end
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin : stimulus
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 1000 + STREAM));
    done_o                      = 1'b0;
    checks                      = 0;
    poison_double_miscorrected  = 0;
    poison_double_uncorrectable = 0;
    poison                      = 1'b0;
    build_columns();

    if (CheckW != blr_pkg::secded_check_w(DATA_W))
      $fatal(
          1, "%m: package check width %0d, reference %0d", blr_pkg::secded_check_w(DATA_W), CheckW
      );

    check_word('0, 1'b0);
    check_word('1, 1'b0);
    for (int unsigned word = 0; word < WORDS; word++) check_word(random_data(), 1'b0);

    if (KIND == KindGranule) begin
      check_word('0, 1'b1);
      for (int unsigned word = 0; word < WORDS; word++) check_word(random_data(), 1'b1);
      $display("%m: poison with two flips: %0d miscorrected, %0d uncorrectable",
               poison_double_miscorrected, poison_double_uncorrectable);
    end
    $display("%m: (%0d,%0d) kind %0d, %0d decodes checked", CodeW, DATA_W, KIND, checks);
    done_o = 1'b1;
  end

endmodule
