[tasks]
target_first first induction
target_last last induction
target_free induction

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_store_queue_props dsn_fec_pkg.sv dsn_gf_tables_pkg.sv dsn_sched_pkg.sv dsn_store_merge.sv dsn_store_queue.sv dsn_store_queue_props.sv \
first: -G WATCH_SLOT=0 -G WATCH_ENTRY=0 \
last: -G WATCH_SLOT=4 -G WATCH_ENTRY=3 \
-G DEPTH=16
prep -top dsn_store_queue_props

[files]
rtl/dsn_fec_pkg.sv
rtl/dsn_gf_tables_pkg.sv
rtl/dsn_sched_pkg.sv
rtl/dsn_store_merge.sv
rtl/dsn_store_queue.sv
dv/formal/dsn_store_queue_props.sv
