[tasks]
settled_5 bmc
settled_8 bmc
settled_cover cover

[options]
bmc: mode bmc
settled_5: depth 5
settled_8: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top dsn_sched_route_props -G SINGLE=1 dsn_fec_pkg.sv dsn_gf_tables_pkg.sv dsn_sched_pkg.sv dsn_sched_route.sv dsn_sched_route_props.sv
prep -top dsn_sched_route_props

[files]
rtl/dsn_fec_pkg.sv
rtl/dsn_gf_tables_pkg.sv
rtl/dsn_sched_pkg.sv
rtl/dsn_sched_route.sv
dv/formal/dsn_sched_route_props.sv
