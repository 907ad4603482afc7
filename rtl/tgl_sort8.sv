// Pipelined odd-even merge sort of eight keys, one compare level per stage.
module tgl_sort8 #(
    parameter int KEY_W = 40,
    parameter int TAG_W = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic [TAG_W-1:0]            in_tag,
    input  logic [      7:0][KEY_W-1:0] in_key,
    output logic                        out_valid,
    output logic [TAG_W-1:0]            out_tag,
    output logic [      7:0][KEY_W-1:0] out_key     // ascending, out_key[0] smallest
);

  localparam int WIDTH = 8;
  localparam int LEVELS = 6;

  typedef int partner_row_t[WIDTH];

  // Each entry names the lane compared with this one at a level, or the lane itself when it
  // passes through. The lower lane of a pair keeps the smaller key.
  function automatic partner_row_t partner(input int level);
    case (level)
      0: return '{1, 0, 3, 2, 5, 4, 7, 6};
      1: return '{2, 3, 0, 1, 6, 7, 4, 5};
      2: return '{0, 2, 1, 3, 4, 6, 5, 7};
      3: return '{4, 5, 6, 7, 0, 1, 2, 3};
      4: return '{0, 1, 4, 5, 2, 3, 6, 7};
      default: return '{0, 2, 1, 4, 3, 6, 5, 7};
    endcase
  endfunction

  // STAGES
  logic [WIDTH-1:0][KEY_W-1:0] key  [LEVELS+1];
  logic                        valid[LEVELS+1];
  logic [TAG_W-1:0]            tag  [LEVELS+1];

  assign key[0]   = in_key;
  assign valid[0] = in_valid;
  assign tag[0]   = in_tag;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam partner_row_t PAIR = partner(level);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[level+1] <= 1'b0;
      end else begin
        valid[level+1] <= valid[level];
      end
    end

    always_ff @(posedge clk) begin
      tag[level+1] <= tag[level];
      for (int lane = 0; lane < WIDTH; lane++) begin
        if (PAIR[lane] > lane) begin
          key[level+1][lane] <= (key[level][PAIR[lane]] < key[level][lane])
              ? key[level][PAIR[lane]] : key[level][lane];
        end else if (PAIR[lane] < lane) begin
          key[level+1][lane] <= (key[level][PAIR[lane]] < key[level][lane])
              ? key[level][lane] : key[level][PAIR[lane]];
        end else begin
          key[level+1][lane] <= key[level][lane];
        end
      end
    end
  end

  assign out_valid = valid[LEVELS];
  assign out_tag   = tag[LEVELS];
  assign out_key   = key[LEVELS];

endmodule
