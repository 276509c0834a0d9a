  // PARAMETER RANGE AND RATE SWITCHING
  task automatic range_tests(input string name, output bit ran);
    ran = 1'b0;
  endtask
