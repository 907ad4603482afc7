// Checks of the reciprocal and square root against closed-form reference functions.
module tb_qrd_arith #(
    parameter int RECIP_IN_W = 16,
    parameter int RECIP_FI = 10,
    parameter int RECIP_FO = 14,
    parameter int RECIP_WO = 24,
    parameter int SQRT_IN_W = 30,
    parameter int RANDOM_COUNT = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   checked
);

  localparam int SQRT_OUT_W = (SQRT_IN_W + 1) / 2;
  localparam int DRAIN_CYCLES = 64;

  // REFERENCE MODELS
  function automatic longint ref_recip(input longint v, input int fi, input int fo, input int wo);
    longint m;
    longint x;
    longint e;
    longint t;
    longint divisor;
    int p;
    int sh;
    longint limit;
    limit = (longint'(1) << wo) - 1;
    if (v == 0) return limit;
    p = 0;
    for (int bit_index = 0; bit_index < 63; bit_index++)
    if (v >= (longint'(1) << bit_index)) p = bit_index;
    m = (p >= 15) ? (v >>> (p - 15)) : (v <<< (15 - p));
    divisor = 129 + 2 * ((m >>> 9) & 63);
    x = ((longint'(1) << 23) + divisor / 2) / divisor;
    for (int iteration = 0; iteration < 2; iteration++) begin
      e = (m * x) >>> 15;
      t = (longint'(1) << 17) - e;
      x = (x * t) >>> 16;
      if (x < 0) x = 0;
      if (x > (longint'(1) << 17) - 1) x = (longint'(1) << 17) - 1;
    end
    sh = fi + fo - p - 16;
    x  = (sh >= 0) ? (x <<< sh) : (x >>> (-sh));
    return (x > limit) ? limit : x;
  endfunction

  function automatic longint ref_isqrt(input longint v);
    longint root;
    root = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      if ((root + (longint'(1) << bit_index)) * (root + (longint'(1) << bit_index)) <= v)
        root += longint'(1) << bit_index;
    end
    return root;
  endfunction

  // DEVICES UNDER TEST
  logic recip_in_valid;
  logic [RECIP_IN_W-1:0] recip_in_value;
  logic recip_out_valid;
  logic [RECIP_WO-1:0] recip_out_value;
  logic sqrt_in_valid;
  logic [SQRT_IN_W-1:0] sqrt_in_value;
  logic sqrt_out_valid;
  logic [SQRT_OUT_W-1:0] sqrt_out_value;

  tgl_nr_recip #(
      .IN_W(RECIP_IN_W),
      .FI  (RECIP_FI),
      .FO  (RECIP_FO),
      .WO  (RECIP_WO)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_in_valid),
      .in_value (recip_in_value),
      .out_valid(recip_out_valid),
      .out_value(recip_out_value)
  );

  tgl_isqrt #(
      .IN_W(SQRT_IN_W)
  ) u_isqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sqrt_in_valid),
      .in_value (sqrt_in_value),
      .out_valid(sqrt_out_valid),
      .out_value(sqrt_out_value)
  );

  // STIMULUS
  longint recip_sent [$];
  longint sqrt_sent  [$];
  logic   recip_done;
  logic   sqrt_done;

  initial begin
    recip_in_valid = 1'b0;
    recip_in_value = '0;
    recip_done = 1'b0;
    wait (rst_n);
    @(posedge clk);
    for (longint value = 0; value < (longint'(1) << RECIP_IN_W); value++) begin
      // gaps check that the pipeline ignores idle cycles
      if (value % 97 == 5) begin
        recip_in_valid <= 1'b0;
        @(posedge clk);
      end
      recip_in_valid <= 1'b1;
      recip_in_value <= RECIP_IN_W'(value);
      recip_sent.push_back(value);
      @(posedge clk);
    end
    recip_in_valid <= 1'b0;
    recip_done = 1'b1;
  end

  initial begin
    longint value;
    longint root;
    sqrt_in_valid = 1'b0;
    sqrt_in_value = '0;
    sqrt_done = 1'b0;
    wait (rst_n);
    @(posedge clk);
    for (int count = 0; count < RANDOM_COUNT; count++) begin
      case (count % 4)
        0: value = {$urandom, $urandom} & ((longint'(1) << SQRT_IN_W) - 1);
        1: begin
          root  = longint'($urandom_range((1 << SQRT_OUT_W) - 1));
          value = root * root - longint'($urandom_range(1));
        end
        2: value = longint'(count);
        default: value = ((longint'(1) << SQRT_IN_W) - 1) - longint'(count);
      endcase
      if (value < 0) value = 0;
      if (value >= (longint'(1) << SQRT_IN_W)) value = (longint'(1) << SQRT_IN_W) - 1;
      sqrt_in_valid <= 1'b1;
      sqrt_in_value <= SQRT_IN_W'(value);
      sqrt_sent.push_back(value);
      @(posedge clk);
    end
    sqrt_in_valid <= 1'b0;
    sqrt_done = 1'b1;
  end

  // CHECKS
  initial begin
    errors = 0;
    checked = 0;
    done = 1'b0;
  end

  initial begin
    forever begin
      @(posedge clk);
      check_outputs();
    end
  end

  task automatic check_outputs();
    if (rst_n && recip_out_valid) begin
      longint value;
      longint expected;
      value = recip_sent.pop_front();
      expected = ref_recip(value, RECIP_FI, RECIP_FO, RECIP_WO);
      checked++;
      if (longint'(recip_out_value) != expected) begin
        errors++;
        if (errors < 10) $error("recip(%0d) = %0d, expected %0d", value, recip_out_value, expected);
      end
    end
    if (rst_n && sqrt_out_valid) begin
      longint value;
      longint expected;
      value = sqrt_sent.pop_front();
      expected = ref_isqrt(value);
      checked++;
      if (longint'(sqrt_out_value) != expected) begin
        errors++;
        if (errors < 10) $error("isqrt(%0d) = %0d, expected %0d", value, sqrt_out_value, expected);
      end
    end
  endtask

  initial begin
    wait (recip_done && sqrt_done);
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (recip_sent.size() != 0 || sqrt_sent.size() != 0) begin
      errors++;
      $error("arithmetic results missing: %0d reciprocals, %0d roots", recip_sent.size(),
             sqrt_sent.size());
    end
    done = 1'b1;
  end

endmodule
