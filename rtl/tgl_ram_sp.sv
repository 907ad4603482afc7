// Single-port RAM, built from flops up to 4096 bits and from tiled ASAP7 macros above that.
module tgl_ram_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en,     // access this cycle
    input  logic                     we,     // write when en
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata   // valid in the cycle after en && !we only
);

  // Read during write is a don't-care. rdata is undefined after a write or an idle cycle, and the
  // macro models drive x there so that a reader that holds on to it fails in simulation.

  localparam int FLOP_BITS = 4096;
  localparam int NUM_MACROS = 15;

  // MACRO TABLE
  function automatic int macro_depth(input int index);
    case (index)
      0: return 64;  // fakeram7_64x21
      1: return 64;  // fakeram7_64x25
      2: return 64;  // fakeram7_64x28
      3: return 64;  // fakeram7_64x256
      4: return 128;  // fakeram7_128x64
      5: return 256;  // fakeram7_256x32
      6: return 256;  // fakeram7_256x34
      7: return 256;  // fakeram7_256x256
      8: return 2048;  // fakeram7_2048x39
      9: return 32;  // fakeram_32x46
      10: return 64;  // fakeram_64x20
      11: return 64;  // fakeram_64x22
      12: return 256;  // fakeram_256x64
      13: return 256;  // fakeram_256x128
      default: return 512;  // fakeram_512x8
    endcase
  endfunction

  function automatic int macro_width(input int index);
    case (index)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      8: return 39;
      9: return 46;
      10: return 20;
      11: return 22;
      12: return 64;
      13: return 128;
      default: return 8;
    endcase
  endfunction

  // MACRO CHOICE
  function automatic int tile_count(input int index);
    int rows = (DEPTH + macro_depth(index) - 1) / macro_depth(index);
    int cols = (WIDTH + macro_width(index) - 1) / macro_width(index);
    return rows * cols;
  endfunction

  function automatic int wasted_bits(input int index);
    return tile_count(index) * macro_depth(index) * macro_width(index) - DEPTH * WIDTH;
  endfunction

  // Least wasted bits first, then fewest macros, then table order.
  function automatic int pick_macro();
    int best = 0;
    for (int index = 1; index < NUM_MACROS; index++) begin
      int waste = wasted_bits(index);
      int best_waste = wasted_bits(best);
      bit fewer_tiles = tile_count(index) < tile_count(best);
      if (waste < best_waste || (waste == best_waste && fewer_tiles)) best = index;
    end
    return best;
  endfunction

  if (DEPTH < 2) begin : g_bad_depth
    $error("tgl_ram_sp needs DEPTH of 2 or more");
  end

  if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops

    // Round the rows up to a power of two where that stays within the flop limit, so that no read
    // passes the end of the array. The rows past DEPTH are never written and fall away in synthesis.
    localparam int FULL_ROWS = 2 ** $clog2(DEPTH);
    localparam int MEM_ROWS = (FULL_ROWS * WIDTH <= FLOP_BITS) ? FULL_ROWS : DEPTH;

    logic [WIDTH-1:0] mem[MEM_ROWS];

    always_ff @(posedge clk) begin
      if (en && we && int'(addr) < DEPTH) mem[addr] <= wdata;
    end

    always_ff @(posedge clk) begin
      if (en && !we) rdata <= mem[addr];
    end

  end else begin : g_macros

    localparam int MACRO = pick_macro();
    localparam int MACRO_DEPTH = macro_depth(MACRO);
    localparam int MACRO_WIDTH = macro_width(MACRO);
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int TILED_W = COLS * MACRO_WIDTH;
    localparam int MUX_ROWS = 2 ** ROW_W;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [     TILED_W-1:0] tiled_wdata;
    logic [     TILED_W-1:0] row_rdata                      [MUX_ROWS];
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] row_q;  // row of the last read

    // ADDRESS SPLIT
    assign macro_addr = MACRO_ADDR_W'(addr);
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    // Pad columns are written with zeros because the macros have no write mask.
    assign tiled_wdata = TILED_W'(wdata);

    always_ff @(posedge clk) begin
      if (en && !we) row_q <= row;
    end

    // TILES
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;

      assign row_en = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] macro_wdata;
        logic [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = tiled_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = macro_rdata;

        case (MACRO)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          8: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          9: begin : g_32x46
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          10: begin : g_64x20
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          11: begin : g_64x22
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          12: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          13: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
          default:
          begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wdata),
                .rd_out (macro_rdata)
            );
          end
        endcase
      end
    end

    // DEPTH MUX
    // Rows past the last macro read zero, so the mux has a full power of two of inputs.
    for (genvar r = ROWS; r < MUX_ROWS; r++) begin : g_empty_row
      assign row_rdata[r] = '0;
    end

    assign rdata = row_rdata[row_q][WIDTH-1:0];

  end

endmodule
