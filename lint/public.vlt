`verilator_config

// Signals that Python reads or drives in the Verilator builds of the benches. Everything else stays
// private, so that Verilator can inline and fold it.

// BENCH TOPS
public_flat_rw -module "hdp_tb_*" -var "*"
public_flat_rw -module "hdp_*_tb" -var "*"
public_flat_rw -module "hdp_fma_monitor" -var "*"

// CONTROL
public_flat_rd -module "hdp_seq" -var "dispatch"
public_flat_rd -module "hdp_seq" -var "dispatch_cmd"
public_flat_rd -module "hdp_seq" -var "record"
public_flat_rd -module "hdp_seq" -var "record_taken"
public_flat_rd -module "hdp_seq_slot" -var "*"
public_flat_rd -module "hdp_job_if" -var "*"
public_flat_rd -module "hdp_bank_if" -var "armed"
public_flat_rd -module "hdp_bank_if" -var "tag_issued"

// OBSERVATION PATH
public_flat_rd -module "hdp_cap" -var "ref_*_q"
public_flat_rd -module "hdp_cap_ctrl" -var "*"
public_flat_rd -module "hdp_align" -var "*"
public_flat_rd -module "hdp_align_stream" -var "*"

// CFR GENERATORS
public_flat_rd -module "hdp_cfr_stage" -var "busy"
public_flat_rd -module "hdp_cfr_stage" -var "skipped"
