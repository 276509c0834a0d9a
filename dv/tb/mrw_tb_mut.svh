  // TESTS OF SURVIVING MUTANTS
  task automatic mut_tests(input string name, output bit ran);
    ran = 1'b0;
  endtask
