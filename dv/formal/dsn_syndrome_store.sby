[tasks]
bounded_first first bounded
target_first first induction
target_last last induction
target_free induction

[options]
bounded: mode bmc
bounded: depth 6
induction: mode prove
induction: depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_syndrome_store_props dsn_fec_pkg.sv dsn_gf_tables_pkg.sv dsn_sched_pkg.sv dsn_clock_gate_formal.sv dsn_store_merge.sv dsn_store_queue.sv dsn_store_lane.sv dsn_syndrome_store.sv dsn_syndrome_store_props.sv \
first: -G WATCH_SLOT=0 -G WATCH_COMP=0 \
last: -G WATCH_SLOT=4 -G WATCH_COMP=15 \
bounded: -G INVARIANTS=0
induction: -G INVARIANTS=1
prep -top dsn_syndrome_store_props

[files]
rtl/dsn_fec_pkg.sv
rtl/dsn_gf_tables_pkg.sv
rtl/dsn_sched_pkg.sv
dv/formal/dsn_clock_gate_formal.sv
rtl/dsn_store_merge.sv
rtl/dsn_store_queue.sv
rtl/dsn_store_lane.sv
rtl/dsn_syndrome_store.sv
dv/formal/dsn_syndrome_store_props.sv
