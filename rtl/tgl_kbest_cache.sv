// Two-entry context cache of one tree level, with the bounds of the level below.
module tgl_kbest_cache
  import tgl_pkg::*;
  import tgl_kbest_pkg::*;
#(
    parameter int LEVEL = 15
) (
    input  logic       clk,
    input  logic       ld_valid,
    input  logic       ld_entry,
    input  kb_level_t  ld_data,
    input  logic       next_valid,
    input  logic       next_entry,
    input  kb_bounds_t next_data,
    output kb_level_t  level     [2],
    output kb_bounds_t below     [2]
);

  // OWN LEVEL
  always_ff @(posedge clk) begin
    if (ld_valid) level[ld_entry] <= ld_data;
  end

  // LEVEL BELOW
  if (LEVEL > 0) begin : g_below
    always_ff @(posedge clk) begin
      if (next_valid) below[next_entry] <= next_data;
    end
  end else begin : g_no_below
    logic unused;
    assign unused   = ^{next_valid, next_entry, next_data};
    assign below[0] = '0;
    assign below[1] = '0;
  end

endmodule
