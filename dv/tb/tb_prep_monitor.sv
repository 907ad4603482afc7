module tb_prep_monitor
  import tgl_pkg::*;
#(
    parameter bit ENABLE = 1'b1,
    parameter bit BOUNDS_BEAT = 1'b1,  // a BOUNDS beat follows the last T beat on prep_out
    parameter int MAX_MESSAGES = 40,
    parameter int EXTENSION_W = MAX_LEVELS * MAX_LEVELS * 32  // Q2^T sigma I after the rotations, S11.20
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 dp_reset,
           tgl_mat_if.monitor                    mat,
           tgl_prep_if.monitor                   prep_in,
           tgl_prep_if.monitor                   prep_out,
    input  logic                                 extension_valid,
    input  logic               [EXTENSION_W-1:0] extension,
    output int                                   checked,
    output int                                   failed
);

  localparam int OUT_BEATS = BOUNDS_BEAT ? PREP_BEATS_LR : PREP_BEATS_LLL;
  localparam int Q_COLUMNS = 2 * MAX_PORTS;
  localparam int ROW_W = MAX_LAYERS * 2 * DATA_W;
  localparam real H_SCALE = 2.0 ** (-H_FRAC);
  localparam real R_SCALE = 2.0 ** (-R_FRAC);
  localparam real Q_SCALE = 2.0 ** (-Q_FRAC);
  localparam real SIGMA_SCALE = 2.0 ** (-SIGMA_FRAC);
  localparam real TOLERANCE = 2.0 ** (-5);
  localparam real EXTENSION_SCALE = 2.0 ** (-20);
  localparam real SINGULAR_ROW_NORM = 0.25;  // of a row of the inverse of the QR's R, in codes

  typedef struct packed {
    logic [MAX_LEVELS-1:0][MAX_LEVELS-1:0][DATA_W-1:0] r;  // r[i][l], the QR's R as it enters
    logic [MAX_LEVELS-1:0]                             r_nonzero;
    logic [MAX_LEVELS-1:0]                             q_nonzero;
    logic                                              r_saturated;
  } input_rows_t;

  int                                matrices_seen;
  int                                resets_seen;
  int                                messages;
  int                                numeric_skipped;
  int                                exact_checked;
  int                                gram_checked;
  int                                noted;            // contexts noted past the format limits
  int                                singular_seen;
  int                                singular_excused; // singular with DEGENERATE or OVERFLOW
  bit                                word_limits;      // +lll_word_limits

  // MATRICES INTO THE QR
  logic        [MAX_PORTS*ROW_W-1:0] mat_rows;
  logic        [MAX_PORTS*ROW_W-1:0] mat_queue       [         $];
  mat_hdr_t                          mat_hdr_queue   [         $];

  // EXTENSION PRODUCTS FROM THE TESTBENCH
  logic        [    EXTENSION_W-1:0] extension_queue [         $];

  // QR BEATS INTO THE REDUCTION
  input_rows_t                       in_rows;
  input_rows_t                       in_queue        [         $];

  // REDUCED CONTEXT OUT
  int                                beat;
  int                                t_out           [MAX_LEVELS] [MAX_LEVELS];
  int                                tinv_out        [MAX_LEVELS] [MAX_LEVELS];
  int                                r_out           [MAX_LEVELS] [MAX_LEVELS];
  int                                q_out           [MAX_LEVELS] [ Q_COLUMNS];
  int                                zmin_out        [MAX_LEVELS];
  int                                zmax_out        [MAX_LEVELS];
  mat_hdr_t                          hdr_first;
  lll_status_t                       status_first;
  logic                              context_bad;

  // SINGULAR VERDICTS
  // The readback check never sees the QR's R, so the testbench takes the verdict of each context from here. It
  // is valid for one cycle, with the context just checked.
  logic                              verdict_valid;
  logic              [     PRB_W:0]  verdict_context;  // {bank, PRB}
  logic                              verdict_singular;

  initial begin
    checked = 0;
    failed = 0;
    matrices_seen = 0;
    resets_seen = 0;
    messages = 0;
    numeric_skipped = 0;
    exact_checked = 0;
    gram_checked = 0;
    noted = 0;
    singular_seen = 0;
    singular_excused = 0;
    verdict_valid = 1'b0;
    verdict_context = '0;
    verdict_singular = 1'b0;
    word_limits = $test$plusargs("lll_word_limits");
    beat = 0;
    in_rows = '0;
    mat_rows = '0;
  end

  function automatic string context_text();
    return $sformatf("context %0d (%0d swaps, CAP %0b, OVERFLOW %0b, DEGENERATE %0b, sigma^2 %0d)", checked + failed,
                     status_first.swaps, status_first.cap_reached, status_first.overflow, status_first.degenerate,
                     hdr_first.sigma2);
  endfunction

  function automatic void report(input string text);
    context_bad = 1'b1;
    messages++;
    if (messages <= MAX_MESSAGES) $error("tb_prep_monitor: %s: %s", context_text(), text);
  endfunction

  // BEAT ORDER
  function automatic void expected_beat(input int number, output prep_kind_e kind,
                                        output int index);
    int position;
    position = number;
    if (position < PREP_T_BEATS) begin
      kind  = PREP_TINV;
      index = position;
      return;
    end
    position -= PREP_T_BEATS;
    if (position < PREP_T_BEATS) begin
      kind  = PREP_T;
      index = position;
      return;
    end
    position -= PREP_T_BEATS;
    if (BOUNDS_BEAT) begin
      if (position == 0) begin
        kind  = PREP_BOUNDS;
        index = 0;
        return;
      end
      position -= 1;
    end
    if (position < 2) begin
      kind  = PREP_DIAG;
      index = position;
    end else if (position < 2 + MAX_LEVELS) begin
      kind  = PREP_RCOL;
      index = position - 2;
    end else begin
      kind  = PREP_QROW;
      index = position - 2 - MAX_LEVELS;
    end
  endfunction

  // BEAT CAPTURE
  task automatic capture_out_beat();
    prep_kind_e kind;
    int index;

    if (beat == 0) begin
      context_bad = 1'b0;
      hdr_first = prep_out.hdr;
      status_first = prep_out.status;
    end
    expected_beat(beat, kind, index);
    if (prep_out.kind !== kind || int'(prep_out.index) != index) begin
      report($sformatf(
             "beat %0d is kind %0d index %0d, expected kind %0d index %0d",
             beat,
             prep_out.kind,
             prep_out.index,
             kind,
             index
             ));
    end
    if (prep_out.last !== (beat == OUT_BEATS - 1))
      report($sformatf("last is %b on beat %0d", prep_out.last, beat));
    if (prep_out.hdr !== hdr_first) report($sformatf("header changes on beat %0d", beat));
    if (prep_out.status !== status_first) report($sformatf("status changes on beat %0d", beat));

    case (prep_out.kind)
      PREP_TINV, PREP_T: begin
        for (int i = 0; i < 2; i++) begin
          for (int j = 0; j < MAX_LEVELS; j++) begin
            int value;
            value = int'($signed(prep_out.data[256*i+T_W*j+:T_W]));
            if (prep_out.kind == PREP_T) t_out[2*prep_out.index+i][j] = value;
            else tinv_out[2*prep_out.index+i][j] = value;
          end
        end
      end
      PREP_BOUNDS: begin
        for (int l = 0; l < MAX_LEVELS; l++) begin
          zmin_out[l] = int'($signed(prep_out.data[8*l+:8]));
          zmax_out[l] = int'($signed(prep_out.data[128+8*l+:8]));
        end
      end
      PREP_RCOL: begin
        for (int i = 0; i < MAX_LEVELS; i++)
        r_out[i][prep_out.index] = int'($signed(prep_out.data[16*i+:16]));
      end
      PREP_QROW: begin
        for (int m = 0; m < Q_COLUMNS; m++)
        q_out[prep_out.index][m] = int'($signed(prep_out.data[16*m+:16]));
      end
      default: ;
    endcase
  endtask

  task automatic capture_in_beat();
    if (prep_in.kind == PREP_RCOL) begin
      for (int i = 0; i < MAX_LEVELS; i++) begin
        logic signed [DATA_W-1:0] value;
        value = $signed(prep_in.data[16*i+:16]);
        in_rows.r[i][prep_in.index] = value;
        if (value != 0) in_rows.r_nonzero[i] = 1'b1;
        if (value == 16'sh7fff || value == 16'sh8000) in_rows.r_saturated = 1'b1;
      end
    end
    if (prep_in.kind == PREP_QROW && prep_in.data[Q_COLUMNS*DATA_W-1:0] != '0) begin
      in_rows.q_nonzero[prep_in.index] = 1'b1;
    end
    if (prep_in.last) begin
      in_queue.push_back(in_rows);
      in_rows = '0;
    end
  endtask

  // INTEGER INVARIANTS
  // T Tinv = I with integer entries also gives det T = +-1.
  task automatic check_integers(input int n, input mod_e modulation, input int cap);
    int low;
    int high;
    int mismatches;
    string first_mismatch;

    for (int i = 0; i < MAX_LEVELS; i++) begin
      for (int j = 0; j < MAX_LEVELS; j++) begin
        if (t_out[i][j] < -T_MAX || t_out[i][j] > T_MAX || tinv_out[i][j] < -T_MAX || tinv_out[i][j] > T_MAX)
          report($sformatf("T[%0d][%0d] = %0d or Tinv = %0d outside [-%0d, %0d]", i, j, t_out[i][j],
                           tinv_out[i][j], T_MAX, T_MAX));
        if ((i >= n || j >= n) && (t_out[i][j] != int'(i == j) || tinv_out[i][j] != int'(i == j)))
          report($sformatf("T or Tinv [%0d][%0d] is not the identity beyond level %0d", i, j, n));
      end
    end

    mismatches = 0;
    for (int i = 0; i < MAX_LEVELS; i++) begin
      for (int j = 0; j < MAX_LEVELS; j++) begin
        longint product;
        product = 0;
        for (int m = 0; m < MAX_LEVELS; m++) product += longint'(t_out[i][m]) * tinv_out[m][j];
        if (product != longint'(i == j)) begin
          if (mismatches == 0) first_mismatch = $sformatf("(T Tinv)[%0d][%0d] = %0d", i, j, product);
          mismatches++;
        end
      end
    end
    if (mismatches != 0)
      report($sformatf("T Tinv differs from I in %0d entries, first %s", mismatches, first_mismatch));

    // Bounds from the rows of Tinv, clamped to the range of the lattice integers
    for (int l = 0; l < MAX_LEVELS; l++) begin
      low  = 0;
      high = 0;
      for (int j = 0; j < n; j++) begin
        low += tinv_out[l][j] * ((tinv_out[l][j] > 0) ? int'(omega_min(
            modulation
        )) : int'(omega_max(
            modulation
        )));
        high += tinv_out[l][j] * ((tinv_out[l][j] > 0) ? int'(omega_max(
            modulation
        )) : int'(omega_min(
            modulation
        )));
      end
      if (low < -Z_MAX) low = -Z_MAX;
      if (high > Z_MAX) high = Z_MAX;
      if (l >= n) begin
        low  = int'(omega_min(modulation));
        high = int'(omega_max(modulation));
      end
      if (BOUNDS_BEAT && (zmin_out[l] != low || zmax_out[l] != high)) begin
        report($sformatf(
               "BOUNDS level %0d is [%0d, %0d], expected [%0d, %0d]",
               l,
               zmin_out[l],
               zmax_out[l],
               low,
               high
               ));
      end
    end

    // status
    if (int'(status_first.swaps) > cap)
      report($sformatf("%0d swaps above the cap of %0d", status_first.swaps, cap));
    if (status_first.cap_reached && int'(status_first.swaps) != cap)
      report($sformatf("CAP with %0d swaps and a cap of %0d", status_first.swaps, cap));
  endtask

  // SINGULAR BASIS
  // A zero diagonal entry of the QR's R in the leading n dimensions, or a row of its inverse, taken on the codes
  // by back substitution, with a norm above 1/4. The verdict depends on R alone, whatever sigma^2.
  function automatic bit singular_basis(input int n, input input_rows_t rows);
    real inverse[MAX_LEVELS][MAX_LEVELS];

    for (int i = 0; i < n; i++) if (rows.r[i][i] == '0) return 1'b1;

    for (int j = 0; j < n; j++) begin
      for (int i = n - 1; i >= 0; i--) begin
        real sum;
        sum = (i == j) ? 1.0 : 0.0;
        for (int k = i + 1; k < n; k++) sum -= real'($signed(rows.r[i][k])) * inverse[k][j];
        inverse[i][j] = sum / real'($signed(rows.r[i][i]));
      end
    end

    for (int i = 0; i < n; i++) begin
      real norm2;
      norm2 = 0.0;
      for (int j = 0; j < n; j++) norm2 += inverse[i][j] * inverse[i][j];
      if (norm2 > SINGULAR_ROW_NORM * SINGULAR_ROW_NORM) return 1'b1;
    end
    return 1'b0;
  endfunction

  // REDUCTION CONDITIONS
  // A singular basis excuses both when its context ends with DEGENERATE or OVERFLOW, and a singular basis with
  // neither must meet both. CAP excuses the Lovasz condition, and the size condition only when a final group
  // was not made, which the context shows as OVERFLOW with CAP. A d saturated under CAP shows the same way and
  // is excused with it. DEGENERATE and OVERFLOW excuse nothing by themselves.
  task automatic check_reduction(input int n, input bit singular);
    string size_breaks[$];
    string lovasz_breaks[$];
    bit    group_dropped;
    bit    excused;

    for (int i = 0; i < MAX_LEVELS; i++) begin
      if (r_out[i][i] < 0) report($sformatf("R[%0d][%0d] = %0d is negative", i, i, r_out[i][i]));
      for (int k = 0; k < i; k++) begin
        if (r_out[i][k] != 0)
          report($sformatf("R[%0d][%0d] = %0d below the diagonal", i, k, r_out[i][k]));
      end
    end

    group_dropped = status_first.cap_reached && status_first.overflow;
    excused = singular && (status_first.degenerate || status_first.overflow);
    if (excused) begin
      singular_excused++;
      return;
    end
    for (int j = 0; j < n && !group_dropped; j++) begin
      for (int k = j + 1; k < n; k++) begin
        real limit;
        limit = r_out[j][j] / 2.0 + r_out[j][j] * 2.0 ** (-6) + 2.0;
        if ((r_out[j][k] < 0 ? -r_out[j][k] : r_out[j][k]) > limit)
          size_breaks.push_back($sformatf("R[%0d][%0d] = %0d, limit %0.1f", j, k, r_out[j][k], limit));
      end
    end

    if (!status_first.cap_reached) begin
      for (int k = 1; k < n; k++) begin
        longint b2;
        longint a2;
        longint c2;
        b2 = longint'(r_out[k-1][k-1]) * r_out[k-1][k-1];
        a2 = longint'(r_out[k-1][k]) * r_out[k-1][k];
        c2 = longint'(r_out[k][k]) * r_out[k][k];
        // 3 b^2 <= 4 (a^2 + c^2) + b^2 / 64 + 256, scaled by 64 to stay in integers
        if (192 * b2 > 256 * (a2 + c2) + b2 + 64 * 256)
          lovasz_breaks.push_back($sformatf(
                                  "k = %0d, R[k-1][k-1] = %0d, R[k-1][k] = %0d, R[k][k] = %0d",
                                  k,
                                  r_out[k-1][k-1],
                                  r_out[k-1][k],
                                  r_out[k][k]
                                  ));
      end
    end

    // A group refused for a word of R ends with OVERFLOW and can break the size condition. Under
    // +lll_word_limits its context is noted and counted instead of failed.
    if (word_limits && status_first.overflow) begin
      if (size_breaks.size() != 0)
        $display("tb_prep_monitor: %s: size condition broken, noted past the format limits (+lll_word_limits)",
                 context_text());
      if (lovasz_breaks.size() != 0)
        $display("tb_prep_monitor: %s: Lovasz condition broken, noted past the format limits (+lll_word_limits)",
                 context_text());
      if (size_breaks.size() != 0 || lovasz_breaks.size() != 0) noted++;
      return;
    end
    foreach (size_breaks[i]) report({"size condition broken, ", size_breaks[i]});
    foreach (lovasz_breaks[i]) report({"Lovasz condition broken, ", lovasz_breaks[i]});
  endtask

  // ROWS AGAINST THE INPUT
  task automatic check_rows(input int n, input input_rows_t rows_in);
    int r_zero_in;
    int q_zero_in;
    int r_zero_out;
    int q_zero_out;

    r_zero_in  = 0;
    q_zero_in  = 0;
    r_zero_out = 0;
    q_zero_out = 0;
    for (int i = 0; i < n; i++) begin
      logic r_any;
      logic q_any;
      r_any = 1'b0;
      q_any = 1'b0;
      for (int k = 0; k < MAX_LEVELS; k++) r_any |= (r_out[i][k] != 0);
      for (int m = 0; m < Q_COLUMNS; m++) q_any |= (q_out[i][m] != 0);
      r_zero_in += int'(!rows_in.r_nonzero[i]);
      q_zero_in += int'(!rows_in.q_nonzero[i]);
      r_zero_out += int'(!r_any);
      q_zero_out += int'(!q_any);
    end
    if (r_zero_out > r_zero_in || q_zero_out > q_zero_in) begin
      report($sformatf(
             "rows wiped: %0d zero rows of R and %0d of Q out, %0d and %0d in",
             r_zero_out,
             q_zero_out,
             r_zero_in,
             q_zero_in
             ));
    end
    if (status_first.degenerate && q_zero_out != 0)
      report($sformatf("DEGENERATE with %0d zero rows of Q", q_zero_out));
  endtask

  // R AGAINST THE EXTENDED CHANNEL
  // The QR keeps no rows of Q for the sigma I part of the extended channel. Their product is taken
  // from the extension port when the testbench has it, and is zero at sigma = 0. Otherwise
  // R^T R = T^T (H^T H + sigma^2 I) T is checked instead, with the tolerance squared.
  task automatic check_numeric(
      input int n, input mat_hdr_t hdr, input logic [MAX_PORTS*ROW_W-1:0] rows,
      input logic saturated, input logic have_sigma_part, input logic [EXTENSION_W-1:0] sigma_part);
    real h[2*MAX_PORTS][MAX_LEVELS];
    real ht[2*MAX_PORTS][MAX_LEVELS];
    real column_sum[MAX_LEVELS];
    real sigma;
    real r_max;
    int ports;
    int layers;

    if (status_first.overflow || saturated) begin
      numeric_skipped++;
      return;
    end

    // real form of the sorted channel, entries past the job's ports and layers taken as zero
    ports  = int'(hdr.ports);
    layers = int'(hdr.layers);
    for (int k = 0; k < MAX_PORTS; k++) begin
      for (int j = 0; j < MAX_LAYERS; j++) begin
        real re;
        real im;
        re = 0.0;
        im = 0.0;
        if (k < ports && j < layers) begin
          re = $signed(rows[k*ROW_W+32*j+:16]) * H_SCALE;
          im = $signed(rows[k*ROW_W+32*j+16+:16]) * H_SCALE;
        end
        h[2*k][2*j] = re;
        h[2*k][2*j+1] = -im;
        h[2*k+1][2*j] = im;
        h[2*k+1][2*j+1] = re;
      end
    end
    sigma = hdr.sigma * SIGMA_SCALE;

    r_max = 0.0;
    for (int i = 0; i < n; i++) begin
      for (int k = 0; k < n; k++) begin
        if ((r_out[i][k] < 0 ? -r_out[i][k] : r_out[i][k]) * R_SCALE > r_max)
          r_max = (r_out[i][k] < 0 ? -r_out[i][k] : r_out[i][k]) * R_SCALE;
      end
    end
    for (int k = 0; k < n; k++) begin
      column_sum[k] = 0.0;
      for (int j = 0; j < n; j++) column_sum[k] += (t_out[j][k] < 0) ? -t_out[j][k] : t_out[j][k];
    end

    // H T
    for (int m = 0; m < 2 * MAX_PORTS; m++) begin
      for (int k = 0; k < n; k++) begin
        ht[m][k] = 0.0;
        for (int c = 0; c < n; c++) ht[m][k] += h[m][c] * t_out[c][k];
      end
    end

    if (have_sigma_part || hdr.sigma == 0) begin
      for (int i = 0; i < n; i++) begin
        for (int k = 0; k < n; k++) begin
          real product;
          real limit;
          product = 0.0;
          for (int m = 0; m < 2 * MAX_PORTS; m++) product += q_out[i][m] * Q_SCALE * ht[m][k];
          if (have_sigma_part) begin
            for (int c = 0; c < n; c++) begin
              product += $signed(sigma_part[(MAX_LEVELS*i+c)*32+:32]) * EXTENSION_SCALE *
                  t_out[c][k];
            end
          end
          limit = TOLERANCE * (1.0 + r_max) * column_sum[k];
          if (r_out[i][k] * R_SCALE - product > limit || product - r_out[i][k] * R_SCALE > limit)
            report($sformatf(
                   "R[%0d][%0d] = %f, Q^T Hbar T = %f, limit %f",
                   i,
                   k,
                   r_out[i][k] * R_SCALE,
                   product,
                   limit
                   ));
        end
      end
      exact_checked++;
      return;
    end

    for (int j = 0; j < n; j++) begin
      for (int k = 0; k < n; k++) begin
        real from_r;
        real from_h;
        real limit;
        from_r = 0.0;
        for (int i = 0; i < n; i++) from_r += r_out[i][j] * R_SCALE * r_out[i][k] * R_SCALE;
        from_h = 0.0;
        for (int m = 0; m < 2 * MAX_PORTS; m++) from_h += ht[m][j] * ht[m][k];
        for (int c = 0; c < n; c++) from_h += sigma * sigma * t_out[c][j] * t_out[c][k];
        limit = TOLERANCE * (1.0 + r_max) * (1.0 + r_max) * column_sum[j] * column_sum[k];
        if (from_r - from_h > limit || from_h - from_r > limit)
          report(
              $sformatf(
              "(R^T R)[%0d][%0d] = %f, from the channel %f, limit %f", j, k, from_r, from_h, limit
              ));
      end
    end
    gram_checked++;
  endtask

  task automatic check_context();
    int n;
    bit singular;
    input_rows_t rows_in;
    mat_hdr_t mat_hdr;
    logic [MAX_PORTS*ROW_W-1:0] rows;

    n = 2 * int'(hdr_first.layers);
    if (n < 2 || n > MAX_LEVELS) begin
      report($sformatf("layer count %0d in the header", hdr_first.layers));
      n = MAX_LEVELS;
    end
    check_integers(n, hdr_first.modulation, int'(hdr_first.swap_cap));

    if (in_queue.size() == 0 || mat_queue.size() == 0) begin
      report("no matrix or QR context seen for this context");
      check_reduction(n, 1'b0);
    end else begin
      rows_in = in_queue.pop_front();
      rows = mat_queue.pop_front();
      mat_hdr = mat_hdr_queue.pop_front();
      singular = singular_basis(n, rows_in);
      if (singular) singular_seen++;
      verdict_valid = 1'b1;
      verdict_context = {hdr_first.bank, hdr_first.prb};
      verdict_singular = singular;
      check_reduction(n, singular);

      // A dropped group and a saturated d add the error mark, and each sets OVERFLOW. Under CAP the loop cannot
      // end with OVERFLOW, so OVERFLOW with CAP must come with the mark.
      if (mat_hdr.error && !hdr_first.error) report("error mark of the sorted matrix lost");
      if (!mat_hdr.error && hdr_first.error && !status_first.overflow)
        report("error mark without OVERFLOW");
      if (status_first.cap_reached && status_first.overflow && !hdr_first.error)
        report("OVERFLOW with CAP and no error mark");
      mat_hdr.error = hdr_first.error;
      if (mat_hdr !== hdr_first) report("header differs from the sorted matrix's");
      check_rows(n, rows_in);
      if (extension_queue.size() != 0) begin
        check_numeric(n, hdr_first, rows, rows_in.r_saturated, 1'b1, extension_queue.pop_front());
      end else begin
        check_numeric(n, hdr_first, rows, rows_in.r_saturated, 1'b0, '0);
      end
    end

    if (context_bad) failed++;
    else checked++;
  endtask

  // MONITOR
  // A build without the reduction passes the QR beats on unchanged, so there is nothing to check.
  if (ENABLE) begin : g_monitor
    always @(posedge clk) begin
      verdict_valid = 1'b0;
      if (!rst_n || dp_reset) begin
        if (beat != 0 || in_queue.size() != 0 || mat_queue.size() != 0) resets_seen++;
        beat = 0;
        in_rows = '0;
        in_queue.delete();
        mat_queue.delete();
        mat_hdr_queue.delete();
        extension_queue.delete();
      end else begin
        if (extension_valid) extension_queue.push_back(extension);
        if (mat.valid && mat.ready) begin
          mat_rows[mat.row_index*ROW_W+:ROW_W] = mat.row;
          if (mat.last) begin
            mat_queue.push_back(mat_rows);
            mat_hdr_queue.push_back(mat.hdr);
            matrices_seen++;
          end
        end
        if (prep_in.valid && prep_in.ready) capture_in_beat();
        if (prep_out.valid && prep_out.ready) begin
          capture_out_beat();
          beat++;
          if (beat == OUT_BEATS) begin
            check_context();
            beat = 0;
          end
        end
      end
    end

    final begin
      $display(
          "tb_prep_monitor: %0d contexts checked, %0d failed, %0d matrices seen, %0d resets in traffic",
          checked, failed, matrices_seen, resets_seen);
      $display(
          "tb_prep_monitor: R = Q^T Hbar T on %0d contexts, R^T R on %0d, neither on %0d (OVERFLOW or saturated)",
          exact_checked, gram_checked, numeric_skipped);
      $display("tb_prep_monitor: %0d singular bases, %0d of them excused by DEGENERATE or OVERFLOW", singular_seen,
               singular_excused);
      if (word_limits)
        $display("tb_prep_monitor: %0d contexts noted with a broken condition under OVERFLOW (+lll_word_limits)",
                 noted);
      if (matrices_seen > 0 && checked + failed == 0) begin
        $error("tb_prep_monitor: matrices went in but no context came out");
      end
    end
  end

endmodule
