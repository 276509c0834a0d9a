  // DRIFT AND GATE STEP PREDICTION
  task automatic track_tests(input string name, output bit ran);
    ran = 1'b0;
  endtask
