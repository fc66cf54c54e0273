[tasks]
target_first first induction
target_last last induction
target_free induction
store_cover first cover
bounded_first first bounded

[options]
induction: mode prove
induction: depth 1
cover: mode cover
cover: depth 12
bounded: mode bmc
bounded: depth 8

[engines]
induction: smtbmc bitwuzla
cover: smtbmc bitwuzla
bounded: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_syndrome_store_props dsn_fec_pkg.sv dsn_gf_tables_pkg.sv dsn_bch_gf_pkg.sv dsn_sc_seg_pkg.sv dsn_sched_pkg.sv dsn_link_pkg.sv dsn_border_arrival_store.sv dsn_border_sched_store.sv dsn_clock_gate_formal.sv dsn_store_merge.sv dsn_store_queue.sv dsn_store_lane.sv dsn_syndrome_store.sv dsn_syndrome_store_props.sv \
first: -G WATCH_SLOT=0 -G WATCH_COMP=0 \
last: -G WATCH_SLOT=4 -G WATCH_COMP=15 \
induction: -G INVARIANTS=1
cover: -G INVARIANTS=1
bounded: -G INVARIANTS=0
prep -top dsn_syndrome_store_props

[files]
rtl/dsn_fec_pkg.sv
rtl/dsn_gf_tables_pkg.sv
rtl/dsn_bch_gf_pkg.sv
rtl/dsn_sc_seg_pkg.sv
rtl/dsn_sched_pkg.sv
dv/formal/links/dsn_link_pkg.sv
dv/formal/links/dsn_link_defs.svh
dv/formal/links/dsn_border_arrival_store.sv
dv/formal/links/dsn_border_sched_store.sv
dv/formal/dsn_clock_gate_formal.sv
rtl/dsn_store_merge.sv
rtl/dsn_store_queue.sv
rtl/dsn_store_lane.sv
rtl/dsn_syndrome_store.sv
dv/formal/dsn_syndrome_store_props.sv
