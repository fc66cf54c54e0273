`verilator_config
// Queue levels and depths for the testbench's queue probe. Read-only, so the design's
// function is unchanged.
public_flat_rd -module "dsn_window_flip_in" -var "fifo_used"
public_flat_rd -module "dsn_window_flip_in" -var "GROUPS"
public_flat_rd -module "dsn_window_rmw" -var "used"
public_flat_rd -module "dsn_window_rmw" -var "DEPTH"
public_flat_rd -module "dsn_sched_route" -var "level_q"
public_flat_rd -module "dsn_sched_route" -var "DEPTH"
public_flat_rd -module "dsn_sched_addr" -var "level_q"
public_flat_rd -module "dsn_sched_addr" -var "DEPTH"
public_flat_rd -module "dsn_store_queue" -var "level_q"
public_flat_rd -module "dsn_store_queue" -var "DEPTH"
