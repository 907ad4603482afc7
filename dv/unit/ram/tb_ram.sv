// Unit test of the single-port RAM over flop and macro shapes.
module tb_ram;

  // SHAPES AND EXPECTED STORAGE
  localparam int NUM_SHAPES = 19;
  localparam int DEPTHS[NUM_SHAPES] = '{
      20,  // flops, depth not a power of two
      64,  // flops at the 4096-bit limit
      20,  // flops, too wide to round the rows up
      256,  // fakeram7_64x21, four rows
      256,  // fakeram7_64x25
      256,  // fakeram7_64x28
      64,  // fakeram7_64x256, two columns
      128,  // fakeram7_128x64
      512,  // fakeram7_256x32, two rows
      512,  // fakeram7_256x34, two by two with pad bits
      256,  // fakeram7_256x256
      4096,  // fakeram7_2048x39, two rows
      128,  // fakeram_32x46, four rows
      256,  // fakeram_64x20
      256,  // fakeram_64x22
      512,  // fakeram_256x64
      256,  // fakeram_256x128
      1024,  // fakeram_512x8
      300  // fakeram_64x20, five rows by two columns
  };
  localparam int WIDTHS[NUM_SHAPES] = '{
      12,
      64,
      200,
      21,
      25,
      28,
      512,
      64,
      32,
      67,
      256,
      39,
      46,
      20,
      22,
      64,
      128,
      8,
      40
  };
  localparam int MACROS[NUM_SHAPES] = '{
      -1,
      -1,
      -1,
      0,
      1,
      2,
      3,
      4,
      5,
      6,
      7,
      8,
      9,
      10,
      11,
      12,
      13,
      14,
      10
  };  // index into the wrapper's macro table, -1 for flops
  localparam int TIMEOUT_CYCLES = 100_000;

  logic clk;
  logic [NUM_SHAPES-1:0] done;
  int reads_checked[NUM_SHAPES];
  int errors[NUM_SHAPES];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  for (genvar shape = 0; shape < NUM_SHAPES; shape++) begin : g_shape
    tb_ram_shape #(
        .DEPTH(DEPTHS[shape]),
        .WIDTH(WIDTHS[shape]),
        .MACRO(MACROS[shape])
    ) u_shape (
        .clk          (clk),
        .done         (done[shape]),
        .reads_checked(reads_checked[shape]),
        .errors       (errors[shape])
    );
  end

  initial begin
    int total_reads;
    int total_errors;
    fork
      wait (&done);
      begin
        repeat (TIMEOUT_CYCLES) @(posedge clk);
        $fatal(1, "tb_ram: timeout after %0d cycles", TIMEOUT_CYCLES);
      end
    join_any
    disable fork;

    total_reads  = 0;
    total_errors = 0;
    for (int shape = 0; shape < NUM_SHAPES; shape++) begin
      $display("tb_ram: DEPTH %0d WIDTH %0d reads %0d errors %0d", DEPTHS[shape], WIDTHS[shape],
               reads_checked[shape], errors[shape]);
      total_reads += reads_checked[shape];
      total_errors += errors[shape];
    end
    if (total_errors == 0) begin
      $display("TEST PASSED: tb_ram, %0d reads checked", total_reads);
    end else begin
      $error("TEST FAILED: tb_ram, %0d errors", total_errors);
    end
    $finish;
  end

endmodule
