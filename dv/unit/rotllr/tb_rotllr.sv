// Unit test of the rotation and LLR units, each against the bit-true model.
module tb_rotllr;

  localparam int TIMEOUT_NS = 2_000_000;

  logic rot_done;
  logic llr_done;
  logic base_done;
  int   rot_failures;
  int   llr_failures;
  int   base_failures;

  tb_rot u_rot_test (
      .done    (rot_done),
      .failures(rot_failures)
  );

  // LLR units with reduction and store, and without either
  tb_llr #(
      .LR_EN  (1'b1),
      .ITER_EN(1'b1)
  ) u_llr_test (
      .done    (llr_done),
      .failures(llr_failures)
  );

  tb_llr #(
      .LR_EN  (1'b0),
      .ITER_EN(1'b0)
  ) u_llr_base_test (
      .done    (base_done),
      .failures(base_failures)
  );

  initial begin
    fork
      wait (rot_done && llr_done && base_done);
      #(TIMEOUT_NS * 1ns);
    join_any
    if (!(rot_done && llr_done && base_done)) begin
      $error("tb_rotllr: timed out");
    end else if (rot_failures != 0 || llr_failures != 0 || base_failures != 0) begin
      $error("tb_rotllr: %0d rotation, %0d LLR and %0d plain LLR failures", rot_failures,
             llr_failures, base_failures);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
