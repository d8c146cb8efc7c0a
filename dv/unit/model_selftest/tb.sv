// Runs the reference model's own checks through DPI.
module tb;
  import "DPI-C" function int rh_model_selftest();

  initial begin
    int failures;
    failures = rh_model_selftest();
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d model self-test failures", failures);
    end
    $finish;
  end
endmodule
