// Random and sweep traffic into one RAM shape, checked against a reference array.
module tb_ram_shape #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    parameter int MACRO = -1,
    parameter int RANDOM_OPS = 2000
) (
    input  logic clk,
    output logic done,
    output int   reads_checked,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  logic [ WIDTH-1:0] reference [DEPTH];
  bit                known     [DEPTH];
  bit                check_due;
  logic [ WIDTH-1:0] expected;
  int                read_addr;
  int                operation;

  tgl_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // The wrapper must pick the macro that the test expects for this shape.
  if (MACRO >= 0) begin : g_macro_check
    initial begin
      if (u_ram.g_macros.MACRO != MACRO) begin
        $error("DEPTH %0d WIDTH %0d: macro %0d picked, %0d expected", DEPTH, WIDTH,
               u_ram.g_macros.MACRO, MACRO);
      end
    end
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic int random_addr();
    int pick = $urandom_range(9);
    case (pick)
      0: return 0;
      1: return DEPTH - 1;
      default: return $urandom_range(DEPTH - 1);
    endcase
  endfunction

  task automatic issue(input bit enable, input bit write, input int address);
    en <= enable;
    we <= write;
    addr <= ADDR_W'(address);
    wdata <= random_word();
    @(posedge clk);
  endtask

  // REFERENCE AND CHECK
  always @(posedge clk) begin
    if (check_due) begin
      reads_checked <= reads_checked + 1;
      if (rdata !== expected) begin
        errors <= errors + 1;
        $error("DEPTH %0d WIDTH %0d addr %0d: read %h, expected %h", DEPTH, WIDTH, read_addr,
               rdata, expected);
      end
    end
    check_due <= 1'b0;
    if (en === 1'b1 && we === 1'b1) begin
      reference[addr] <= wdata;
      known[addr] <= 1'b1;
    end else if (en === 1'b1 && we === 1'b0 && known[addr]) begin
      check_due <= 1'b1;
      expected  <= reference[addr];
      read_addr <= int'(addr);
    end
  end

  // STIMULUS
  initial begin
    done = 1'b0;
    reads_checked = 0;
    errors = 0;
    check_due = 1'b0;
    foreach (known[index]) known[index] = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    repeat (2) @(posedge clk);

    for (int address = 0; address < DEPTH; address++) issue(1'b1, 1'b1, address);
    for (int address = 0; address < DEPTH; address++) issue(1'b1, 1'b0, address);
    for (int address = DEPTH - 1; address >= 0; address--) begin
      issue(1'b1, 1'b0, address);
      issue(1'b0, 1'b0, address);
    end

    repeat (RANDOM_OPS) begin
      operation = $urandom_range(4);
      case (operation)
        0, 1: issue(1'b1, 1'b1, random_addr());
        2, 3: issue(1'b1, 1'b0, random_addr());
        default: issue(1'b0, 1'b0, random_addr());
      endcase
    end

    issue(1'b0, 1'b0, 0);
    issue(1'b0, 1'b0, 0);
    if (reads_checked < 2 * DEPTH) begin
      errors = errors + 1;
      $error("DEPTH %0d WIDTH %0d: only %0d reads checked", DEPTH, WIDTH, reads_checked);
    end
    done = 1'b1;
  end

endmodule
