  // EXTRA TESTS
  task automatic extra_tests(input string name, output bit ran);
    ran = 1'b0;
  endtask
