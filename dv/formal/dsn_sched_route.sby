[tasks]
lemmas
ports
settled_32 settled
settled_4 settled
store_border
settled_cover cover

[options]
~cover: mode prove
~cover: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_sched_route_props dsn_fec_pkg.sv dsn_gf_tables_pkg.sv dsn_sched_pkg.sv dsn_sched_route.sv dsn_link_pkg.sv dsn_border_decoder_sched.sv dsn_border_sched_store.sv dsn_sched_route_props.sv \
lemmas: -G LEMMAS=1 -G DEPTH=32
ports: -G LEMMAS=2 -G DEPTH=32
settled_4: -G LEMMAS=0 -G DEPTH=4
settled_32: -G LEMMAS=0 -G DEPTH=32
cover: -G LEMMAS=0 -G DEPTH=32
store_border: -G STORE_BORDER=1 -G DEPTH=32
prep -top dsn_sched_route_props

[files]
rtl/dsn_fec_pkg.sv
rtl/dsn_gf_tables_pkg.sv
rtl/dsn_sched_pkg.sv
rtl/dsn_sched_route.sv
dv/formal/links/dsn_link_pkg.sv
dv/formal/links/dsn_link_defs.svh
dv/formal/links/dsn_border_decoder_sched.sv
dv/formal/links/dsn_border_sched_store.sv
dv/formal/dsn_sched_route_props.sv
