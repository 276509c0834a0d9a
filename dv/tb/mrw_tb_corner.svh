  `include "mrw_tb_corner_lib.svh"
  `include "mrw_tb_corner_safe.svh"
  `include "mrw_tb_corner_store.svh"

  // CORNER TESTS
  // The tests run in a process of their own, as the fault tests do
  string corner_test;
  event  corner_test_go;
  event  corner_test_done;

  initial begin
    forever begin
      @(corner_test_go);
      case (corner_test)
        "ls_mid_freq":          corner_ls_mid_freq();
        "ls_in_window":         corner_ls_in_window();
        "clear_and_fault":      corner_clear_and_fault();
        "sbe_on_write":         corner_sbe_on_write();
        "fault_then_switch":    corner_fault_then_switch();
        "switch_then_mismatch": corner_switch_then_mismatch();
        "mirror_drain":         corner_mirror_drain();
        "bad_default":          corner_bad_default();
        "abort_recovery":       corner_abort_recovery();
        default:                fail($sformatf("unknown corner test %s", corner_test));
      endcase
      ->corner_test_done;
    end
  end

  task automatic corner_tests(input string name, output bit ran);
    ran = name inside {"ls_mid_freq", "ls_in_window", "clear_and_fault", "sbe_on_write",
                         "fault_then_switch", "switch_then_mismatch", "mirror_drain",
                         "bad_default", "abort_recovery"};
    corner_running = ran;
    if (ran) begin
      corner_test = name;
      ->corner_test_go;
      @(corner_test_done);
    end
  endtask
