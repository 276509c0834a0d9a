  // CORNER TESTS
  task automatic corner_tests(input string name, output bit ran);
    ran = 1'b0;
  endtask
