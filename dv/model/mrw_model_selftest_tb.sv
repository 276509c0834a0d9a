// Runs the reference model's known-answer checks inside the simulator.
module mrw_model_selftest_tb;

  import "DPI-C" function int mrw_model_selftest();

  initial begin
    int failures;
    failures = mrw_model_selftest();
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d model checks failed", failures);
    $finish;
  end

endmodule
