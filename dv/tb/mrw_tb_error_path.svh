// ---------------------------------------------------------------------
// TRAINING ON A BROKEN CHANNEL
// ---------------------------------------------------------------------
// One channel answers no CBT pattern at any CA delay, and one lane's write-leveling
// feedback stays low at every DQS delay. The job goes on with those units at their
// defaults and reports the steps in TRAIN_STATUS, and nothing of it is a fault.
task automatic error_no_eye(bit ca_closed, bit wl_stuck);
  int          steps;
  int          ca_ch;
  int          wl_ch;
  int          wl_lane;
  int          wl_slot;
  logic [31:0] status;
  boot_train(0, 0);
  if (!$value$plusargs("STEPS=%h", steps)) steps = 8'h03;
  ca_ch   = $urandom_range(NUM_CH - 1);
  wl_ch   = $urandom_range(NUM_CH - 1);
  wl_lane = $urandom_range(L - 1);
  wl_slot = wl_lane * SLOTS_PER_LANE + SLOT_WL_DQS;
  if (ca_closed) begin
    dram.ca_h0[ca_ch] = 0;
    $display("ch %0d: no CA window", ca_ch);
  end
  if (wl_stuck) begin
    dram.wl_stuck[wl_ch][wl_lane] = 1;
    $display("ch %0d lane %0d: no write-leveling transition", wl_ch, wl_lane);
  end
  geometry_to_model();
  setup_train(0, steps);
  train_job(0, 1);

  // Trims and TRAIN_STATUS against the model
  check_job(0);

  // The model's own answer for the broken units, against the rule that a unit not found
  // keeps its default
  if (ca_closed) begin
    if (!exp_step_err[0][0]) fail("model reports no CA step error for a channel without a window");
    check_eq($sformatf("ch %0d CA delay word", ca_ch), longint'(exp_word[0][ca_ch][SLOT_CA_DLY]),
             longint'(dflt[0][KIND_CA_DLY]));
  end
  if (wl_stuck) begin
    if (!exp_step_err[0][1]) fail("model reports no WL step error for a lane without a transition");
    check_eq($sformatf("ch %0d lane %0d WL DQS word", wl_ch, wl_lane),
             longint'(exp_word[0][wl_ch][wl_slot]), longint'(dflt[0][KIND_WL_DQS]));
  end

  // No fault
  apb_read(REG_STATUS, status);
  check_eq("STATUS.FAULT", longint'(status[1]), 0);
  apb_expect(REG_FAULT_INFO, 32'h0, 32'hFFFF_FFFF, "FAULT_INFO");
  check_centring(0);
endtask

// The tests run in a process of their own, which keeps the main process small
event  error_path_go;
event  error_path_done;
string error_path_test;

initial begin
  forever begin
    @(error_path_go);
    case (error_path_test)
      "train_no_ca_eye":  error_no_eye(1, 0);
      "train_no_wl_edge": error_no_eye(0, 1);
      default:            error_no_eye(1, 1);
    endcase
    ->error_path_done;
  end
end

task automatic error_path_tests(input string name, output bit ran);
  ran = name inside {"train_no_ca_eye", "train_no_wl_edge", "train_broken"};
  if (ran) begin
    error_path_test = name;
    ->error_path_go;
    @(error_path_done);
  end
endtask
