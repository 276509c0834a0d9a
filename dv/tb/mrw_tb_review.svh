  // REVIEW TESTS
  task automatic review_tests(input string name, output bit ran);
    ran = 1'b1;
    case (name)
      default: ran = 1'b0;
    endcase
  endtask
