`ifndef MRW_MODEL_DPI_SVH
`define MRW_MODEL_DPI_SVH

// BUILD
import "DPI-C" function void mrw_model_build(input int num_ch, input int lanes, input int taps,
                                             input int num_fsp);

// SECDED
import "DPI-C" function int mrw_model_secded_encode(input int data);
import "DPI-C" function int mrw_model_secded_decode(input int codeword, output int data);

// REGISTER MODEL
import "DPI-C" function void mrw_model_reg_reset();
import "DPI-C" function int mrw_model_reg_write(input int addr, input int wdata, input int strb);
import "DPI-C" function int mrw_model_reg_read(input int addr, output int rdata);
import "DPI-C" function int mrw_model_reg_access(input int addr);

// EYE SEARCH
import "DPI-C" function void mrw_model_eye_begin(input int units, input int unit_en,
                                                 input int range_start_word, input int coarse_step,
                                                 input int points, input int min_run,
                                                 input int passes);
import "DPI-C" function void mrw_model_eye_begin_rescan(input int units, input int unit_en,
                                                        input int range_start_word,
                                                        input int coarse_step, input int points,
                                                        input int min_run, input int passes,
                                                        input int rescan);
import "DPI-C" function void mrw_model_eye_begin_wl(input int units, input int unit_en,
                                                    input int range_start_word,
                                                    input int coarse_step, input int points,
                                                    input int min_run, input int passes,
                                                    input int rescan, input int first_run);
import "DPI-C" function void mrw_model_eye_begin_recentre(input int units, input int unit_en,
                                                          input int center[32],
                                                          input int coarse_step, input int min_run,
                                                          input int passes);
import "DPI-C" function int mrw_model_eye_next(output int pos[32], output int mask,
                                               output int uniform);
import "DPI-C" function void mrw_model_eye_command(input int pass_mask);
import "DPI-C" function int mrw_model_eye_result(output int center[32]);
import "DPI-C" function int mrw_model_eye_edges(output int left[32], output int right[32]);
import "DPI-C" function int mrw_model_eye_pass_index();
import "DPI-C" function int mrw_model_eye_no_transition();

// VREF GRID
import "DPI-C" function void mrw_model_vref_begin(input int lanes, input int per_lane,
                                                  input int start, input int step,
                                                  input int points, input int dflt[4]);
import "DPI-C" function int mrw_model_vref_next(output int code[4], output int group_mask,
                                                output int uniform, output int unit_en,
                                                output int halve);
import "DPI-C" function void mrw_model_vref_point(input int found, input int left[32],
                                                  input int right[32]);
import "DPI-C" function int mrw_model_vref_result(output int code[4]);

// FIFO DATA
import "DPI-C" function int mrw_model_fifo_bit(input int pattern, input int dq, input int transfer);
import "DPI-C" function void mrw_model_fifo_beat(input int pattern, input int lanes, input int pass,
                                                 input int beat, output int data[8]);
import "DPI-C" function int mrw_model_cbt_opcode(input int pass);
import "DPI-C" function int mrw_model_rdqcal_expected(input int lo, input int hi, input int inv,
                                                      input int beat, input int dq);

// TRAINING JOB
// Event types: 0 end, 1 trim write, 2 command beat, 3 result wanted, 4 step end.
// ev[0] channel, ev[1] step, ev[2] mode, op or result kind, ev[3] slot or MR address,
// ev[4] data, opcode or error bits, ev[5] last, ev[6] least gap, ev[7] pass index.
import "DPI-C" function void mrw_model_job_begin(input int fsp, input int cfg[12],
                                                 input int mrt[32], input int dflt[11]);
import "DPI-C" function void mrw_model_job_begin_regs(input int fsp);
// Restore: words[128 * ch + slot] are the bulk-loaded words of the set point
import "DPI-C" function void mrw_model_restore_begin_regs(input int fsp, input int words[512]);
import "DPI-C" function void mrw_model_recovery_begin_regs(input int fsp);
import "DPI-C" function int mrw_model_job_next(output int ev[8], output int data[8]);
import "DPI-C" function void mrw_model_job_result(input int value);
import "DPI-C" function int mrw_model_job_word(input int ch, input int slot);
import "DPI-C" function int mrw_model_job_step_err();
import "DPI-C" function int mrw_model_job_sp_valid();
import "DPI-C" function int mrw_model_job_train_status();
import "DPI-C" function int mrw_model_job_handed();
import "DPI-C" function int mrw_model_job_gate_step(input int ch, input int lane, input int step);
// Step limit in the OSC_START part of the closing pass; returns the reported channel
import "DPI-C" function int mrw_model_job_limit_osc_start(input int taken);
// Step limit in a part of the job; returns the reported channel
localparam int MRW_LIMIT_RESTORE = 0;  // restore MRWs and SETTLE, count: WR_VREF MRWs taken
localparam int MRW_LIMIT_RECENTRE = 1;  // closing-pass re-centre, count: its channel
localparam int MRW_LIMIT_OSC_START = 2;  // OSC_STARTs and their wait, count: OSC_STARTs taken
localparam int MRW_LIMIT_READ = 3;  // read and correction, count: its channel
import "DPI-C" function int mrw_model_job_limit(input int part, input int count);
import "DPI-C" function int mrw_model_job_sp_valid_clear();
import "DPI-C" function int mrw_model_job_irq();

// CHANNEL GEOMETRY AND TRUE CENTRES
import "DPI-C" function void mrw_model_chan_reset();
import "DPI-C" function void mrw_model_chan_set(input int ch, input int param, input int index,
                                                input int value);
import "DPI-C" function int mrw_model_true_centers(input int ch, input int step, input int vref,
                                                   output real center[32]);
import "DPI-C" function int mrw_model_true_window(input int ch, input int step, input int unit,
                                                  input int vref, output int lo, output int hi);

// OSCILLATOR CONVERSION
import "DPI-C" function int mrw_model_osc_desired(input int k, input int count,
                                                  input int base_word, input int window,
                                                  output int desired);
import "DPI-C" function int mrw_model_osc_lane_step(input int desired, input int ofs_word);
import "DPI-C" function int mrw_model_delta_word(input int word, input int step, input int is_offset,
                                                 output int saturated);

// OWED RESPONSES
// Beat judgement: 0 to the engines, 1 stale and discarded, 2 dropped with RSP_ERR, 3 consumed
// by a drain with RSP_ERR.
import "DPI-C" function void mrw_model_rsp_reset(input int step_limit);
import "DPI-C" function void mrw_model_rsp_limit(input int step_limit);
import "DPI-C" function int mrw_model_rsp_check(input longint cycle);
import "DPI-C" function void mrw_model_rsp_stop(input longint cycle, input int offer_left);
import "DPI-C" function void mrw_model_rsp_command(input longint cycle, input int ch, input int op,
                                                   input int stale_now);
import "DPI-C" function int mrw_model_rsp_beat(input longint cycle, input int ch, input int last);
import "DPI-C" function int mrw_model_rsp_owed(input int ch);
import "DPI-C" function int mrw_model_rsp_stale(input int ch);
import "DPI-C" function int mrw_model_rsp_draining(input int ch);
import "DPI-C" function longint mrw_model_rsp_drain_end();
import "DPI-C" function void mrw_model_rsp_drain_all(input longint cycle);
import "DPI-C" function void mrw_model_rsp_clear();
import "DPI-C" function int mrw_model_rsp_err();
import "DPI-C" function int mrw_model_rsp_left_offer();

// DRIFT AND GATE TRACKING
// info[]: 0 count, 1 baseline, 2 E(n), 3 E(b), 4 desired, 5 rejected.
import "DPI-C" function void mrw_model_track_reset();
import "DPI-C" function void mrw_model_track_config(input int track_cfg, input int osc_k,
                                                   input int osc_cfg);
import "DPI-C" function void mrw_model_track_set_word(input int ch, input int slot, input int word);
import "DPI-C" function int mrw_model_track_word(input int ch, input int slot);
import "DPI-C" function void mrw_model_track_stop(input int writes, input int gates);
import "DPI-C" function int mrw_model_track_flags();
import "DPI-C" function void mrw_model_track_clear_flags();
import "DPI-C" function int mrw_model_track_convert(input int k, input int count,
                                                    input int base_word, input int window,
                                                    output int info[6]);
import "DPI-C" function void mrw_model_track_start(input int ch);
import "DPI-C" function int mrw_model_track_read(input int ch, input int lsb, input int msb,
                                                 output int info[6]);
import "DPI-C" function int mrw_model_track_gate_cycle(input longint cycle, input int running,
                                                       input int early, input int late);
import "DPI-C" function int mrw_model_track_vote(input int ch, input int lane);
import "DPI-C" function int mrw_model_track_pending(input int ch, input int lane, input int gate);
import "DPI-C" function longint mrw_model_track_gate_since(input int ch, input int lane);
import "DPI-C" function int mrw_model_track_apply(input int ch, input int lane, input int gate,
                                                  input longint cycle);
import "DPI-C" function int mrw_model_track_write_pending(input int ch);
import "DPI-C" function int mrw_model_track_gate_cycle_mask(input longint cycle, input int process,
                                                            input int running, input int early,
                                                            input int late);
// Flags: 1 hold, 2 gate request alone, 4 hold starts, 8 last cycle before a time-out, 16 give-up
import "DPI-C" function int mrw_model_track_gate_request(input int ch, input longint cycle,
                                                         input int running, input int busy,
                                                         input int open, input int ack,
                                                         input int measuring, input int gate_wait,
                                                         input int resp);
import "DPI-C" function int mrw_model_track_gate_waiting(input int ch, input longint cycle);
// Gate step of a handed-over channel applied in a cycle of the job, lane index or -1
import "DPI-C" function int mrw_model_track_job_pick(input longint cycle, input int running,
                                                     input int offer_now, input int offer_next,
                                                     input int owed_before, input int owed_now);

// GATE STEP
import "DPI-C" function int mrw_model_gate_probe_writes(input int lanes, input int uniform,
                                                        input int mask, input int pos[32],
                                                        output int slot[32], output int mode[32],
                                                        output int data[32]);
import "DPI-C" function int mrw_model_gate_final_writes(input int lanes, input int found,
                                                        input int center[32], input int dflt[32],
                                                        output int slot[32], output int data[32]);
import "DPI-C" function real mrw_model_true_center(input int lo_lin, input int hi_lin);

`endif
