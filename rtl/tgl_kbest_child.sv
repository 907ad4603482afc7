// Metric, updated centers and next first child of one child path, three cycles deep.
module tgl_kbest_child
  import tgl_pkg::*;
  import tgl_kbest_pkg::*;
#(
    parameter bit BOTH_ENTRIES = 1'b0  // multiply the columns of both cache entries, pick after
) (
    input logic clk,
    input logic reset,
    // first cycle
    input logic in_valid,
    input logic [Z_W-1:0] in_z,
    input logic [OFFSET_W-1:0] in_offset,
    input logic [CTR_FRAC-1:0] in_fraction,
    input logic [1:0][DATA_W-1:0] nr_next,  // nr[l-1][l], per entry or in [0]
    input logic [1:0][DATA_W-1:0] nr_after,  // nr[l-2][l], per entry or in [0]
    input logic entry,
    input logic active,
    // second cycle
    input logic [DATA_W-1:0] r2,
    input logic [DATA_W-1:0] center_next,
    // third cycle
    input metric_t parent_metric,
    input logic [DATA_W-1:0] center_after,
    input kb_bounds_t bounds_next,
    output logic out_valid,
    output metric_t out_metric,
    output logic [Z_W-1:0] out_z,
    output logic [DATA_W-1:0] out_center_next,
    output logic [DATA_W-1:0] out_center_after,
    output logic out_first_valid,
    output logic [Z_W-1:0] out_first_z,
    output logic [OFFSET_W-1:0] out_first_offset
);

  localparam int PRODUCTS = BOTH_ENTRIES ? 2 : 1;
  localparam logic signed [NPROD_W-1:0] ROUNDING = NPROD_W'(1 << (NSHIFT - 1));

  function automatic logic signed [NPROD_W-1:0] column_product(input logic [DATA_W-1:0] column,
                                                               input logic [Z_W-1:0] z);
    return NPROD_W'(signed'(column)) * NPROD_W'(signed'(z)) + ROUNDING;
  endfunction

  // SQUARE AND COLUMN PRODUCTS
  logic signed [ERROR_W-1:0] error;
  logic signed [SQUARE_W-1:0] error_wide;
  logic [SQUARE_W-1:0] square;

  assign error = {in_offset, in_fraction};
  assign error_wide = SQUARE_W'(error);
  assign square = error_wide * error_wide;

  // The offset lies within +-255, so the square stays below 2^32 and q needs no saturation.
  logic unused_square;
  assign unused_square = ^{square[SQUARE_W-1:CTR_FRAC+METRIC_W], square[CTR_FRAC-1:0]};

  logic a_valid;
  logic [Z_W-1:0] a_z;
  metric_t a_square;
  logic a_entry;
  logic a_active;
  logic signed [PRODUCTS-1:0][NPROD_W-1:0] a_product_next;
  logic signed [PRODUCTS-1:0][NPROD_W-1:0] a_product_after;

  always_ff @(posedge clk) begin
    if (reset) a_valid <= 1'b0;
    else a_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    a_z <= in_z;
    a_square <= square[CTR_FRAC+:METRIC_W];
    a_entry <= entry;
    a_active <= active;
    for (int e = 0; e < PRODUCTS; e++) begin
      a_product_next[e]  <= column_product(nr_next[e], in_z);
      a_product_after[e] <= column_product(nr_after[e], in_z);
    end
  end

  // An inactive level leaves only the rounding constant, which shifts out to zero.
  logic signed [NPROD_W-1:0] product_next;
  logic signed [NPROD_W-1:0] product_after;

  if (BOTH_ENTRIES) begin : g_pick
    assign product_next  = a_active ? a_product_next[a_entry] : ROUNDING;
    assign product_after = a_active ? a_product_after[a_entry] : ROUNDING;
  end else begin : g_single
    assign product_next  = a_product_next[0];
    assign product_after = a_product_after[0];

    logic unused_select;
    assign unused_select = ^{a_entry, a_active, nr_next[1], nr_after[1]};
  end

  // SCALE AND NEXT CENTER
  // The scale is two 16 x 12 products of the halves of q. The saturation of the increment can be
  // left to the metric, because the parent metric is never negative.
  localparam int HALF_W = METRIC_W / 2;
  localparam int PART_W = DATA_W + HALF_W;
  localparam int SCALE_SHIFT = 10;
  localparam int SUM_W = PART_W + HALF_W - SCALE_SHIFT + 1;

  logic b_valid;
  logic [Z_W-1:0] b_z;
  logic [PART_W-1:0] b_scaled_high;
  logic [PART_W-1:0] b_scaled_low;
  logic [DATA_W-1:0] b_center_next;
  logic signed [NPROD_W-1:0] b_product_after;

  always_ff @(posedge clk) begin
    if (reset) b_valid <= 1'b0;
    else b_valid <= a_valid;
  end

  always_ff @(posedge clk) begin
    b_z <= a_z;
    b_scaled_high <= PART_W'(r2) * PART_W'(a_square[METRIC_W-1:HALF_W]);
    b_scaled_low <= PART_W'(r2) * PART_W'(a_square[HALF_W-1:0]);
    b_center_next <= center_update(center_next, product_next);
    b_product_after <= product_after;
  end

  logic [SUM_W-1:0] metric_sum;
  assign metric_sum = SUM_W'(parent_metric) + (SUM_W'(b_scaled_high) << (HALF_W - SCALE_SHIFT))
      + SUM_W'(b_scaled_low >> SCALE_SHIFT);

  // METRIC, FIRST CHILD BELOW AND SECOND CENTER
  kb_first_t first;
  assign first = first_children(b_center_next, bounds_next);

  assign out_valid = b_valid;
  assign out_metric = (metric_sum[SUM_W-1:METRIC_W] != '0) ? '1 : metric_sum[METRIC_W-1:0];
  assign out_z = b_z;
  assign out_center_next = b_center_next;
  assign out_center_after = center_update(center_after, b_product_after);
  assign out_first_valid = first.valid[0];
  assign out_first_z = first.z[0];
  assign out_first_offset = first.offset[0];

endmodule
