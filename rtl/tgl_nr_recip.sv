// Pipelined Newton-Raphson reciprocal with a 64-entry seed table.
module tgl_nr_recip #(
    parameter int IN_W = 16,  // input code width, unsigned
    parameter int FI   = 10,  // input fraction bits
    parameter int FO   = 14,  // output fraction bits
    parameter int WO   = 24   // output width, unsigned
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            in_valid,
    input  logic [IN_W-1:0] in_value,
    output logic            out_valid,
    output logic [  WO-1:0] out_value
);

  localparam int LATENCY = 6;
  localparam int P_W = $clog2(IN_W) + 1;
  localparam int M_W = 16;  // mantissa in [2^15, 2^16)
  localparam int X_W = 17;  // estimate, U1.16
  localparam int E_W = 19;  // product m * x >> 15
  localparam int T_W = E_W + 1;  // signed correction
  localparam int NORM_W = (IN_W > M_W) ? IN_W : M_W;
  localparam int SHIFT_MAX = (FI + FO > M_W) ? FI + FO - M_W : 0;
  localparam int WIDE_W = X_W + SHIFT_MAX;
  localparam int SEED_NUMERATOR = 1 << 23;

  typedef logic [X_W-1:0] seed_table_t[64];

  // SEED TABLE
  function automatic seed_table_t seed_table();
    seed_table_t table_value;
    for (int idx = 0; idx < 64; idx++) begin
      table_value[idx] = X_W'((SEED_NUMERATOR + (129 + 2 * idx) / 2) / (129 + 2 * idx));
    end
    return table_value;
  endfunction

  localparam seed_table_t SEED = seed_table();

  function automatic logic [X_W-1:0] usat_x(input logic signed [X_W+T_W-1:0] value);
    if (value < 0) return '0;
    if (value > (X_W + T_W)'((1 << X_W) - 1)) return '1;
    return value[X_W-1:0];
  endfunction

  function automatic logic [X_W-1:0] nr_step(input logic [X_W-1:0] x, input logic [E_W-1:0] e);
    logic signed [T_W-1:0] t;
    logic signed [X_W+T_W-1:0] product;
    t = T_W'(1 << 17) - $signed({1'b0, e});
    product = $signed({1'b0, x}) * t;
    return usat_x(product >>> 16);
  endfunction

  function automatic logic [E_W-1:0] error_term(input logic [M_W-1:0] m, input logic [X_W-1:0] x);
    logic [M_W+X_W-1:0] product;
    product = m * x;
    return E_W'(product >> 15);
  endfunction

  // NORMALIZE
  logic [P_W-1:0] lead;
  logic [NORM_W-1:0] aligned;
  logic [M_W-1:0] mantissa;

  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (in_value[bit_index]) lead = P_W'(bit_index);
    end
    aligned  = NORM_W'(in_value) << (NORM_W - 1 - int'(lead));
    mantissa = M_W'(aligned >> (NORM_W - M_W));
  end

  // PIPELINE
  logic [LATENCY-1:0] valid_pipe;
  logic [LATENCY-2:0] zero_pipe;
  logic [P_W-1:0] lead_pipe[LATENCY-1];
  logic [M_W-1:0] m_pipe[3];
  logic [X_W-1:0] x0;
  logic [E_W-1:0] e0;
  logic [X_W-1:0] x1;
  logic [E_W-1:0] e1;
  logic [X_W-1:0] x2;
  logic [X_W-1:0] x1_keep;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    zero_pipe <= {zero_pipe[LATENCY-3:0], in_value == '0};
    lead_pipe[0] <= lead;
    for (int stage = 1; stage < LATENCY - 1; stage++) lead_pipe[stage] <= lead_pipe[stage-1];

    // seed and first error
    m_pipe[0] <= mantissa;
    m_pipe[1] <= m_pipe[0];
    m_pipe[2] <= m_pipe[1];
    x0 <= SEED[m_pipe[0][14:9]];
    e0 <= error_term(m_pipe[0], SEED[m_pipe[0][14:9]]);

    // two iterations
    x1 <= nr_step(x0, e0);
    x1_keep <= x1;
    e1 <= error_term(m_pipe[2], x1);
    x2 <= nr_step(x1_keep, e1);
  end

  // DENORMALIZE
  logic signed [P_W+8:0] shift;
  logic [WIDE_W-1:0] wide;

  always_comb begin
    shift = (P_W + 9)'(FI + FO - M_W) - (P_W + 9)'(lead_pipe[LATENCY-2]);
    if (shift >= 0) wide = WIDE_W'(x2) << shift;
    else wide = WIDE_W'(x2) >> (-shift);
  end

  always_ff @(posedge clk) begin
    if (zero_pipe[LATENCY-2]) out_value <= '1;
    else if (WIDE_W > WO && |(wide >> WO)) out_value <= '1;
    else out_value <= WO'(wide);
  end

  assign out_valid = valid_pipe[LATENCY-1];

endmodule
