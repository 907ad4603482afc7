// Unit test of the rotation and LLR units, each against the bit-true model.
module tb_rotllr;

  localparam int TIMEOUT_NS = 2_000_000;

  logic rot_done;
  logic llr_done;
  int   rot_failures;
  int   llr_failures;

  tb_rot u_rot_test (
      .done    (rot_done),
      .failures(rot_failures)
  );

  tb_llr u_llr_test (
      .done    (llr_done),
      .failures(llr_failures)
  );

  initial begin
    fork
      wait (rot_done && llr_done);
      #(TIMEOUT_NS * 1ns);
    join_any
    if (!(rot_done && llr_done)) begin
      $error("tb_rotllr: timed out");
    end else if (rot_failures != 0 || llr_failures != 0) begin
      $error("tb_rotllr: %0d rotation and %0d LLR failures", rot_failures, llr_failures);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
