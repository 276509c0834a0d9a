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
import "DPI-C" function int mrw_model_eye_next(output int pos[32], output int mask,
                                               output int uniform);
import "DPI-C" function void mrw_model_eye_command(input int pass_mask);
import "DPI-C" function int mrw_model_eye_result(output int center[32]);

// GATE STEP
import "DPI-C" function int mrw_model_gate_probe_writes(input int lanes, input int uniform,
                                                        input int mask, input int pos[32],
                                                        output int slot[32], output int mode[32],
                                                        output int data[32]);
import "DPI-C" function int mrw_model_gate_final_writes(input int lanes, input int found,
                                                        input int center[32], input int dflt[32],
                                                        output int slot[32], output int data[32]);
import "DPI-C" function int mrw_model_rdqcal_expected(input int lo, input int hi, input int inv,
                                                      input int beat, input int dq);
import "DPI-C" function real mrw_model_true_center(input int lo_lin, input int hi_lin);

`endif
