[tasks]
small_first small first induction
target_first full first induction
target_last full last induction
target_free full induction

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_store_queue_props dsn_fec_pkg.sv dsn_gf_tables_pkg.sv dsn_sched_pkg.sv dsn_store_merge.sv dsn_clock_gate_formal.sv dsn_store_queue.sv dsn_store_queue_props.sv \
first: -G WATCH_SLOT=0 -G WATCH_ENTRY=0 \
last: -G WATCH_SLOT=4 -G WATCH_ENTRY=3 \
small: -G DEPTH=8 -G MARGIN=1
full: -G DEPTH=16 -G MARGIN=2
prep -top dsn_store_queue_props

[files]
rtl/dsn_fec_pkg.sv
rtl/dsn_gf_tables_pkg.sv
rtl/dsn_sched_pkg.sv
rtl/dsn_store_merge.sv
dv/formal/dsn_clock_gate_formal.sv
rtl/dsn_store_queue.sv
dv/formal/dsn_store_queue_props.sv
