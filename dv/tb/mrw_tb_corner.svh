  `include "mrw_tb_corner_lib.svh"
  `include "mrw_tb_corner_safe.svh"
  `include "mrw_tb_corner_store.svh"

  // CORNER TESTS
  task automatic corner_tests(input string name, output bit ran);
    ran = 1'b1;
    corner_running = 1;
    case (name)
      "ls_mid_freq":          corner_ls_mid_freq();
      "ls_in_window":         corner_ls_in_window();
      "clear_and_fault":      corner_clear_and_fault();
      "sbe_on_write":         corner_sbe_on_write();
      "fault_then_switch":    corner_fault_then_switch();
      "switch_then_mismatch": corner_switch_then_mismatch();
      "mirror_drain":         corner_mirror_drain();
      "bad_default":          corner_bad_default();
      "abort_recovery":       corner_abort_recovery();
      default: begin
        ran            = 1'b0;
        corner_running = 0;
      end
    endcase
  endtask
