`verilator_config

// write queue state read by the top-level consistency check
public_flat_rd -module "ydm_txq_wr" -var "wr_*_q"
public_flat_rd -module "ydm_wrdata" -var "*"
