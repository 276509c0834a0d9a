# M44 on the DFI unit, with its job status seen as mrw_apb_regs takes it (with the
# job-end pulse, mrw_m44_dfi_obs.sv). Run by dv/mutants/run.py in build/mutants/eqy.
[gold]
read_slang ../baseline/rtl/mrw_pkg.sv ../baseline/rtl/mrw_dfi_ctrl.sv mrw_m44_dfi_obs.sv --top mrw_m44_dfi_obs
prep -top mrw_m44_dfi_obs
async2sync

# The mutant's reset branch loads the register from itself, an asynchronous load of
# its own output. It is mapped to a flop that holds while rst_n is low.
[gate]
read_slang ../M44/rtl/mrw_pkg.sv ../M44/rtl/mrw_dfi_ctrl.sv mrw_m44_dfi_obs.sv --top mrw_m44_dfi_obs
prep -top mrw_m44_dfi_obs
select -assert-count 1 c:$driver$u_dfi_ctrl.job_status_q %ci1:+$aldff[AD] w:u_dfi_ctrl.job_status_q %i
techmap -map m44_hold_map.v c:$driver$u_dfi_ctrl.job_status_q
select -assert-count 1 t:$dffe
async2sync

# The job status and the job-end pulse stay inside one partition, so the induction
# sees that the two registers are written together.
[match mrw_m44_dfi_obs]
gold-nomatch u_dfi_ctrl.job_status_[dq]
gate-nomatch u_dfi_ctrl.job_status_[dq]
gold-nomatch *dfi_regs_job_status
gate-nomatch *dfi_regs_job_status
gold-nomatch u_dfi_ctrl.job_end_[dq]
gate-nomatch u_dfi_ctrl.job_end_[dq]
gold-nomatch u_dfi_ctrl.dfi_regs_job_end
gate-nomatch u_dfi_ctrl.dfi_regs_job_end

[partition mrw_m44_dfi_obs]
merge obs_* dfi_regs_job_end

[strategy sat]
use sat
depth 5
