`verilator_config

// COMMIT OBSERVATION POINTS
public_flat_rd -module "prg_top" -var "advance"
public_flat_rd -module "prg_top" -var "event_s7"
public_flat_rd -module "prg_ledger" -var "write_valid_r"
public_flat_rd -module "prg_oot" -var "write_r"
public_flat_rd -module "prg_ram_1r1w" -var "i_write_address"
public_flat_rd -module "prg_ram_1r1w" -var "i_wdata"

// BUCKET OBSERVATION POINTS
public_flat_rd -module "prg_rate" -var "account_bucket_r"
public_flat_rd -module "prg_rate" -var "global_bucket_r"

// TIME BASE PRESET
public_flat_rw -module "prg_rate" -var "time_r"
