[tasks]
sums_formal induction
sums_cover cover
sums_bounded bounded

[options]
induction: mode prove
induction: depth 6
cover: mode cover
cover: depth 44
bounded: mode bmc
bounded: depth 44

[engines]
induction: smtbmc bitwuzla
cover: smtbmc bitwuzla
bounded: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_sc_arrival_props dsn_fec_pkg.sv dsn_gf_tables_pkg.sv dsn_bch_gf_pkg.sv dsn_sc_seg_pkg.sv dsn_sched_pkg.sv dsn_formal_pkg.sv dsn_link_pkg.sv dsn_border_arrival_window.sv dsn_border_arrival_store.sv dsn_sc_seg_syndrome.sv dsn_sc_arrival.sv dsn_sc_arrival_props.sv \
induction: -G INVARIANTS=1
cover: -G INVARIANTS=0
bounded: -G INVARIANTS=0
prep -top dsn_sc_arrival_props

[files]
rtl/dsn_fec_pkg.sv
rtl/dsn_gf_tables_pkg.sv
rtl/dsn_bch_gf_pkg.sv
rtl/dsn_sc_seg_pkg.sv
rtl/dsn_sched_pkg.sv
rtl/dsn_formal_pkg.sv
dv/formal/links/dsn_link_pkg.sv
dv/formal/links/dsn_link_defs.svh
dv/formal/links/dsn_border_arrival_window.sv
dv/formal/links/dsn_border_arrival_store.sv
rtl/dsn_sc_seg_syndrome.sv
rtl/dsn_sc_arrival.sv
dv/formal/dsn_sc_arrival_props.sv
