`verilator_config

// ports and per-port vectors of the wrapper, driven and read by the testbench
public_flat_rw -module "ydm_tb" -var "*"

// insertion stages that the consistency check waits on
public_flat_rd -module "ydm_channel" -var "ins_valid"
public_flat_rd -module "ydm_txq_ins" -var "s2_valid_q"
