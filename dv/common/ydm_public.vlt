`verilator_config

// state read by the top-level consistency check, named in doc/architecture.rst
public_flat_rd -module "ydm_txq_wr" -var "wr_valid_q"
public_flat_rd -module "ydm_txq_wr" -var "wr_addr_q"
public_flat_rd -module "ydm_txq_wr" -var "wr_mask_q"
public_flat_rd -module "ydm_txq_wr" -var "wr_seq_q"
public_flat_rd -module "ydm_txq_ins" -var "s2_valid_q"
public_flat_rd -module "ydm_channel" -var "ins_valid"
public_flat_rd -module "ydm_ram_1r1w" -var "memory_q"
